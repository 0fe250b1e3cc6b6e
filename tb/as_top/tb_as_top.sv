// Top-level bench of as_adc_seq: SPI ADC slave models on every chip select,
// the SPI timing monitor, the trigger driver, a Wishbone master with its
// protocol checker, and the reference model of as_top_pkg compared with every
// output in every clock. +test=NAME; the targets print TARGET lines.
module tb_as_top
  import as_top_pkg::*;
#(
    parameter int unsigned SEQ_N = 8,
    parameter int unsigned CS_N  = 4
);
  localparam int unsigned HALF = 10;
  localparam int unsigned ERROR_STOP = 30;
  localparam int unsigned CHANNELS = 16;

  typedef as_model#(SEQ_N, CS_N) model_t;

  // ---------------------------------------------------------------- clock, pins, DUT
  logic clk;
  initial clk = 1'b0;
  always #(HALF) clk = ~clk;

  // Clock number: during the clock after rising edge k it reads k.
  longint unsigned now;
  initial now = 0;
  always @(posedge clk) now <= now + 1;

  logic            rst_n;
  logic            trig_zero;
  logic            trig_peak;
  logic            spi_sclk;
  logic            spi_mosi;
  logic [CS_N-1:0] spi_cs_n;
  logic            spi_miso;
  logic            limit;
  logic            irq;
  logic [     3:0] cs_n_all;
  logic [     3:0] adc_miso;
  logic [     3:0] adc_drive;
  logic            miso_junk;

  rt_wb_if wb (.clk(clk));

  rt_wb_checker u_wb_chk (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_cyc  (wb.cyc),
      .i_stb  (wb.stb),
      .i_we   (wb.we),
      .i_adr  (wb.adr),
      .i_sel  (wb.sel),
      .i_dat_w(wb.dat_w),
      .i_dat_r(wb.dat_r),
      .i_ack  (wb.ack),
      .i_err  (wb.err)
  );

  as_trig_drv u_trig (
      .i_clk      (clk),
      .i_now      (now),
      .o_trig_zero(trig_zero),
      .o_trig_peak(trig_peak)
  );

  // A synthesized netlist has no parameters: its test defines AS_GATE_LEVEL.
`ifndef AS_GATE_LEVEL
  as_adc_seq #(
      .SEQ_N(SEQ_N),
      .CS_N (CS_N)
  ) dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_wb_cyc   (wb.cyc),
      .i_wb_stb   (wb.stb),
      .i_wb_we    (wb.we),
      .i_wb_adr   (wb.adr),
      .i_wb_sel   (wb.sel),
      .i_wb_dat   (wb.dat_w),
      .o_wb_dat   (wb.dat_r),
      .o_wb_ack   (wb.ack),
      .o_wb_err   (wb.err),
      .i_trig_zero(trig_zero),
      .i_trig_peak(trig_peak),
      .o_spi_sclk (spi_sclk),
      .o_spi_mosi (spi_mosi),
      .o_spi_cs_n (spi_cs_n),
      .i_spi_miso (spi_miso),
      .o_limit    (limit),
      .o_irq      (irq)
  );
`else
  as_adc_seq dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_wb_cyc   (wb.cyc),
      .i_wb_stb   (wb.stb),
      .i_wb_we    (wb.we),
      .i_wb_adr   (wb.adr),
      .i_wb_sel   (wb.sel),
      .i_wb_dat   (wb.dat_w),
      .o_wb_dat   (wb.dat_r),
      .o_wb_ack   (wb.ack),
      .o_wb_err   (wb.err),
      .i_trig_zero(trig_zero),
      .i_trig_peak(trig_peak),
      .o_spi_sclk (spi_sclk),
      .o_spi_mosi (spi_mosi),
      .o_spi_cs_n (spi_cs_n),
      .i_spi_miso (spi_miso),
      .o_limit    (limit),
      .o_irq      (irq)
  );
`endif

  // One converter on each of the four chip-select lines; the lines a
  // narrower set lacks stay high.
  always_comb begin
    cs_n_all = 4'hF;
    cs_n_all[CS_N-1:0] = spi_cs_n;
  end

  for (genvar c = 0; c < 4; c++) begin : g_adc
    as_adc_model #(
        .CHANNELS(CHANNELS)
    ) u_adc (
        .i_clk  (clk),
        .i_now  (now),
        .i_cs_n (cs_n_all[c]),
        .i_sclk (spi_sclk),
        .i_mosi (spi_mosi),
        .o_miso (adc_miso[c]),
        .o_drive(adc_drive[c])
    );
  end

  // The MISO line: the converter that drives it, else junk that changes in
  // every clock (nothing may depend on it).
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
  model_t mdl;
  int unsigned n_checks;
  longint unsigned n_clock_checks;
  int unsigned n_fail;
  string test_name;
  longint unsigned trace_from;
  longint unsigned trace_to;
  // Clocks of every trigger as the pins show it: hardware pulses (with the
  // sources selected) and START requests; cleared by the tests.
  longint unsigned sw_start_q[$];
  bit two_drivers_seen;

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

  // At every rising edge, before the design's flops load: the outputs of the
  // clock that ends against the model, then the model steps over that clock.
  always @(posedge clk) begin
    if (mdl != null) begin
      step_in_t in;
      bit strobe = 1'b0;
      strobe = wb.cyc && wb.stb;
      if (now >= trace_from && now <= trace_to) begin
        $display(
            "clk %0d rst_n=%b trig=%b%b cs_n=%b(exp %b) sclk=%b(%b) mosi=%b(%b) miso=%b limit=%b(%b) irq=%b(%b) wb cyc=%b we=%b adr=%03h ack=%b(%b) err=%b(%b) | seq %0d dly %0d m %0d cnt %0d edge %0d",
            now, rst_n, trig_zero, trig_peak, spi_cs_n, mdl.cs_n[CS_N-1:0], spi_sclk, mdl.sclk,
            spi_mosi, mdl.mosi, spi_miso, limit, mdl.limit, irq, mdl.irq, wb.cyc, wb.we, {
            wb.adr, 2'b00}, wb.ack, mdl.ack_r && strobe, wb.err, mdl.err_r && strobe, mdl.sstate,
            mdl.dcount, mdl.mstate, mdl.mcount, mdl.edge_no);
      end
      if (mdl.valid && mdl.clk == now) clock_check(strobe);
      // Before the first reset edge the chip selects are the flops' start
      // values, which no specification constrains: count from the model's
      // first valid clock on.
      if (mdl.valid && (adc_drive[0] + adc_drive[1] + adc_drive[2] + adc_drive[3] > 1))
        two_drivers_seen = 1'b1;
      // START requests as the bus shows them (the request clock).
      if (rst_n && strobe && !wb.ack && !wb.err && wb.we && {wb.adr, 2'b00} == R_START &&
          wb.sel[0] && wb.dat_w[0] && !(mdl.ack_r || mdl.err_r)) begin
        sw_start_q.push_back(now);
      end
      in.rst_n = rst_n;
      in.trig_zero = trig_zero;
      in.trig_peak = trig_peak;
      in.cyc = wb.cyc;
      in.stb = wb.stb;
      in.we = wb.we;
      in.adr = wb.adr;
      in.sel = wb.sel;
      in.dat = wb.dat_w;
      in.miso = spi_miso;
      mdl.clk = now;
      mdl.step(in);
    end
  end

  function automatic void clock_check(bit strobe);
    bit ok = 1'b1;
    string what = "";
    n_clock_checks++;
    if (spi_cs_n !== mdl.cs_n[CS_N-1:0] || spi_sclk !== mdl.sclk || spi_mosi !== mdl.mosi) begin
      ok = 1'b0;
      what = {
        what,
        $sformatf(
            " spi cs_n=%b sclk=%b mosi=%b, expected cs_n=%b sclk=%b mosi=%b",
            spi_cs_n,
            spi_sclk,
            spi_mosi,
            mdl.cs_n[CS_N-1:0],
            mdl.sclk,
            mdl.mosi
        )
      };
    end
    if (limit !== mdl.limit || irq !== mdl.irq) begin
      ok   = 1'b0;
      what = {what, $sformatf(" limit=%b irq=%b, expected %b %b", limit, irq, mdl.limit, mdl.irq)};
    end
    if (wb.ack !== (mdl.ack_r && strobe) || wb.err !== (mdl.err_r && strobe)) begin
      ok = 1'b0;
      what = {
        what,
        $sformatf(
            " ack=%b err=%b, expected %b %b",
            wb.ack,
            wb.err,
            mdl.ack_r && strobe,
            mdl.err_r && strobe
        )
      };
    end
    if (wb.ack === 1'b1 && !wb.we && wb.dat_r !== mdl.rdata_r) begin
      ok = 1'b0;
      what = {
        what, $sformatf(" read %03h: %h, expected %h", {wb.adr, 2'b00}, wb.dat_r, mdl.rdata_r)
      };
    end
    if (!ok) fail($sformatf("clock %0d:%s", now, what));
  endfunction

  // ---------------------------------------------------------------- stimulus helpers
  task automatic clocks(input int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  // Reset for n clocks; inputs change 2 time units after the rising edge.
  task automatic do_reset(input int unsigned n);
    @(posedge clk);
    #2 rst_n = 1'b0;
    repeat (n) @(posedge clk);
    #2 rst_n = 1'b1;
    u_mon.restart();
  endtask

  // One process runs every Wishbone transfer, so that the master's task body
  // exists once: Verilator inlines a task at each of its calls.
  typedef struct {
    bit          we;
    logic [11:0] addr;
    logic [31:0] data;
    logic [3:0]  sel;
  } wb_req_t;
  typedef struct {
    logic [31:0] rdata;
    logic        err;
  } wb_resp_t;
  mailbox #(wb_req_t)  wb_req_mb = new();
  mailbox #(wb_resp_t) wb_resp_mb = new();

  initial begin
    forever begin
      wb_req_t  r;
      wb_resp_t a;
      wb_req_mb.get(r);
      wb.wb_xfer(r.we, r.addr, r.data, r.sel, 1'b0, a.rdata, a.err);
      wb_resp_mb.put(a);
    end
  end

  task automatic wb_do(input bit we, input logic [11:0] addr, input logic [31:0] data,
                       input logic [3:0] sel, output logic [31:0] rdata, output logic err);
    wb_resp_t a;
    wb_req_mb.put('{we, addr, data, sel});
    wb_resp_mb.get(a);
    rdata = a.rdata;
    err   = a.err;
  endtask

  function automatic void chk_resp(input bit we, input logic [11:0] addr, input logic [31:0] data,
                                   input logic [3:0] sel, input logic resp_err, input bit exp_err);
    chk(resp_err == exp_err, $sformatf(
        "%s %03h = %h (sel %b): %s, expected %s",
        we ? "write" : "read",
        addr,
        data,
        sel,
        resp_err ? "ERR" : "ACK",
        exp_err ? "ERR" : "ACK"
        ));
  endfunction

  task automatic wr(input logic [11:0] addr, input logic [31:0] data, input bit exp_err = 1'b0,
                    input logic [3:0] sel = 4'hF);
    logic resp_err;
    logic [31:0] unused;
    wb_do(1'b1, addr, data, sel, unused, resp_err);
    chk_resp(1'b1, addr, data, sel, resp_err, exp_err);
  endtask

  task automatic rd(input logic [11:0] addr, output logic [31:0] data, input bit exp_err = 1'b0);
    logic resp_err;
    wb_do(1'b0, addr, '0, 4'hF, data, resp_err);
    chk_resp(1'b0, addr, data, 4'hF, resp_err, exp_err);
  endtask

  // Read and compare with a value the test states (on top of the model).
  task automatic rd_expect(input logic [11:0] addr, input logic [31:0] value, input string what);
    logic [31:0] data;
    rd(addr, data);
    chk(data == value, $sformatf("%s: read %03h = %h, expected %h", what, addr, data, value));
  endtask

  // Wait end_clk the sequencer is idle (STATUS.BUSY low, and the model's too).
  task automatic wait_idle(input int unsigned limit_clocks = 400000);
    logic [31:0] st;
    int unsigned guard = 0;
    do begin
      rd(R_STATUS, st);
      guard++;
      if (guard > limit_clocks / 3) begin
        fail("wait_idle: the sequencer stays busy");
        return;
      end
    end while (st[3] || mdl.busy());
  endtask

  // ---------------------------------------------------------------- configuration
  typedef struct {
    int unsigned div;
    int unsigned bits;
    bit          cpol;
    bit          cpha;
    int unsigned setup;
    int unsigned hold;
    int unsigned quiet;
    int unsigned len;
    bit          pipe;
    int unsigned delay;
    int unsigned shift;
    int unsigned width;
    int unsigned miso_delay;
  } cfg_t;

  cfg_t cfg;

  // The converters' frame layout for a config: channel in the top four bits
  // of the frame, the value at SHIFT with WIDTH bits below it.
  task automatic adc_setup(input cfg_t c);
    for (int a = 0; a < 4; a++) begin
      case (a)
        0: adc_cfg0(c);
        1: adc_cfg1(c);
        2: adc_cfg2(c);
        default: adc_cfg3(c);
      endcase
    end
    u_mon.cpol = c.cpol;
    u_mon.cpha = c.cpha;
  endtask

  `define AS_ADC_CFG(NAME, IDX) \
  task automatic NAME(input cfg_t c); \
    g_adc[IDX].u_adc.cpol = c.cpol; \
    g_adc[IDX].u_adc.cpha = c.cpha; \
    g_adc[IDX].u_adc.frame_bits = c.bits; \
    g_adc[IDX].u_adc.pipelined = c.pipe; \
    g_adc[IDX].u_adc.miso_delay = c.miso_delay; \
    g_adc[IDX].u_adc.chan_lsb = c.bits - 4; \
    g_adc[IDX].u_adc.data_shift = c.shift; \
    g_adc[IDX].u_adc.data_w = c.width; \
  endtask
  `AS_ADC_CFG(adc_cfg0, 0)
  `AS_ADC_CFG(adc_cfg1, 1)
  `AS_ADC_CFG(adc_cfg2, 2)
  `AS_ADC_CFG(adc_cfg3, 3)
  `undef AS_ADC_CFG

  function automatic logic [31:0] adc_value(input int unsigned a, input int unsigned ch);
    case (a)
      0: return g_adc[0].u_adc.values[ch];
      1: return g_adc[1].u_adc.values[ch];
      2: return g_adc[2].u_adc.values[ch];
      default: return g_adc[3].u_adc.values[ch];
    endcase
  endfunction

  function automatic void adc_set_value(input int unsigned a, input int unsigned ch,
                                        input logic [31:0] v);
    case (a)
      0: g_adc[0].u_adc.values[ch] = v;
      1: g_adc[1].u_adc.values[ch] = v;
      2: g_adc[2].u_adc.values[ch] = v;
      default: g_adc[3].u_adc.values[ch] = v;
    endcase
  endfunction

  function automatic int unsigned adc_config_errors();
    return g_adc[0].u_adc.config_errors + g_adc[1].u_adc.config_errors +
        g_adc[2].u_adc.config_errors + g_adc[3].u_adc.config_errors;
  endfunction

  function automatic void adc_power_up();
    g_adc[0].u_adc.power_up();
    g_adc[1].u_adc.power_up();
    g_adc[2].u_adc.power_up();
    g_adc[3].u_adc.power_up();
  endfunction

  function automatic void adc_random_values();
    for (int a = 0; a < 4; a++)
    for (int ch = 0; ch < int'(CHANNELS); ch++) adc_set_value(a, ch, $urandom);
  endfunction

  // Frame length from CS fall to the next CS fall (the specification's T_frame).
  function automatic int unsigned t_frame(input cfg_t c);
    return (c.setup + 1) + (2 * c.bits - 1) * (c.div + 1) + (c.hold + 1) + (c.quiet + 1);
  endfunction

  // Clocks from a trigger input to the sequence end Z, for M frames.
  function automatic int unsigned t_sequence(input cfg_t c);
    int unsigned m = c.len + (c.pipe ? 1 : 0);
    int unsigned last_fall = 3 + c.delay + (m - 1) * t_frame(c);
    int unsigned e_last = last_fall + (c.setup + 1) + (2 * c.bits - 1) * (c.div + 1);
    int unsigned f_last = c.cpha ? e_last + c.div + 3 : e_last + 2;
    int unsigned r_last = e_last + c.hold + 1;
    return ((f_last + 3) > (r_last + c.quiet)) ? f_last + 3 : r_last + c.quiet;
  endfunction

  // A random configuration the converters can follow: SETUP >= DIV and
  // HOLD >= DIV - d, d <= 2 DIV + 1 (the specification's MISO delay rules).
  function automatic cfg_t random_cfg(input int unsigned div_max = 12,
                                      input int unsigned time_max = 12);
    cfg_t c;
    c.div = $urandom_range(div_max);
    c.bits = $urandom_range(32, 8);
    c.cpol = 1'($urandom);
    c.cpha = 1'($urandom);
    c.miso_delay = $urandom_range(2 * c.div + 1);
    if (c.miso_delay > 15) c.miso_delay = 15;
    c.setup = c.div + $urandom_range(time_max);
    if (c.setup > 255) c.setup = 255;
    c.hold = $urandom_range(time_max) + ((c.div > c.miso_delay) ? c.div - c.miso_delay : 0);
    if (c.hold > 255) c.hold = 255;
    c.quiet = $urandom_range(time_max);
    c.len   = $urandom_range(SEQ_N, 1);
    c.pipe  = 1'($urandom);
    c.delay = $urandom_range(40);
    c.width = $urandom_range((c.bits - 4 > 16) ? 16 : c.bits - 4, 1);
    c.shift = $urandom_range(c.bits - 4 - c.width);
    return c;
  endfunction

  // Program a configuration and a table: entry k on chip select cs_of[k]
  // with channel ch_of[k] in the top four frame bits.
  int unsigned tab_cs[SEQ_MAX];
  int unsigned tab_ch[SEQ_MAX];

  task automatic prog_cfg(input cfg_t c);
    cfg = c;
    adc_setup(c);
    wr(R_SPI_CFG, {14'h0, c.cpha, c.cpol, 2'b00, 6'(c.bits), 8'(c.div)});
    wr(R_SPI_TIME, {8'h0, 8'(c.quiet), 8'(c.hold), 8'(c.setup)});
    wr(R_SEQ_CFG, {23'h0, c.pipe, 4'h0, 4'(c.len - 1)});
    wr(R_DELAY, {16'h0, 16'(c.delay)});
    wr(R_FORMAT, {20'h0, 4'(c.width - 1), 3'h0, 5'(c.shift)});
    for (int k = 0; k < int'(c.len); k++) begin
      logic [31:0] word = 32'($urandom);
      word = (word & ~(32'hF << (c.bits - 4))) | (32'(tab_ch[k]) << (c.bits - 4));
      wr(off_cmd(k), word);
      wr(off_cssel(k), 32'(tab_cs[k]));
    end
  endtask

  // A random table: channels random, chip selects random (or one for all).
  function automatic void random_table(input bit one_cs);
    int unsigned cs0 = $urandom_range(CS_N - 1);
    for (int k = 0; k < int'(SEQ_MAX); k++) begin
      tab_cs[k] = one_cs ? cs0 : $urandom_range(CS_N - 1);
      tab_ch[k] = $urandom_range(CHANNELS - 1);
    end
  endfunction

  // What entry k must read after a sequence: the value of the channel it
  // commanded from its converter, in WIDTH bits. In pipelined mode the
  // converter of entry k is also that of frame k+1 (one chip select).
  function automatic logic [15:0] expected_result(input int unsigned k);
    logic [31:0] mask = (32'h1 << cfg.width) - 1;
    return 16'(adc_value(tab_cs[k], tab_ch[k]) & mask);
  endfunction

  // Every result against the converter models (independent of the model).
  int unsigned n_result_checks;
  int unsigned n_result_bad;
  task automatic check_results(input string what);
    for (int k = 0; k < int'(cfg.len); k++) begin
      logic [31:0] v;
      rd(off_result(k), v);
      n_result_checks++;
      if (v[15:0] != expected_result(k)) n_result_bad++;
      chk(v[15:0] == expected_result(k), $sformatf(
          "%s: RESULT[%0d] = %h, expected %h (cs %0d channel %0d)",
          what,
          k,
          v[15:0],
          expected_result(
              k
          ),
          tab_cs[k],
          tab_ch[k]
          ));
    end
  endtask

  // ---------------------------------------------------------------- SPI frame checks
  int unsigned n_frames_checked;
  longint unsigned fig_mosi_setup_min;
  longint unsigned fig_mosi_hold_min;
  longint unsigned fig_setup_min;
  bit fig_timing_ok;

  // ---------------------------------------------------------------- cases
  // Every register's reset value, masks, lanes and each ERR cause.
  task automatic t_regs();
    logic [31:0] v;
    rd_expect(R_ID, ID_VALUE, "ID");
    rd_expect(R_CTRL, 32'h0, "CTRL reset");
    rd_expect(R_START, 32'h0, "START reads 0");
    rd_expect(R_STATUS, 32'h0, "STATUS reset");
    rd_expect(R_IRQ_EN, 32'h0, "IRQ_EN reset");
    rd_expect(R_SEQ_CFG, 32'h0, "SEQ_CFG reset");
    rd_expect(R_SPI_CFG, 32'h0000_1000, "SPI_CFG reset");
    rd_expect(R_SPI_TIME, 32'h0, "SPI_TIME reset");
    rd_expect(R_DELAY, 32'h0, "DELAY reset");
    rd_expect(R_FORMAT, 32'h0000_0F00, "FORMAT reset");
    rd_expect(R_SEQ_COUNT, 32'h0, "SEQ_COUNT reset");
    rd_expect(R_OVR_COUNT, 32'h0, "OVR_COUNT reset");
    rd_expect(R_LIMIT_FLAGS, 32'h0, "LIMIT_FLAGS reset");
    for (int k = 0; k < int'(SEQ_N); k++) begin
      rd_expect(off_cmd(k), 32'h0, "CMD reset");
      rd_expect(off_cssel(k), 32'h0, "CSSEL reset");
      rd_expect(off_window(k), 32'hFFFF_0000, "WINDOW reset");
      rd_expect(off_result(k), 32'h0, "RESULT reset");
      rd(off_cmd(k) + 12'hC, v, 1'b1);
      wr(off_cmd(k) + 12'hC, 32'h1, 1'b1);
    end
    // Read-only registers.
    wr(R_ID, 32'h0, 1'b1);
    wr(R_SEQ_COUNT, 32'h1, 1'b1);
    wr(R_OVR_COUNT, 32'h1, 1'b1);
    wr(off_result(0), 32'h1, 1'b1);
    // Unmapped offsets.
    foreach (unmapped_probe[i]) begin
      rd(unmapped_probe[i], v, 1'b1);
      wr(unmapped_probe[i], 32'hFFFF_FFFF, 1'b1);
    end
    if (SEQ_N < SEQ_MAX) begin
      rd(off_cmd(SEQ_N), v, 1'b1);
      wr(off_cmd(SEQ_N), 32'h1, 1'b1);
      wr(off_window(SEQ_N), 32'h1, 1'b1);
      rd(off_result(SEQ_N), v, 1'b1);
      rd(off_result(SEQ_MAX - 1), v, 1'b1);
      // LEN_M1 at SEQ_N or above.
      wr(R_SEQ_CFG, 32'(SEQ_N), 1'b1);
      wr(R_SEQ_CFG, 32'h0000_000F, 1'b1);
    end
    wr(R_SEQ_CFG, 32'(SEQ_N - 1) | 32'h100);
    rd_expect(R_SEQ_CFG, 32'(SEQ_N - 1) | 32'h100, "SEQ_CFG written");
    // Every writable bit, then the fields alone.
    wr(R_CTRL, 32'hFFFF_FFFF);
    rd_expect(R_CTRL, M_CTRL, "CTRL mask");
    wr(R_CTRL, 32'h0);
    wr(R_IRQ_EN, 32'hFFFF_FFFF);
    rd_expect(R_IRQ_EN, M_IRQ_EN, "IRQ_EN mask");
    wr(R_IRQ_EN, 32'h0);
    wr(R_SPI_CFG, 32'hFFFF_E0FF);  // FRAME_BITS 32 plus every other bit
    rd_expect(R_SPI_CFG, 32'h0003_20FF, "SPI_CFG mask");
    wr(R_SPI_TIME, 32'hFFFF_FFFF);
    rd_expect(R_SPI_TIME, M_SPI_TIME, "SPI_TIME mask");
    wr(R_DELAY, 32'hFFFF_FFFF);
    rd_expect(R_DELAY, M_DELAY, "DELAY mask");
    wr(R_FORMAT, 32'hFFFF_FFFF);
    rd_expect(R_FORMAT, M_FORMAT, "FORMAT mask");
    // FRAME_BITS outside 8 to 32, checked after the lane merge.
    wr(R_SPI_CFG, 32'h0000_0700, 1'b1);
    wr(R_SPI_CFG, 32'h0000_2100, 1'b1);
    wr(R_SPI_CFG, 32'h0000_0000, 1'b1);
    wr(R_SPI_CFG, 32'h0000_3F00, 1'b1);
    wr(R_SPI_CFG, 32'h0000_0800);
    wr(R_SPI_CFG, 32'h0000_0055, 1'b0, 4'b0001);  // lane 0 only: FRAME_BITS stays 8
    rd_expect(R_SPI_CFG, 32'h0000_0855, "SPI_CFG lane 0");
    wr(R_SPI_CFG, 32'h0000_0400, 1'b1, 4'b0010);  // lane 1: FRAME_BITS 4
    wr(R_SPI_CFG, 32'hFFFF_2000, 1'b0, 4'b0010);
    rd_expect(R_SPI_CFG, 32'h0000_2055, "SPI_CFG lane 1");
    wr(R_SPI_CFG, 32'h0003_0000, 1'b0, 4'b0100);
    rd_expect(R_SPI_CFG, 32'h0003_2055, "SPI_CFG lane 2");
    // Lanes not written keep CPOL, CPHA and PIPE set.
    wr(R_SPI_CFG, 32'h0000_0866, 1'b0, 4'b0011);
    rd_expect(R_SPI_CFG, 32'h0003_0866, "SPI_CFG lanes 0 and 1 with CPOL and CPHA set");
    wr(R_SEQ_CFG, 32'h0000_0100);
    wr(R_SEQ_CFG, 32'h0000_0000, 1'b0, 4'b0001);
    rd_expect(R_SEQ_CFG, 32'h0000_0100, "SEQ_CFG lane 0 with PIPE set");
    wr(R_SEQ_CFG, 32'h0000_0000);
    // Lanes not written keep SETUP, HOLD and QUIET.
    wr(R_SPI_TIME, 32'h0003_0201);
    wr(R_SPI_TIME, 32'h00FF_FFAA, 1'b0, 4'b0001);
    rd_expect(R_SPI_TIME, 32'h0003_02AA, "SPI_TIME lane 0 with HOLD and QUIET set");
    wr(R_SPI_TIME, 32'h0044_5500, 1'b0, 4'b0110);
    rd_expect(R_SPI_TIME, 32'h0044_55AA, "SPI_TIME lanes 1 and 2 with SETUP set");
    wr(R_SPI_TIME, 32'h0000_0000);
    wr(R_SPI_CFG, 32'h0000_1000);
    // Partial lanes on a table entry.
    wr(off_cmd(0), 32'h1122_3344);
    wr(off_cmd(0), 32'hAABB_CCDD, 1'b0, 4'b1010);
    rd_expect(off_cmd(0), 32'hAA22_CC44, "CMD lanes");
    wr(off_window(0), 32'h1234_5678, 1'b0, 4'b0011);
    rd_expect(off_window(0), 32'hFFFF_5678, "WINDOW lanes");
    wr(off_window(0), 32'hFFFF_0000);
    // Chip select beyond CS_N.
    for (int c = 0; c < 4; c++) begin
      wr(off_cssel(SEQ_N - 1), 32'(c), c >= int'(CS_N));
      wr(off_cssel(SEQ_N - 1), 32'hFFFF_FFFC | 32'(c), c >= int'(CS_N));
    end
    wr(off_cssel(SEQ_N - 1), 32'h0);
    // A write without lanes changes nothing.
    wr(R_DELAY, 32'h0000_1234);
    wr(R_DELAY, 32'h0000_0000, 1'b0, 4'b0000);
    rd_expect(R_DELAY, 32'h0000_1234, "DELAY after a write without lanes");
    wr(R_START, 32'h1, 1'b0, 4'b1110);  // no lane 0: no start
    clocks(8);
    rd_expect(R_STATUS, 32'h0, "START without lane 0 starts nothing");
    wr(R_DELAY, 32'h0);
    wr(R_SEQ_CFG, 32'h0);
    t_locked();
  endtask

  logic [11:0] unmapped_probe[8] = '{
      12'h034,
      12'h038,
      12'h0FC,
      12'h040,
      12'h2FC,
      12'h400,
      12'hFFC,
      12'h800
  };

  // Locked writes while the sequencer is busy, and the unlocked ones.
  task automatic t_locked();
    logic [31:0] v;
    cfg_t c = random_cfg(2, 3);
    c.delay = 300;
    c.pipe  = 1'b0;
    c.len   = 1;
    random_table(1'b0);
    prog_cfg(c);
    wr(R_START, 32'h1);
    clocks(5);
    rd_expect(R_STATUS, 32'h8, "STATUS.BUSY in DELAY");
    wr(R_SEQ_CFG, 32'h0, 1'b1);
    wr(R_SPI_CFG, 32'h0000_1000, 1'b1);
    wr(R_SPI_TIME, 32'h0, 1'b1);
    wr(R_DELAY, 32'h0, 1'b1);
    wr(R_FORMAT, 32'h0F00, 1'b1);
    wr(off_cmd(0), 32'h0, 1'b1);
    wr(off_cssel(0), 32'h0, 1'b1);
    wr(off_cssel(0), 32'h0, 1'b1, 4'b0000);
    // Never locked.
    wr(R_CTRL, 32'h0);
    wr(R_IRQ_EN, 32'h0);
    wr(R_STATUS, 32'h0);
    wr(R_LIMIT_FLAGS, 32'h0);
    wr(off_window(0), 32'hFFFF_0000);
    // A start while busy is an overrun, not ERR.
    wr(R_START, 32'h1);
    rd(R_DELAY, v);
    wait_idle();
    rd_expect(R_OVR_COUNT, 32'h1, "OVR_COUNT after a START while busy");
    rd_expect(R_STATUS, 32'h3, "STATUS DONE and OVR");
    wr(R_STATUS, 32'h2);
    rd_expect(R_STATUS, 32'h1, "OVR cleared");
    rd_expect(R_OVR_COUNT, 32'h0, "OVR_COUNT cleared with OVR");
    wr(R_STATUS, 32'h1, 1'b0, 4'b1110);  // no lane 0: nothing cleared
    rd_expect(R_STATUS, 32'h1, "DONE kept by a W1C without lane 0");
    wr(R_STATUS, 32'h1);
    rd_expect(R_SEQ_COUNT, 32'h1, "SEQ_COUNT");
    check_results("locked");
  endtask

  // The lock target: trigger input (or START request) to the first CS fall,
  // over 1,000 PWM periods at DELAY 0, 37 and 1,000, from one source.
  task automatic t_lock(input int unsigned src);
    int unsigned delays[3] = '{0, 37, 1000};
    string src_name = (src == 0) ? "zero" : ((src == 1) ? "peak" : "start");
    int unsigned periods = 1000;
    longint unsigned lat_min[3];
    longint unsigned lat_max[3];
    int unsigned hits = 0;
    int unsigned total = 0;
    void'($value$plusargs("periods=%d", periods));
    for (int di = 0; di < 3; di++) begin
      cfg_t c = random_cfg(2, 4);
      int unsigned period;
      int unsigned m;
      longint unsigned trig_q[$];
      spi_frame_t fr_q[$];
      c.delay = delays[di];
      c.len = $urandom_range((SEQ_N < 3) ? SEQ_N : 3, 1);
      m = c.len + (c.pipe ? 1 : 0);
      random_table(c.pipe);
      adc_random_values();
      prog_cfg(c);
      period = t_sequence(c) + 8 + $urandom_range(40);
      wr(R_CTRL, (src == 0) ? 32'h1 : ((src == 1) ? 32'h2 : 32'h0));
      u_trig.pulse_q.delete();
      sw_start_q.delete();
      u_mon.frame_q.delete();
      if (src < 2) begin
        int unsigned seen = 0;
        longint unsigned base;
        // Both pulses run; only the selected one triggers.
        u_trig.start_pwm(period, 1'b1, 1'b1);
        base = (src == 1) ? u_trig.peak_pulses : u_trig.zero_pulses;
        // Register reads run all the while, at every phase of the period.
        while (seen < periods) begin
          logic [31:0] v;
          rd((($urandom_range(3) == 0) ? R_STATUS : off_result($urandom_range(SEQ_N - 1))), v);
          seen = int'(((src == 1) ? u_trig.peak_pulses : u_trig.zero_pulses) - base);
        end
        u_trig.stop();
        foreach (u_trig.pulse_q[i]) begin
          if (u_trig.pulse_q[i].peak == (src == 1)) trig_q.push_back(u_trig.pulse_q[i].clk);
        end
      end else begin
        for (int p = 0; p < int'(periods); p++) begin
          wr(R_START, 32'h1);
          clocks(period - 3);
        end
        foreach (sw_start_q[i]) trig_q.push_back(sw_start_q[i]);
      end
      wait_idle();
      clocks(4);
      fr_q = u_mon.frame_q;
      lat_min[di] = 64'hFFFF_FFFF_FFFF_FFFF;
      lat_max[di] = 0;
      // Sequence i's first frame is frame i x M.
      foreach (trig_q[i]) begin
        longint unsigned lat = 0;
        bit found = (i * m < fr_q.size());
        if (found) lat = fr_q[i*m].fall_clk - trig_q[i];
        total++;
        if (found && lat == 3 + c.delay) hits++;
        if (found && lat < lat_min[di]) lat_min[di] = lat;
        if (found && lat > lat_max[di]) lat_max[di] = lat;
        chk(found && lat == 3 + c.delay, $sformatf(
            "lock %s DELAY %0d: trigger %0d at clock %0d, first CS fall %0d clocks later, expected %0d",
            src_name,
            c.delay,
            i,
            trig_q[i],
            lat,
            3 + c.delay
            ));
      end
      chk(trig_q.size() >= periods && fr_q.size() == trig_q.size() * m, $sformatf(
          "lock %s DELAY %0d: %0d triggers and %0d frames, expected at least %0d and %0d a trigger",
          src_name,
          c.delay,
          trig_q.size(),
          fr_q.size(),
          periods,
          m
          ));
      check_frames(m);
      check_results($sformatf("lock %s DELAY %0d", src_name, c.delay));
      rd_expect(R_OVR_COUNT, 32'h0, "no overrun in the lock run");
    end
    $display(
        "TARGET lock_%s: %0d of %0d triggers with the first CS edge at 3 + DELAY; latency %0d..%0d at DELAY 0, %0d..%0d at 37, %0d..%0d at 1000 (target every trigger, %0d PWM periods at each DELAY, latency exactly 3 + DELAY)",
        src_name, hits, total, lat_min[0], lat_max[0], lat_min[1], lat_max[1], lat_min[2],
        lat_max[2], periods);
    chk(hits == total && total >= 3 * periods, "lock target missed");
  endtask

  // Frames of sequences of M frames each: every frame timed, and the quiet
  // time between two frames of one sequence exact (M 0: at least).
  function automatic void check_frames(input int unsigned m);
    int unsigned idx = 0;
    while (u_mon.frame_q.size() > 0) begin
      spi_frame_t f = u_mon.frame_q.pop_front();
      longint unsigned h = cfg.div + 1;
      longint unsigned exp_su_mosi = cfg.cpha ? h : ((cfg.setup + 1 < h) ? cfg.setup + 1 : h);
      // The last bit of a CPHA 1 frame is held end_clk the CS rise only.
      longint unsigned exp_hd_mosi = (cfg.cpha && cfg.hold + 1 < h) ? cfg.hold + 1 : h;
      bit ok;
      bit quiet_ok = 1'b1;
      n_frames_checked++;
      ok = f.setup == cfg.setup + 1 && f.hold == cfg.hold + 1 && f.edges == 2 * cfg.bits &&
          f.half_min == h && f.half_max == h && f.idle_at_fall && f.idle_at_rise &&
          f.bits == cfg.bits && f.mosi_setup_min >= exp_su_mosi && f.mosi_hold_min >= exp_hd_mosi;
      // Inside a sequence the quiet time is exact. Before a sequence's first
      // frame it is at least the previous sequence's, whose configuration
      // may have been another: not checked here.
      if (f.quiet != 64'hFFFF_FFFF_FFFF_FFFF && m != 0 && idx % m != 0) begin
        quiet_ok = (f.quiet == cfg.quiet + 1);
      end
      idx++;
      if (f.mosi_setup_min < fig_mosi_setup_min) fig_mosi_setup_min = f.mosi_setup_min;
      if (f.mosi_hold_min < fig_mosi_hold_min) fig_mosi_hold_min = f.mosi_hold_min;
      if (f.setup < fig_setup_min) fig_setup_min = f.setup;
      if (!(ok && quiet_ok)) fig_timing_ok = 1'b0;
      chk(ok && quiet_ok, $sformatf(
          "frame cs %0d at clock %0d: setup %0d hold %0d quiet %0d edges %0d half %0d..%0d bits %0d idle %b%b MOSI setup %0d hold %0d; expected setup %0d hold %0d quiet %0d edges %0d half %0d MOSI >= %0d/%0d",
          f.cs,
          f.fall_clk,
          f.setup,
          f.hold,
          f.quiet,
          f.edges,
          f.half_min,
          f.half_max,
          f.bits,
          f.idle_at_fall,
          f.idle_at_rise,
          f.mosi_setup_min,
          f.mosi_hold_min,
          cfg.setup + 1,
          cfg.hold + 1,
          cfg.quiet + 1,
          2 * cfg.bits,
          h,
          exp_su_mosi,
          exp_hd_mosi
          ));
    end
  endfunction

  // The SPI timing target: modes 0 to 3 at DIV 0 (the smallest for d <= 1),
  // 7 and 255, plain and pipelined; every frame timed, every result against
  // the converter models.
  task automatic t_spi();
    int unsigned divs[3] = '{0, 7, 255};
    int unsigned bits_list[4] = '{8, 16, 24, 32};
    int unsigned n_seq = 0;
    int unsigned res_before = n_result_checks;
    int unsigned res_bad_before = n_result_bad;
    int unsigned frames_before = n_frames_checked;
    int unsigned fail_before = n_fail;
    for (int mode = 0; mode < 4; mode++) begin
      for (int di = 0; di < 3; di++) begin
        for (int pl = 0; pl < 2; pl++) begin
          cfg_t c;
          int unsigned m;
          c.div = divs[di];
          c.cpol = mode[1];
          c.cpha = mode[0];
          c.bits = bits_list[(mode+di+pl)%4];
          c.miso_delay = (di == 0) ? 1 : ((di == 1) ? 15 : 15);
          c.setup = c.div + $urandom_range(3);
          if (c.setup > 255) c.setup = 255;
          c.hold  = ((c.div > c.miso_delay) ? c.div - c.miso_delay : 0) + $urandom_range(3);
          c.quiet = $urandom_range(5);
          // The longest CS times with the slowest clock.
          if (di == 2) begin
            c.setup = 255;
            c.hold  = 255;
            c.quiet = 255;
          end
          c.pipe = pl[0];
          c.len = (di == 2) ? 1 : $urandom_range(SEQ_N, 1);
          c.delay = $urandom_range(20);
          c.width = $urandom_range((c.bits - 4 > 16) ? 16 : c.bits - 4, 1);
          c.shift = $urandom_range(c.bits - 4 - c.width);
          m = c.len + (c.pipe ? 1 : 0);
          random_table(c.pipe);
          adc_random_values();
          prog_cfg(c);
          u_mon.frame_q.delete();
          wr(R_START, 32'h1);
          wait_idle();
          clocks(4);
          chk(u_mon.frame_q.size() == m, $sformatf(
              "mode %0d DIV %0d: %0d frames, expected %0d", mode, c.div, u_mon.frame_q.size(), m));
          check_frames(m);
          check_results($sformatf("mode %0d DIV %0d %s", mode, c.div, c.pipe ? "pipelined" : "plain"
                        ));
          n_seq++;
        end
      end
    end
    $display(
        "TARGET spi_timing: %0d frames of %0d sequences in modes 0-3 at DIV 0, 7, 255 with SCLK period 2 x (DIV + 1), CS setup SETUP + 1, hold HOLD + 1, quiet QUIET + 1: %s; MOSI stable at least %0d clocks before and %0d after every sampling edge (target all as programmed, MOSI stable around every sampling edge)",
        n_frames_checked - frames_before, n_seq, fig_timing_ok ? "all as programmed" : "MISSED",
        fig_mosi_setup_min, fig_mosi_hold_min);
    $display(
        "TARGET spi_results: %0d results read, %0d mismatches against the ADC model's value for the commanded channel, plain and pipelined (target 0 mismatches)",
        n_result_checks - res_before, n_result_bad - res_bad_before);
    chk(fig_timing_ok && n_fail == fail_before, "SPI timing target missed");
  endtask

  // The overrun target: random triggers from both pulses and START, spaced
  // around the sequence length; every trigger is accounted from the pins.
  task automatic t_overrun();
    cfg_t c = random_cfg(2, 4);
    int unsigned m;
    int unsigned rounds = 400;
    longint unsigned trig_q[$];
    longint unsigned in_seq = 0;
    longint unsigned outside = 0;
    longint unsigned started_ok = 0;
    longint unsigned lost = 0;
    longint unsigned z_prev = 0;
    longint unsigned t_acc = 0;
    int unsigned fi = 0;
    logic [31:0] ovr_read;
    spi_frame_t fr_q[$];
    void'($value$plusargs("rounds=%d", rounds));
    c.delay = $urandom_range(60);
    m = c.len + (c.pipe ? 1 : 0);
    random_table(c.pipe);
    adc_random_values();
    prog_cfg(c);
    wr(R_CTRL, 32'h3);
    u_trig.pulse_q.delete();
    sw_start_q.delete();
    u_mon.frame_q.delete();
    u_trig.spacing = t_sequence(c) / 3 + 2;
    u_trig.zero_en = 1'b1;
    u_trig.peak_en = 1'b1;
    u_trig.mode = u_trig.TRIG_RANDOM;
    for (int r = 0; r < int'(rounds); r++) begin
      if ($urandom_range(3) == 0) wr(R_START, 32'h1);
      else clocks($urandom_range(t_sequence(c) / 4 + 1));
    end
    u_trig.stop();
    clocks(2);
    wait_idle();
    clocks(4);
    rd(R_OVR_COUNT, ovr_read);
    // Trigger clocks, merged: zero, peak and START in one clock are one.
    foreach (u_trig.pulse_q[i]) trig_q.push_back(u_trig.pulse_q[i].clk);
    foreach (sw_start_q[i]) trig_q.push_back(sw_start_q[i]);
    trig_q.sort();
    fr_q = u_mon.frame_q;
    for (int i = 0; i < trig_q.size(); i++) begin
      longint unsigned t = trig_q[i];
      if (i > 0 && t == trig_q[i-1]) continue;
      // Inside: input clocks t_acc + 1 to Z - 1 of the running sequence.
      if (t_acc != 0 && t > t_acc && t < z_prev) begin
        in_seq++;
        continue;
      end
      outside++;
      if (fi + m <= fr_q.size() && fr_q[fi].fall_clk == t + 3 + c.delay) begin
        longint unsigned r_last = fr_q[fi+m-1].rise_clk;
        longint unsigned e_last = r_last - (c.hold + 1);
        longint unsigned f_last = c.cpha ? e_last + c.div + 3 : e_last + 2;
        started_ok++;
        z_prev = (f_last + 3 > r_last + c.quiet) ? f_last + 3 : r_last + c.quiet;
        t_acc  = t;
        fi += m;
      end else begin
        lost++;
        chk(1'b0, $sformatf("overrun: trigger at clock %0d outside a sequence started none", t));
      end
    end
    chk(fi == fr_q.size(), $sformatf(
        "overrun: %0d frames on the pins, %0d accounted for", fr_q.size(), fi));
    chk(ovr_read == 32'(in_seq), $sformatf(
        "overrun: OVR_COUNT %0d, %0d triggers inside a sequence", ovr_read, in_seq));
    chk(in_seq > 20 && outside > 20, $sformatf(
        "overrun: too few triggers inside (%0d) or outside (%0d)", in_seq, outside));
    check_frames(m);
    $display(
        "TARGET overrun: %0d of %0d triggers inside a running sequence counted (OVR_COUNT %0d); %0d of %0d outside started a sequence at 3 + DELAY, %0d lost (target all counted, none lost)",
        (ovr_read == 32'(in_seq)) ? in_seq : 0, in_seq, ovr_read, started_ok, outside, lost);
  endtask

  // Windows below, inside, above and LO > HI; flags, W1C, o_limit, o_irq.
  task automatic t_limit();
    cfg_t c = random_cfg(1, 2);
    logic [15:0] exp_flags = '0;
    logic [31:0] v;
    c.pipe  = 1'b0;
    c.len   = SEQ_N;
    c.width = (c.bits - 4 > 16) ? 16 : c.bits - 4;
    c.shift = 0;
    random_table(1'b0);
    adc_random_values();
    prog_cfg(c);
    for (int k = 0; k < int'(SEQ_N); k++) begin
      logic [15:0] r = expected_result(k);
      logic [15:0] lo;
      logic [15:0] hi;
      case (k % 4)
        0: begin  // inside
          lo = r;
          hi = r;
        end
        1: begin  // below (LO above the result), if it can be
          lo = (r == 16'hFFFF) ? r : r + 1;
          hi = 16'hFFFF;
        end
        2: begin  // above
          lo = 16'h0;
          hi = (r == 0) ? 0 : r - 1;
        end
        default: begin  // LO > HI: always out
          lo = 16'h8000;
          hi = 16'h7FFF;
        end
      endcase
      wr(off_window(k), {hi, lo});
      if (r < lo || r > hi) exp_flags[k] = 1'b1;
    end
    wr(R_IRQ_EN, 32'h4);
    wr(R_START, 32'h1);
    wait_idle();
    clocks(3);
    rd_expect(R_LIMIT_FLAGS, 32'(exp_flags), "limit flags from the windows");
    chk(limit == (exp_flags != 0) && irq == (exp_flags != 0), "o_limit and o_irq from the flags");
    // Clear the flags one at a time, o_limit falls after the last.
    for (int k = 0; k < int'(SEQ_N); k++) begin
      wr(R_LIMIT_FLAGS, 32'h1 << k);
      exp_flags[k] = 1'b0;
      rd_expect(R_LIMIT_FLAGS, 32'(exp_flags), "limit flags after a W1C");
    end
    chk(!limit, "o_limit low after the last clear");
    // W1C writes in every clock of a run: one lands in the clock of a new
    // out-of-window result, which wins (the model checks every clock).
    for (int k = 0; k < int'(SEQ_N); k++) wr(off_window(k), 32'h0000_FFFF);  // LO > HI
    wr(R_START, 32'h1);
    for (int i = 0; i < 60; i++) wr(R_LIMIT_FLAGS, 32'hFFFF, 1'b0, 4'(1 << (i % 2)));
    wait_idle();
    wr(R_LIMIT_FLAGS, 32'hFFFF);
    for (int k = 0; k < int'(SEQ_N); k++) wr(off_window(k), 32'hFFFF_0000);
    wr(R_IRQ_EN, 32'h0);
    check_results("limit");
  endtask

  // Prescale: every (PRESCALE + 1)-th selected event; a CTRL write clears
  // the count; zero and peak in one clock are one event; a START with a
  // hardware trigger in one clock is one trigger.
  task automatic t_prescale();
    cfg_t c = random_cfg(0, 1);
    logic [31:0] v;
    logic [31:0] count0;
    c.len   = 1;
    c.pipe  = 1'b0;
    c.delay = 0;
    c.bits  = 8;
    c.width = 4;
    c.shift = 0;
    random_table(1'b0);
    prog_cfg(c);
    for (int p = 0; p < 4; p++) begin
      int unsigned period = t_sequence(c) + 10;
      rd(R_SEQ_COUNT, count0);
      wr(R_CTRL, 32'h1 | (32'(p) << 8));
      u_trig.start_pwm(period, 1'b1, 1'b1);
      clocks(period * 4 * (p + 1) - 2);
      u_trig.stop();
      wait_idle();
      rd(R_SEQ_COUNT, v);
      chk(v - count0 == 4, $sformatf(
          "PRESCALE %0d: %0d sequences for %0d zero pulses", p, v - count0, 4 * (p + 1)));
    end
    // Both pulses in one clock: one event; with PRESCALE 1 two such clocks
    // give one sequence.
    wr(R_CTRL, 32'h3 | (32'h1 << 8));
    rd(R_SEQ_COUNT, count0);
    for (int i = 0; i < 2; i++) begin
      @(posedge clk);
      u_trig.force_zero = 1'b1;
      u_trig.force_peak = 1'b1;
      clocks(t_sequence(c) + 5);
    end
    wait_idle();
    rd(R_SEQ_COUNT, v);
    chk(v - count0 == 1, "zero and peak in one clock are one event");
    // START and a hardware trigger in one clock: one trigger, no overrun.
    wr(R_CTRL, 32'h1);
    rd(R_OVR_COUNT, count0);
    fork
      wr(R_START, 32'h1);
      begin
        @(posedge clk);
        u_trig.force_zero = 1'b1;
      end
    join
    wait_idle();
    rd(R_OVR_COUNT, v);
    // Whether the two landed in one clock, the model has checked every clock.
    wr(R_CTRL, 32'h0);
  endtask

  // Interrupt causes, each raising o_irq, and a masked one.
  task automatic t_irq();
    cfg_t c = random_cfg(0, 1);
    c.len   = 1;
    c.pipe  = 1'b0;
    c.delay = 50;
    random_table(1'b0);
    prog_cfg(c);
    wr(R_STATUS, 32'h3);
    wr(R_IRQ_EN, 32'h0);
    wr(R_START, 32'h1);
    wait_idle();
    clocks(2);
    chk(!irq, "DONE masked: no interrupt");
    wr(R_IRQ_EN, 32'h1);
    clocks(2);
    chk(irq, "DONE enabled: o_irq");
    wr(R_STATUS, 32'h1);
    clocks(2);
    chk(!irq, "DONE cleared: o_irq low");
    wr(R_IRQ_EN, 32'h2);
    wr(R_START, 32'h1);
    wr(R_START, 32'h1);
    clocks(2);
    chk(irq, "OVR enabled: o_irq");
    wait_idle();
    wr(R_STATUS, 32'h3);
    wr(R_IRQ_EN, 32'h0);
    clocks(2);
    chk(!irq, "causes cleared");
  endtask

  // Reset in DELAY, in SHIFT, in HOLD and in QUIET, then a clean sequence.
  task automatic t_reset();
    for (int where = 0; where < 4; where++) begin
      cfg_t c = random_cfg(3, 4);
      longint unsigned t0;
      int unsigned wait_clocks;
      c.delay = 40;
      c.hold  = 200;
      c.quiet = 200;
      c.len   = (SEQ_N > 1) ? 2 : 1;
      c.pipe  = 1'b0;
      random_table(1'b0);
      adc_random_values();
      prog_cfg(c);
      wr(R_START, 32'h1);
      // From the START write's end: the first CS fall is about DELAY later.
      case (where)
        0: wait_clocks = 10;
        1: wait_clocks = c.delay + c.setup + 2 + c.bits * (c.div + 1);
        2: wait_clocks = c.delay + c.setup + 2 + 2 * c.bits * (c.div + 1) + 100;
        default: wait_clocks = c.delay + c.setup + 2 + 2 * c.bits * (c.div + 1) + 300;
      endcase
      clocks(wait_clocks);
      do_reset(1 + $urandom_range(3));
      u_mon.frame_q.delete();
      clocks(2);
      rd_expect(R_STATUS, 32'h0, "STATUS after reset");
      rd_expect(R_SPI_CFG, 32'h0000_1000, "SPI_CFG after reset");
      rd_expect(R_SEQ_COUNT, 32'h0, "SEQ_COUNT after reset");
      rd_expect(off_result(0), 32'h0, "RESULT after reset");
      c.hold  = c.div;
      c.quiet = 2;
      prog_cfg(c);
      wr(R_START, 32'h1);
      wait_idle();
      check_frames(c.len);
      check_results("after reset");
    end
  endtask

  bit reset_done;

  // Random rounds: configurations, tables, windows, triggers of every source,
  // register traffic with ERR cases, and now and then a reset in operation.
  task automatic t_random();
    int unsigned rounds = 40;
    void'($value$plusargs("rounds=%d", rounds));
    for (int r = 0; r < int'(rounds); r++) begin
      cfg_t c = random_cfg(($urandom_range(7) == 0) ? 40 : 4, 10);
      bit do_rst = ($urandom_range(5) == 0);
      int unsigned len_clocks;
      int unsigned m;
      logic [31:0] count0;
      reset_done = 1'b0;
      // The last round's triggers may have started a sequence.
      wait_idle();
      random_table(c.pipe);
      adc_random_values();
      prog_cfg(c);
      m = c.len + (c.pipe ? 1 : 0);
      for (int k = 0; k < int'(c.len); k++) begin
        if ($urandom_range(3) == 0) wr(off_window(k), 32'($urandom));
      end
      wr(R_IRQ_EN, 32'($urandom_range(7)));
      wr(R_CTRL, 32'($urandom_range(3)) | (32'($urandom_range(2)) << 8));
      u_mon.frame_q.delete();
      rd(R_SEQ_COUNT, count0);
      if ($urandom_range(1)) begin
        u_trig.start_pwm(t_sequence(c) / 2 + $urandom_range(2 * t_sequence(c)), 1'($urandom),
                         1'($urandom));
      end else begin
        u_trig.spacing = t_sequence(c) / 2 + 2;
        u_trig.zero_en = 1'($urandom);
        u_trig.peak_en = 1'($urandom);
        u_trig.mode = u_trig.TRIG_RANDOM;
      end
      len_clocks = 3 * t_sequence(c) + $urandom_range(2000);
      fork
        begin
          if (do_rst) begin
            clocks($urandom_range(len_clocks));
            do_reset(1 + $urandom_range(2));
            // The registers are at their reset values now, which the
            // converters are not set up for: no more starts this round.
            reset_done = 1'b1;
          end
        end
        begin
          longint unsigned end_clk = now + len_clocks;
          while (now < end_clk) random_access(c);
        end
      join
      u_trig.stop();
      if (do_rst) begin
        clocks(4);
        u_mon.frame_q.delete();
        continue;
      end
      wait_idle();
      clocks(4);
      check_frames(0);
      begin
        logic [31:0] cnt;
        rd(R_SEQ_COUNT, cnt);
        // Results of this round's configuration, once a sequence has ended.
        if (cnt != count0) check_results($sformatf("random round %0d", r));
      end
      wr(R_STATUS, 32'h3);
      wr(R_LIMIT_FLAGS, 32'hFFFF);
    end
  endtask

  // One random register access: reads anywhere, writes that leave the
  // round's configuration as it is (locked ones with their own value, so
  // they ERR only when busy), bad values, W1C, windows and START.
  task automatic random_access(input cfg_t c);
    logic [31:0] v;
    logic resp_err;
    int unsigned k = $urandom_range(SEQ_N - 1);
    if (reset_done) begin
      rd(R_STATUS, v);
      return;
    end
    case ($urandom_range(
        11
    ))
      0: rd(R_SEQ_COUNT, v);
      1: wr(R_START, 32'h1);
      2: wr(R_STATUS, 32'($urandom_range(3)));
      3: wr(R_LIMIT_FLAGS, 32'($urandom));
      4: wr(off_window(k), 32'($urandom), 1'b0, 4'($urandom));
      5: wr(R_IRQ_EN, 32'($urandom_range(7)));
      6: wb_do(1'b1, R_DELAY, {16'h0, 16'(c.delay)}, 4'hF, v, resp_err);
      7: wb_do(1'b1, off_cmd(k), read_model_cmd(k), 4'($urandom), v, resp_err);
      8: begin
        // FRAME_BITS 0: always ERR.
        wb_do(1'b1, R_SPI_CFG, 32'h0, 4'hF, v, resp_err);
        chk(resp_err, "SPI_CFG with FRAME_BITS 0 must be ERR");
      end
      9: wb_do(1'b0, 12'($urandom_range(1023) * 4), 32'h0, 4'hF, v, resp_err);
      10: rd(R_STATUS, v);
      default: rd(off_result(k), v);
    endcase
  endtask

  function automatic logic [31:0] read_model_cmd(input int unsigned k);
    return mdl.cmd[k];
  endfunction

  // OVR_COUNT saturates at 65535: START writes back to back while long
  // sequences run, until the count is there, then more.
  task automatic t_ovr_sat();
    cfg_t c = random_cfg(0, 1);
    logic [31:0] v;
    int unsigned starts = 0;
    c.len   = 1;
    c.pipe  = 1'b0;
    c.delay = 65535;
    random_table(1'b0);
    prog_cfg(c);
    wr(R_IRQ_EN, 32'h2);
    do begin
      for (int i = 0; i < 1000; i++) wr(R_START, 32'h1);
      starts += 1000;
      rd(R_OVR_COUNT, v);
    end while (v != 32'hFFFF && starts < 300000);
    chk(v == 32'hFFFF, $sformatf("OVR_COUNT %0d after %0d START writes", v, starts));
    for (int i = 0; i < 20; i++) wr(R_START, 32'h1);
    rd_expect(R_OVR_COUNT, 32'hFFFF, "OVR_COUNT saturated");
    rd(R_STATUS, v);
    chk(v[1] && v[3], $sformatf("STATUS %h: OVR and BUSY expected with a sequence running", v));
    chk(irq, "o_irq from OVR");
    wait_idle();
    wr(R_STATUS, 32'h2);
    rd_expect(R_OVR_COUNT, 32'h0, "OVR_COUNT cleared");
    wr(R_IRQ_EN, 32'h0);
  endtask

  // A result field beyond the frame (SHIFT + WIDTH > N): the bits above the
  // frame read 0 (the model checks every read), WIDTH 1 and 16.
  task automatic t_format();
    cfg_t c = random_cfg(1, 2);
    logic [31:0] v;
    c.pipe = 1'b0;
    c.len  = SEQ_N;
    c.bits = 8;
    random_table(1'b0);
    adc_random_values();
    // The converters keep a layout they can follow (a 4-bit value below the
    // channel); FORMAT alone selects other bits.
    c.shift = 0;
    c.width = 4;
    prog_cfg(c);
    for (int f = 0; f < 3; f++) begin
      int unsigned shift = (f == 0) ? 6 : ((f == 1) ? 0 : 31);
      int unsigned width = (f == 1) ? 1 : 16;
      wr(R_FORMAT, {20'h0, 4'(width - 1), 3'h0, 5'(shift)});
      wr(R_START, 32'h1);
      wait_idle();
      for (int k = 0; k < int'(SEQ_N); k++) rd(off_result(k), v);
      if (f == 2) chk(v == 32'h0, "SHIFT 31 of an 8-bit frame reads 0");
    end
  endtask

  // Every directed case in one run, in this order; each case is called from
  // one place only (Verilator inlines a task at each of its calls).
  localparam string DIRECTED[6] = '{"regs", "limit", "prescale", "irq", "format", "reset"};

  task automatic run_test(input string name);
    string run_list[$];
    if (name == "directed") foreach (DIRECTED[k]) run_list.push_back(DIRECTED[k]);
    else run_list.push_back(name);
    foreach (run_list[k]) begin
      case (run_list[k])
        "regs": t_regs();
        "limit": t_limit();
        "prescale": t_prescale();
        "irq": t_irq();
        "reset": t_reset();
        "format": t_format();
        "lock_zero", "lock_peak", "lock_start":
        t_lock((run_list[k] == "lock_zero") ? 0 : ((run_list[k] == "lock_peak") ? 1 : 2));
        "spi": t_spi();
        "overrun": t_overrun();
        "random": t_random();
        "ovr_sat": t_ovr_sat();
        default: fail($sformatf("unknown test %s", run_list[k]));
      endcase
    end
  endtask

  // ---------------------------------------------------------------- run
  initial begin
    longint unsigned limit_clocks = 20_000_000;
    void'($value$plusargs("max_clocks=%d", limit_clocks));
    repeat (limit_clocks) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d clocks", limit_clocks);
  end

  initial begin
    int unsigned seed = 1;
    n_checks = 0;
    n_clock_checks = 0;
    n_fail = 0;
    n_result_checks = 0;
    n_result_bad = 0;
    n_frames_checked = 0;
    fig_mosi_setup_min = 64'hFFFF_FFFF_FFFF_FFFF;
    fig_mosi_hold_min = 64'hFFFF_FFFF_FFFF_FFFF;
    fig_setup_min = 64'hFFFF_FFFF_FFFF_FFFF;
    fig_timing_ok = 1'b1;
    two_drivers_seen = 1'b0;
    test_name = "directed";
    trace_from = 1;
    trace_to = 0;
    void'($value$plusargs("trace_from=%d", trace_from));
    void'($value$plusargs("trace_to=%d", trace_to));
    void'($value$plusargs("test=%s", test_name));
    if ($value$plusargs("seed=%d", seed)) process::self().srandom(seed);
    rst_n = 1'b0;
    mdl   = new();
    repeat (4) @(posedge clk);
    #2 rst_n = 1'b1;
    u_mon.restart();
    u_mon.frame_q.delete();
    clocks(3);
    run_test(test_name);
    clocks(20);
    chk(u_wb_chk.report() == 0, "Wishbone protocol checker found problems");
    chk(u_mon.multi_cs_clocks == 0, $sformatf(
        "%0d clock(s) with two chip selects low", u_mon.multi_cs_clocks));
    chk(!two_drivers_seen, "two converters drove MISO in one clock");
    chk(adc_config_errors() == 0, "a converter model saw a frame it cannot follow");
    $display("checks: %0d clocks compared against the model, %0d frames timed, %0d results",
             n_clock_checks, n_frames_checked, n_result_checks);
    if (n_clock_checks == 0) fail("no checks ran");
    if (n_fail == 0) $display("TEST PASSED: %s, %0d checks", test_name, n_checks + n_clock_checks);
    else $display("TEST FAILED: %s, %0d mismatch(es)", test_name, n_fail);
    $finish;
  end

endmodule
