// Unit bench of as_spi_master: frames in the four modes at random and extreme
// DIV, frame length, CS setup, hold and quiet, against the SPI ADC models and
// the SPI timing monitor of tb/as_top; the receive word and its clock F, o_ready,
// and the MISO delay limit of the specification's table. +test=NAME.
module tb_as_spi_master
  import as_top_pkg::*;
#(
    parameter int unsigned CS_N = 4
);
  localparam int unsigned HALF = 10;
  localparam int unsigned ERROR_STOP = 30;

  logic clk;
  initial clk = 1'b0;
  always #(HALF) clk = ~clk;

  longint unsigned now;
  initial now = 0;
  always @(posedge clk) now <= now + 1;

  logic            rst_n;
  logic [     7:0] div;
  logic [     5:0] frame_bits;
  logic            cpol;
  logic            cpha;
  logic [     7:0] setup;
  logic [     7:0] hold;
  logic [     7:0] quiet;
  logic            start;
  logic [     1:0] start_cs;
  logic [    31:0] start_cmd;
  logic            ready;
  logic            rx_valid;
  logic [    31:0] rx_data;
  logic            spi_sclk;
  logic            spi_mosi;
  logic [CS_N-1:0] spi_cs_n;
  logic            spi_miso;
  logic [     3:0] cs_n_all;
  logic [     3:0] adc_miso;
  logic [     3:0] adc_drive;
  logic            miso_junk;

  as_spi_master #(
      .CS_N(CS_N)
  ) dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_div       (div),
      .i_frame_bits(frame_bits),
      .i_cpol      (cpol),
      .i_cpha      (cpha),
      .i_setup     (setup),
      .i_hold      (hold),
      .i_quiet     (quiet),
      .i_start     (start),
      .i_start_cs  (start_cs),
      .i_start_cmd (start_cmd),
      .o_ready     (ready),
      .o_rx_valid  (rx_valid),
      .o_rx_data   (rx_data),
      .o_spi_sclk  (spi_sclk),
      .o_spi_mosi  (spi_mosi),
      .o_spi_cs_n  (spi_cs_n),
      .i_spi_miso  (spi_miso)
  );

  always_comb begin
    cs_n_all = 4'hF;
    cs_n_all[CS_N-1:0] = spi_cs_n;
  end

  for (genvar c = 0; c < 4; c++) begin : g_adc
    as_adc_model u_adc (
        .i_clk  (clk),
        .i_now  (now),
        .i_cs_n (cs_n_all[c]),
        .i_sclk (spi_sclk),
        .i_mosi (spi_mosi),
        .o_miso (adc_miso[c]),
        .o_drive(adc_drive[c])
    );
  end

  always @(negedge clk) miso_junk <= 1'($urandom);
  always_comb begin
    spi_miso = miso_junk;
    for (int c = 0; c < 4; c++) if (adc_drive[c]) spi_miso = adc_miso[c];
  end

  as_spi_mon #(
      .CS_N(CS_N)
  ) u_mon (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_now  (now),
      .i_cs_n (spi_cs_n),
      .i_sclk (spi_sclk),
      .i_mosi (spi_mosi)
  );

  // ---------------------------------------------------------------- checking
  int unsigned n_checks;
  int unsigned n_fail;
  string test_name;
  int unsigned n_frames;
  int unsigned n_words;

  function automatic void fail(string what);
    n_fail++;
    $error("%s", what);
    if (n_fail >= ERROR_STOP) begin
      $display("TEST FAILED: %s, stopped after %0d mismatches", test_name, n_fail);
      $finish;
    end
  endfunction

  function automatic void chk(bit ok, string what);
    n_checks++;
    if (!ok) fail(what);
  endfunction

  // Receive words in order, with their clock; mismatches counted apart when
  // a run expects them (the delay limit's far side).
  typedef struct {
    longint unsigned clk;
    logic [31:0]     word;
  } rx_t;
  rx_t rx_q[$];
  // Frames started by the bench: chip select and command, in order.
  typedef struct {
    int unsigned cs;
    logic [31:0] cmd;
  } start_t;
  start_t start_q[$];

  always @(posedge clk) begin
    if (rst_n && rx_valid) rx_q.push_back('{now, rx_data});
    // No start while not ready; ready never with a chip select low.
    if (rst_n) begin
      chk(!(start && !ready), $sformatf("clock %0d: start while not ready", now));
      chk(!(ready && spi_cs_n != '1), $sformatf("clock %0d: ready with a chip select low", now));
    end
  end

  // ---------------------------------------------------------------- frames
  typedef struct {
    int unsigned div;
    int unsigned bits;
    bit          cpol;
    bit          cpha;
    int unsigned setup;
    int unsigned hold;
    int unsigned quiet;
    int unsigned d;
  } cfg_t;

  cfg_t cfg;

  task automatic apply(input cfg_t c);
    cfg = c;
    @(posedge clk);
    #2;
    div = 8'(c.div);
    frame_bits = 6'(c.bits);
    cpol = c.cpol;
    cpha = c.cpha;
    setup = 8'(c.setup);
    hold = 8'(c.hold);
    quiet = 8'(c.quiet);
    u_mon.cpol = c.cpol;
    u_mon.cpha = c.cpha;
    set_adc(c);
  endtask

  `define AS_ADC_SET(IDX) \
    g_adc[IDX].u_adc.cpol = c.cpol; \
    g_adc[IDX].u_adc.cpha = c.cpha; \
    g_adc[IDX].u_adc.frame_bits = c.bits; \
    g_adc[IDX].u_adc.pipelined = 1'b1; \
    g_adc[IDX].u_adc.miso_delay = c.d; \
    g_adc[IDX].u_adc.data_shift = 0; \
    g_adc[IDX].u_adc.data_w = 32; \
    for (int ch = 0; ch < 16; ch++) g_adc[IDX].u_adc.values[ch] = $urandom;
  function automatic void set_adc(input cfg_t c);
    `AS_ADC_SET(0)
    `AS_ADC_SET(1)
    `AS_ADC_SET(2)
    `AS_ADC_SET(3)
  endfunction
  `undef AS_ADC_SET

  // The word the converter of chip select cs sent in its oldest logged frame.
  function automatic logic [31:0] adc_word(input int unsigned cs, output bit found);
    as_frame_log_t f;
    found = 1'b0;
    case (cs)
      0:
      if (g_adc[0].u_adc.log_q.size() > 0) begin
        found = 1'b1;
        f = g_adc[0].u_adc.log_q.pop_front();
      end
      1:
      if (g_adc[1].u_adc.log_q.size() > 0) begin
        found = 1'b1;
        f = g_adc[1].u_adc.log_q.pop_front();
      end
      2:
      if (g_adc[2].u_adc.log_q.size() > 0) begin
        found = 1'b1;
        f = g_adc[2].u_adc.log_q.pop_front();
      end
      default:
      if (g_adc[3].u_adc.log_q.size() > 0) begin
        found = 1'b1;
        f = g_adc[3].u_adc.log_q.pop_front();
      end
    endcase
    return found ? f.miso_word : '0;
  endfunction

  function automatic void clear_logs();
    for (int c = 0; c < 4; c++) begin
      case (c)
        0: g_adc[0].u_adc.log_q.delete();
        1: g_adc[1].u_adc.log_q.delete();
        2: g_adc[2].u_adc.log_q.delete();
        default: g_adc[3].u_adc.log_q.delete();
      endcase
    end
    u_mon.frame_q.delete();
    rx_q.delete();
    start_q.delete();
  endfunction

  // Start n frames, each in the first clock the master is ready (gap 0) or
  // some clocks later; then wait until the last receive word is out.
  task automatic burst(input int unsigned n, input int unsigned max_gap);
    for (int i = 0; i < int'(n); i++) begin
      int unsigned gap = (max_gap == 0) ? 0 : $urandom_range(max_gap);
      start_t s;
      s.cs  = $urandom_range(CS_N - 1);
      s.cmd = $urandom;
      // Look at o_ready after the edge has loaded it: the start then goes
      // with the clock in which the master is ready.
      @(posedge clk);
      #2;
      while (!ready) begin
        @(posedge clk);
        #2;
      end
      repeat (gap) begin
        @(posedge clk);
        #2;
      end
      start = 1'b1;
      start_cs = 2'(s.cs);
      start_cmd = s.cmd;
      start_q.push_back(s);
      @(posedge clk);
      #2 start = 1'b0;
    end
    // The last frame's word and quiet time.
    repeat (4 * cfg.bits * (cfg.div + 1) + cfg.setup + cfg.hold + cfg.quiet + 2 * cfg.div + 20)
      @(posedge clk);
  endtask

  // The frames of the last burst: timing from the monitor, words from the
  // converters, F from the last SCLK edge. Returns the word mismatches.
  function automatic int unsigned check_burst(input bit back_to_back, input bit words_must_match);
    int unsigned bad_words = 0;
    int unsigned idx = 0;
    chk(u_mon.frame_q.size() == start_q.size() && rx_q.size() == start_q.size(), $sformatf(
        "%0d frames started, %0d on the pins, %0d receive words",
        start_q.size(),
        u_mon.frame_q.size(),
        rx_q.size()
        ));
    while (u_mon.frame_q.size() > 0 && rx_q.size() > 0 && start_q.size() > 0) begin
      spi_frame_t f = u_mon.frame_q.pop_front();
      rx_t r = rx_q.pop_front();
      start_t s = start_q.pop_front();
      longint unsigned h = cfg.div + 1;
      longint unsigned e_last = f.rise_clk - (cfg.hold + 1);
      longint unsigned f_exp = cfg.cpha ? e_last + cfg.div + 3 : e_last + 2;
      logic [31:0] mask = (cfg.bits == 32) ? 32'hFFFF_FFFF : ((32'h1 << cfg.bits) - 1);
      bit found;
      logic [31:0] sent = adc_word(s.cs, found) & mask;
      bit ok;
      n_frames++;
      ok = f.cs == s.cs && f.setup == cfg.setup + 1 && f.hold == cfg.hold + 1 &&
          f.edges == 2 * cfg.bits && f.half_min == h && f.half_max == h && f.idle_at_fall &&
          f.idle_at_rise && f.bits == cfg.bits && f.mosi_word == (s.cmd & mask) &&
          f.mosi_setup_min >= 1 && f.mosi_hold_min >= 1;
      if (back_to_back && idx > 0) ok = ok && (f.quiet == cfg.quiet + 1);
      chk(ok, $sformatf(
          "frame %0d (cs %0d, clock %0d): cs %0d setup %0d hold %0d quiet %0d edges %0d half %0d..%0d idle %b%b MOSI %h setup %0d hold %0d; expected setup %0d hold %0d quiet %0d half %0d MOSI %h",
          idx,
          s.cs,
          f.fall_clk,
          f.cs,
          f.setup,
          f.hold,
          f.quiet,
          f.edges,
          f.half_min,
          f.half_max,
          f.idle_at_fall,
          f.idle_at_rise,
          f.mosi_word,
          f.mosi_setup_min,
          f.mosi_hold_min,
          cfg.setup + 1,
          cfg.hold + 1,
          cfg.quiet + 1,
          h,
          s.cmd & mask
          ));
      chk(r.clk == f_exp, $sformatf(
          "frame %0d: receive word in clock %0d, expected F = %0d", idx, r.clk, f_exp));
      chk(found, $sformatf("frame %0d: the converter logged no frame", idx));
      n_words++;
      if (r.word != sent) begin
        bad_words++;
        if (words_must_match) begin
          chk(1'b0, $sformatf(
              "frame %0d (mode %0d DIV %0d d %0d): received %h, the converter sent %h",
              idx,
              {
                cfg.cpol, cfg.cpha
              },
              cfg.div,
              cfg.d,
              r.word,
              sent
              ));
        end
      end else n_checks++;
      idx++;
    end
    return bad_words;
  endfunction

  // A configuration the converter can follow at MISO delay d (the
  // specification's rules: d <= 2 DIV + 1, SETUP >= DIV, HOLD >= DIV - d).
  function automatic cfg_t legal_cfg(input int unsigned div_v, input int unsigned d_v,
                                     input int unsigned time_max);
    cfg_t c;
    c.div   = div_v;
    c.d     = d_v;
    c.bits  = $urandom_range(32, 8);
    c.cpol  = 1'($urandom);
    c.cpha  = 1'($urandom);
    c.setup = div_v + $urandom_range(time_max);
    if (c.setup > 255) c.setup = 255;
    c.hold = ((div_v > d_v) ? div_v - d_v : 0) + $urandom_range(time_max);
    if (c.hold > 255) c.hold = 255;
    c.quiet = $urandom_range(time_max);
    return c;
  endfunction

  // ---------------------------------------------------------------- cases
  // Every mode at DIV 0, 1, 7 and 255, with extreme setup, hold and quiet.
  task automatic t_modes();
    int unsigned divs[4] = '{0, 1, 7, 255};
    for (int mode = 0; mode < 4; mode++) begin
      foreach (divs[i]) begin
        cfg_t c = legal_cfg(divs[i], (divs[i] == 255) ? 15 : 2 * divs[i] + 1, 3);
        c.cpol = mode[1];
        c.cpha = mode[0];
        c.bits = (i % 2 == 0) ? 8 : 32;
        if (i == 3) begin
          c.setup = 255;
          c.hold  = 255;
          c.quiet = 255;
        end else if (i == 0) begin
          c.setup = 0;
          c.hold  = 0;
          c.quiet = 0;
          c.d     = 1;
        end
        apply(c);
        clear_logs();
        burst((i == 3) ? 2 : 6, 0);
        void'(check_burst(1'b1, 1'b1));
      end
    end
  endtask

  // Random configurations and gaps, resets in operation.
  task automatic t_random();
    int unsigned rounds = 60;
    void'($value$plusargs("rounds=%d", rounds));
    for (int r = 0; r < int'(rounds); r++) begin
      int unsigned div_v = ($urandom_range(4) == 0) ? $urandom_range(255) : $urandom_range(6);
      int unsigned d_v = $urandom_range((2 * div_v + 1 > 15) ? 15 : 2 * div_v + 1);
      cfg_t c = legal_cfg(div_v, d_v, 6);
      bit gap = 1'($urandom);
      apply(c);
      clear_logs();
      if ($urandom_range(5) == 0) begin
        // Reset somewhere in a frame, then a clean burst.
        fork
          burst(3, 0);
          begin
            repeat ($urandom_range(3 * c.bits * (c.div + 1) + 20)) @(posedge clk);
            #2 rst_n = 1'b0;
            repeat (1 + $urandom_range(2)) @(posedge clk);
            #2 rst_n = 1'b1;
          end
        join_any
        disable fork;
        #2 start = 1'b0;
        rst_n = 1'b1;
        repeat (3 * c.bits * (c.div + 1) + c.setup + c.hold + c.quiet + 40) @(posedge clk);
        u_mon.restart();
        chk(spi_cs_n == '1 && spi_sclk == cpol && !spi_mosi && ready, "idle pins after reset");
        clear_logs();
      end
      burst($urandom_range(5, 1), gap ? 8 : 0);
      void'(check_burst(!gap, 1'b1));
    end
  endtask

  // The specification's table: the smallest DIV for MISO delay d is
  // max(0, ceil((d - 1) / 2)); at one less, words arrive late.
  task automatic t_delay_limit();
    int unsigned ok_runs = 0;
    int unsigned late_runs = 0;
    int unsigned late_seen = 0;
    for (int d = 0; d <= 9; d++) begin
      int unsigned div_min = (d <= 1) ? 0 : (d - 1 + 1) / 2;
      for (int mode = 0; mode < 4; mode++) begin
        cfg_t c = legal_cfg(div_min, d, 2);
        c.cpol  = mode[1];
        c.cpha  = mode[0];
        // The tightest times the rules allow.
        c.setup = div_min;
        c.hold  = (div_min > d) ? div_min - d : 0;
        apply(c);
        clear_logs();
        burst(4, 0);
        void'(check_burst(1'b1, 1'b1));
        ok_runs++;
        if (div_min > 0 || d >= 2) begin
          // One DIV below: at least one bit of a random word is missed.
          int unsigned bad;
          c.div = (div_min == 0) ? 0 : div_min - 1;
          if (div_min == 0) continue;
          c.setup = c.div;
          c.hold  = 255;
          apply(c);
          clear_logs();
          burst(4, 0);
          bad = check_burst(1'b1, 1'b0);
          late_runs++;
          if (bad > 0) late_seen++;
          chk(bad > 0, $sformatf(
              "d %0d at DIV %0d (below the table's %0d): every word still right", d, c.div, div_min
              ));
        end
      end
    end
    $display(
        "delay limit: d 0 to 9 at DIV_min in all modes: %0d runs with every word right; at DIV_min - 1: %0d of %0d runs with late bits",
        ok_runs, late_seen, late_runs);
  endtask

  // ---------------------------------------------------------------- run
  initial begin
    longint unsigned limit_clocks = 5_000_000;
    void'($value$plusargs("max_clocks=%d", limit_clocks));
    repeat (limit_clocks) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d clocks", limit_clocks);
  end

  initial begin
    int unsigned seed = 1;
    n_checks = 0;
    n_fail = 0;
    n_frames = 0;
    n_words = 0;
    test_name = "directed";
    void'($value$plusargs("test=%s", test_name));
    if ($value$plusargs("seed=%d", seed)) process::self().srandom(seed);
    rst_n = 1'b0;
    start = 1'b0;
    start_cs = '0;
    start_cmd = '0;
    div = '0;
    frame_bits = 6'd16;
    cpol = 1'b0;
    cpha = 1'b0;
    setup = '0;
    hold = '0;
    quiet = '0;
    repeat (4) @(posedge clk);
    #2 rst_n = 1'b1;
    u_mon.restart();
    case (test_name)
      "directed": begin
        t_modes();
        t_delay_limit();
      end
      "random": t_random();
      default:  fail($sformatf("unknown test %s", test_name));
    endcase
    repeat (10) @(posedge clk);
    chk(u_mon.multi_cs_clocks == 0, "two chip selects low");
    $display("checks: %0d frames timed, %0d receive words compared", n_frames, n_words);
    if (n_frames == 0) fail("no frames checked");
    if (n_fail == 0) $display("TEST PASSED: %s, %0d checks", test_name, n_checks);
    else $display("TEST FAILED: %s, %0d mismatch(es)", test_name, n_fail);
    $finish;
  end

endmodule
