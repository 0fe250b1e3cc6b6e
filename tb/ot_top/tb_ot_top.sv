// Top-level bench of ot_trip: comparator pins that change at any time in a
// clock, the blanking, i_cycle and i_ext driver, the Wishbone master with its
// protocol checker, and the reference model of ot_top_pkg compared with every
// output in every clock. +test=target, directed, random or reset.
module tb_ot_top
  import ot_top_pkg::*;
#(
    parameter int unsigned N_CH    = 4,
    parameter int unsigned BLANK_N = 3
);
  // The stimulus processes update bench variables in program order.
  /* verilator lint_off BLKSEQ */
  localparam int unsigned HALF = 10;
  localparam int unsigned ERROR_STOP = 30;
  localparam longint unsigned WATCHDOG_CLOCKS = 3_000_000;
  localparam int unsigned F_LIST[4] = '{0, 1, 2, LEN_MAX};

  typedef ot_model#(N_CH, BLANK_N) model_t;

  // ---------------------------------------------------------------- clock, DUT
  logic clk;
  initial clk = 1'b0;
  always #(HALF) clk = ~clk;

  logic rst_n;
  logic trip;
  logic irq;

  ot_cmp_if #(
      .N_CH(N_CH),
      .HALF(HALF)
  ) cmp (
      .clk(clk)
  );
  ot_ctl_if #(.BLANK_N(BLANK_N)) ctl (.clk(clk));
  rt_wb_if wb (.clk(clk));

  // A synthesized netlist has no parameters: its test defines OT_GATE_LEVEL.
`ifndef OT_GATE_LEVEL
  ot_trip #(
      .N_CH   (N_CH),
      .BLANK_N(BLANK_N)
  ) dut (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_cmp   (cmp.pins),
      .i_blank (ctl.blank),
      .i_cycle (ctl.cycle),
      .i_ext   (ctl.ext),
      .o_trip  (trip),
      .o_irq   (irq),
      .i_wb_cyc(wb.cyc),
      .i_wb_stb(wb.stb),
      .i_wb_we (wb.we),
      .i_wb_adr(wb.adr),
      .i_wb_sel(wb.sel),
      .i_wb_dat(wb.dat_w),
      .o_wb_dat(wb.dat_r),
      .o_wb_ack(wb.ack),
      .o_wb_err(wb.err)
  );
`else
  ot_trip dut (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_cmp   (cmp.pins),
      .i_blank (ctl.blank),
      .i_cycle (ctl.cycle),
      .i_ext   (ctl.ext),
      .o_trip  (trip),
      .o_irq   (irq),
      .i_wb_cyc(wb.cyc),
      .i_wb_stb(wb.stb),
      .i_wb_we (wb.we),
      .i_wb_adr(wb.adr),
      .i_wb_sel(wb.sel),
      .i_wb_dat(wb.dat_w),
      .o_wb_dat(wb.dat_r),
      .o_wb_ack(wb.ack),
      .o_wb_err(wb.err)
  );
`endif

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

  // ---------------------------------------------------------------- checking
  // Every input and output as it is in the clock that the edge ends.
  clocking cb_s @(posedge clk);
    default input #1step;
    input rst_n;
    input pins = cmp.pins;
    input blank = ctl.blank;
    input cycle = ctl.cycle;
    input ext = ctl.ext;
    input cyc = wb.cyc;
    input stb = wb.stb;
    input we = wb.we;
    input adr = wb.adr;
    input sel = wb.sel;
    input dat_w = wb.dat_w;
    input dat_r = wb.dat_r;
    input ack = wb.ack;
    input err = wb.err;
    input trip;
    input irq;
  endclocking

  model_t mdl;
  int unsigned n_checks;
  longint unsigned n_clock_checks;
  int unsigned n_fail;
  string test_name;
  // o_trip of every clock since time zero (index = clock).
  bit trip_log[$];
  // Requests and answers the bench counted from the bus.
  int unsigned n_req_ack;
  int unsigned n_req_err;
  longint unsigned trace_from;
  longint unsigned trace_to;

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

  // What the model saw, for the random rounds' summary.
  longint unsigned st_trip_clocks;
  int unsigned st_rises;
  int unsigned st_clr_ok;
  int unsigned st_clr_refused;
  int unsigned st_cbc_ends;

  always @(cb_s) begin
    in_t in;
    longint unsigned clock;
    clock = trip_log.size();
    trip_log.push_back(cb_s.trip === 1'b1);
    in.rst_n = cb_s.rst_n === 1'b1;
    in.cmp = 8'(cb_s.pins);
    in.blank = 8'(cb_s.blank);
    in.cycle = cb_s.cycle;
    in.ext = cb_s.ext;
    in.cyc = cb_s.cyc;
    in.stb = cb_s.stb;
    in.we = cb_s.we;
    in.adr = cb_s.adr;
    in.sel = cb_s.sel;
    in.dat = cb_s.dat_w;
    if (mdl.valid) clock_check(clock, in);
    if (clock >= trace_from && clock <= trace_to) begin
      $display(
          "clock %0d rst_n=%b cmp=%b blank=%b cycle=%b ext=%b | cyc=%b stb=%b we=%b adr=%h sel=%b dat=%h | ack=%b err=%b rdat=%h | trip=%b (exp %b) irq=%b (exp %b) q=%b",
          clock, cb_s.rst_n, cb_s.pins, cb_s.blank, cb_s.cycle, cb_s.ext, cb_s.cyc, cb_s.stb,
          cb_s.we, {cb_s.adr, 2'b00}, cb_s.sel, cb_s.dat_w, cb_s.ack, cb_s.err, cb_s.dat_r,
          cb_s.trip, mdl.lch.trip, cb_s.irq, mdl.irq(), mdl.q_vec());
    end
    mdl.step(in);
    if (in.rst_n && mdl.valid) begin
      if (mdl.lch.trip) st_trip_clocks++;
      if (mdl.lch.last_rise) st_rises++;
      if (mdl.lch.last_clr_ok && trip_log[clock]) st_clr_ok++;
      if (mdl.lch.last_clr_refused) st_clr_refused++;
      if (trip_log[clock] && !mdl.lch.trip && !mdl.lch.last_clr_ok) st_cbc_ends++;
    end
  end

  // The outputs of this clock against the model.
  bit last_req_read;
  function automatic void clock_check(input longint unsigned clock, input in_t in);
    bit exp_ack;
    bit exp_err;
    string what;
    what = "";
    n_clock_checks++;
    exp_ack = mdl.ack_out(in.cyc, in.stb);
    exp_err = mdl.err_out(in.cyc, in.stb);
    if (cb_s.trip !== mdl.lch.trip)
      what = {what, $sformatf(" o_trip=%b exp %b", cb_s.trip, mdl.lch.trip)};
    if (cb_s.irq !== mdl.irq()) what = {what, $sformatf(" o_irq=%b exp %b", cb_s.irq, mdl.irq())};
    if (cb_s.ack !== exp_ack || cb_s.err !== exp_err)
      what = {what, $sformatf(" ack=%b err=%b exp %b %b", cb_s.ack, cb_s.err, exp_ack, exp_err)};
    if (exp_ack && last_req_read && cb_s.dat_r !== mdl.rdata_r)
      what = {what, $sformatf(" read 0x%03h: %h exp %h", mdl.last_addr, cb_s.dat_r, mdl.rdata_r)};
    if (exp_ack) n_req_ack++;
    if (exp_err) n_req_err++;
    last_req_read = in.rst_n && (in.cyc && in.stb && !(mdl.ack_r || mdl.err_r)) && !in.we;
    if (what != "") fail($sformatf("clock %0d:%s", clock, what));
  endfunction

  // ---------------------------------------------------------------- bus and clock tasks
  // Wait n clocks; return two time units into the clock.
  task automatic tick(input int unsigned n);
    repeat (n) @(posedge clk);
    #2;
  endtask

  function automatic longint unsigned now();
    return cmp.edge_count;
  endfunction

  // Wait until o_trip of clock c is in the log.
  task automatic wait_logged(input longint unsigned c);
    while (trip_log.size() <= c) tick(1);
  endtask

  function automatic bit trip_at(input longint unsigned c);
    return trip_log[c];
  endfunction

  task automatic do_reset(input int unsigned n);
    @(posedge clk);
    #1 rst_n = 1'b0;
    repeat (n) @(posedge clk);
    #1 rst_n = 1'b1;
    #1;
  endtask

  task automatic wr(input logic [11:0] addr, input logic [31:0] data, output logic err,
                    input logic [3:0] sel = 4'hF);
    wb.wb_write(addr, data, sel, err);
  endtask

  task automatic wr_ok(input logic [11:0] addr, input logic [31:0] data,
                       input logic [3:0] sel = 4'hF);
    logic err;
    wb.wb_write(addr, data, sel, err);
    chk(!err, $sformatf("write 0x%03h = %h: ERR, expected ACK", addr, data));
  endtask

  task automatic rd(input logic [11:0] addr, output logic [31:0] data);
    logic err;
    wb.wb_read(addr, data, err);
    chk(!err, $sformatf("read 0x%03h: ERR, expected ACK", addr));
  endtask

  function automatic logic [11:0] ch_addr(input int c);
    return A_CH_CFG + 12'(4 * c);
  endfunction

  function automatic logic [11:0] len_addr(input int w);
    return A_BLANK_LEN + 12'(4 * w);
  endfunction

  function automatic logic [31:0] cfg_word(input bit en, input bit pol, input bit mode,
                                           input int unsigned filt, input logic [7:0] mask);
    logic [31:0] v;
    v = '0;
    v[CFG_EN] = en;
    v[CFG_POL] = pol;
    v[CFG_MODE] = mode;
    v[CFG_FILT+:8] = 8'(filt);
    v[CFG_MASK+:8] = mask;
    return v;
  endfunction

  // A channel set up with its pin at the new inactive level before it is
  // enabled (so a polarity change does not trip).
  task automatic setup_channel(input int c, input bit pol, input bit mode, input int unsigned filt,
                               input logic [7:0] mask);
    wr_ok(ch_addr(c), cfg_word(1'b0, pol, mode, filt, mask));
    cmp.active_level[c] = !pol;
    cmp.set_at(c, now() + 1, pol);
    tick(4);
    wr_ok(ch_addr(c), cfg_word(1'b1, pol, mode, filt, mask));
  endtask

  task automatic cmd(input logic [2:0] bits);
    wr_ok(A_CMD, 32'(bits), 4'h1);
  endtask

  // Pins idle, no cause left, then an accepted clear: o_trip low after it.
  task automatic clear_all();
    logic [31:0] st;
    int unsigned guard;
    guard = 0;
    do begin
      rd(A_STATUS, st);
      guard++;
      if (st[ST_ACTIVE]) tick(4);
    end while (st[ST_ACTIVE] && guard < 200);
    chk(!st[ST_ACTIVE], "clear_all: a cause stayed active");
    cmd(3'b001);
    rd(A_STATUS, st);
    chk(!st[ST_TRIP] && !st[ST_CLR_REFUSED], $sformatf(
        "clear_all: STATUS %h after the clear, expected TRIP and CLR_REFUSED 0", st));
  endtask

  // ---------------------------------------------------------------- cases
  // ---------------------------------------------------------------- targets
  // The specification's targets on every channel at F = 0, 1, 2 and 255, each
  // measured from the pins and o_trip alone (the model checks every clock
  // besides). Pin clock n is the clock the driver holds the pin in.
  localparam int unsigned LAT_TRIALS = 4;
  localparam int unsigned SHORT_TRIALS = 6;
  localparam int unsigned FULL_TRIALS = 4;
  int unsigned target_misses;

  function automatic int unsigned full_len(input int unsigned filt);
    return (filt == 0) ? 1 : filt;
  endfunction

  // First clock in from .. to with o_trip high (to + 1 if none).
  function automatic longint unsigned first_high(input longint unsigned from,
                                                 input longint unsigned to);
    for (longint unsigned c = from; c <= to; c++) if (trip_log[c]) return c;
    return to + 1;
  endfunction

  function automatic void target_line(input bit ok, input string line);
    if (ok) $display("TARGET %s", line);
    else $display("TARGET %s MISSED", line);
    n_checks++;
    if (!ok) begin
      target_misses++;
      fail($sformatf("target missed: %s", line));
    end
  endfunction

  // A pulse of len clocks from pin clock n (outside blanking); the clock
  // o_trip rises in, or 0 if it stays low up to n + len + F + 6.
  task automatic pulse_and_watch(input int c, input int unsigned filt, input longint unsigned n,
                                 input int unsigned len, output longint unsigned rise);
    longint unsigned last;
    cmp.pulse(c, n, len);
    last = n + len + filt + 6;
    wait_logged(last);
    rise = first_high(n, last);
    if (rise > last) rise = 0;
  endtask

  // Pin inactive until the filter has emptied, then an accepted clear.
  task automatic settle_and_clear(input int unsigned filt);
    tick(filt + 6);
    clear_all();
  endtask

  task automatic target_latency(input int c, input int unsigned filt);
    int unsigned lat_min;
    int unsigned lat_max;
    int unsigned good;
    longint unsigned n;
    longint unsigned rise;
    int unsigned len;
    lat_min = '1;
    lat_max = 0;
    good = 0;
    for (int t = 0; t < int'(LAT_TRIALS); t++) begin
      n   = now() + 2 + ($urandom % 3);
      len = full_len(filt) + ($urandom % 3);
      pulse_and_watch(c, filt, n, len, rise);
      if (rise != 0) begin
        int unsigned lat = int'(rise - n);
        if (lat < lat_min) lat_min = lat;
        if (lat > lat_max) lat_max = lat;
        if (lat == filt + 3) good++;
      end else begin
        lat_min = 0;
      end
      settle_and_clear(filt);
    end
    target_line(good == LAT_TRIALS && lat_min == filt + 3 && lat_max == filt + 3, $sformatf(
                "latency N_CH=%0d BLANK_N=%0d ch=%0d F=%0d: %0d..%0d clocks pin to o_trip, %0d/%0d trials (target %0d)",
                N_CH,
                BLANK_N,
                c,
                filt,
                lat_min,
                lat_max,
                good,
                LAT_TRIALS,
                filt + 3
                ));
  endtask

  task automatic target_filter(input int c, input int unsigned filt);
    int unsigned short_len;
    int unsigned short_trips;
    int unsigned full_trips;
    int unsigned full_exact;
    longint unsigned n;
    longint unsigned rise;
    short_len   = (filt >= 2) ? filt - 1 : 0;
    short_trips = 0;
    full_trips  = 0;
    full_exact  = 0;
    for (int t = 0; t < int'(SHORT_TRIALS); t++) begin
      n = now() + 1 + ($urandom % 4);
      pulse_and_watch(c, filt, n, short_len, rise);
      if (rise != 0) begin
        short_trips++;
        settle_and_clear(filt);
      end
    end
    for (int t = 0; t < int'(FULL_TRIALS); t++) begin
      n = now() + 1 + ($urandom % 4);
      pulse_and_watch(c, filt, n, full_len(filt), rise);
      if (rise != 0) full_trips++;
      if (rise == n + filt + 3) full_exact++;
      settle_and_clear(filt);
    end
    target_line(short_trips == 0 && full_trips == FULL_TRIALS && full_exact == FULL_TRIALS,
                $sformatf(
                "filter N_CH=%0d BLANK_N=%0d ch=%0d F=%0d: pulses of %0d clocks tripped %0d/%0d, of %0d clocks %0d/%0d (%0d at latency %0d) (target 0/%0d and %0d/%0d)",
                N_CH,
                BLANK_N,
                c,
                filt,
                short_len,
                short_trips,
                SHORT_TRIALS,
                full_len(
                    filt
                ),
                full_trips,
                FULL_TRIALS,
                full_exact,
                filt + 3,
                SHORT_TRIALS,
                FULL_TRIALS,
                FULL_TRIALS
                ));
  endtask

  // Windows of L clocks opened at pin clock t (one trial restarts the window
  // inside it); pulses of at least F clocks inside never trip; a pulse of F
  // clocks from the first pin clock after the window trips at latency F + 3.
  task automatic target_blank(input int c, input int unsigned filt, input bit pol);
    int unsigned trials;
    int unsigned inside_trips;
    int unsigned after_trips;
    int unsigned after_exact;
    int unsigned full;
    longint unsigned rise;
    full = full_len(filt);
    trials = (filt == LEN_MAX) ? 2 : 3;
    inside_trips = 0;
    after_trips = 0;
    after_exact = 0;
    for (int t = 0; t < int'(trials); t++) begin
      int w;
      int unsigned len;
      longint unsigned open;
      longint unsigned last_open;
      longint unsigned start;
      longint unsigned win_end;  // last blanked pin clock
      int unsigned plen;
      w   = $urandom % BLANK_N;
      len = (filt == LEN_MAX) ? LEN_MAX : full + ($urandom % 12);
      setup_channel(c, pol, 1'b0, filt, 8'(1 << w));
      wr_ok(len_addr(w), 32'(len));
      tick(2);
      open = now() + 2;
      ctl.blank_at(open, BLANK_N'(1 << w));
      last_open = open;
      // A restart inside the window in the second trial.
      if (t == 1 && len > 1) begin
        last_open = open + 1 + ($urandom % (len - 1));
        ctl.blank_at(last_open, BLANK_N'(1 << w));
      end
      win_end = last_open + len - 1;
      // The pulse lies in open .. win_end.
      start = open + ($urandom % (win_end - open + 2 - full));
      plen = full + ($urandom % (int'(win_end - start) + 2 - full));
      cmp.pulse(c, start, plen);
      wait_logged(start + plen + filt + 6);
      if (first_high(open, start + plen + filt + 6) <= start + plen + filt + 6) begin
        inside_trips++;
        settle_and_clear(filt);
      end
      tick(4);
      // The same window again, and a pulse of F clocks from its first pin
      // clock after it.
      open = now() + 2;
      ctl.blank_at(open, BLANK_N'(1 << w));
      last_open = open;
      if (t == 1 && len > 1) begin
        last_open = open + 1 + ($urandom % (len - 1));
        ctl.blank_at(last_open, BLANK_N'(1 << w));
      end
      win_end = last_open + len - 1;
      pulse_and_watch(c, filt, win_end + 1, full, rise);
      if (rise != 0) after_trips++;
      if (rise == win_end + 1 + filt + 3) after_exact++;
      settle_and_clear(filt);
    end
    target_line(inside_trips == 0 && after_trips == trials && after_exact == trials, $sformatf(
                "blanking N_CH=%0d BLANK_N=%0d ch=%0d F=%0d: pulses inside a window tripped %0d/%0d, from the first pin clock after it %0d/%0d (%0d at latency %0d) (target 0/%0d and %0d/%0d)",
                N_CH,
                BLANK_N,
                c,
                filt,
                inside_trips,
                trials,
                after_trips,
                trials,
                after_exact,
                filt + 3,
                trials,
                trials,
                trials
                ));
  endtask

  // The pin held active long after the trip, in latched and cycle-by-cycle
  // mode: clears (and i_cycle pulses) while the cause holds; o_trip must stay
  // high in every clock after a clock with the cause.
  task automatic target_hold(input int c, input int unsigned filt, input bit pol);
    int unsigned held_clocks;
    int unsigned low_clocks;
    int unsigned clears;
    int unsigned refused;
    held_clocks = 0;
    low_clocks = 0;
    clears = 0;
    refused = 0;
    for (int mode = 0; mode < 2; mode++) begin
      longint unsigned n;
      longint unsigned q_first;
      longint unsigned q_last;
      int unsigned hold_len;
      logic [31:0] st;
      setup_channel(c, pol, 1'(mode), filt, '0);
      hold_len = full_len(filt) + 40;
      n = now() + 2;
      cmp.set_at(c, n, !pol);
      cmp.set_at(c, n + hold_len, pol);
      // The cause holds in clocks q_first .. q_last (doc/ot_trip.rst,
      // Comparator channel: Q in clock k for pin clocks k-F-2 .. k-3).
      q_first = n + 2 + filt;
      q_last  = (filt == 0) ? n + hold_len - 1 + 2 : n + hold_len - 1 + 3;
      wait_logged(q_first + 1);
      for (int k = 0; k < 3; k++) begin
        if (mode == 1) ctl.cycle_at(now() + 1);
        tick(2);
        cmd(3'b001);
        clears++;
        rd(A_STATUS, st);
        if (wb.last_req_clk >= q_first && st[ST_CLR_REFUSED] && st[ST_TRIP]) refused++;
        chk(now() < q_last, "target_hold: the clears came after the cause");
      end
      wait_logged(q_last + 1);
      for (longint unsigned k = q_first + 1; k <= q_last + 1; k++) begin
        held_clocks++;
        if (!trip_log[k]) low_clocks++;
      end
      if (mode == 1) begin
        // Cause gone: the next i_cycle ends the trip in the clock after it.
        longint unsigned cyc_clk;
        tick(4);
        cyc_clk = now() + 1;
        ctl.cycle_at(cyc_clk);
        wait_logged(cyc_clk + 1);
        chk(trip_log[cyc_clk] && !trip_log[cyc_clk+1], $sformatf(
            "ch %0d F %0d: cycle-by-cycle trip not ended by i_cycle in clock %0d", c, filt, cyc_clk
            ));
        clear_all();
      end else begin
        settle_and_clear(filt);
      end
    end
    target_line(low_clocks == 0 && refused == clears && clears != 0, $sformatf(
                "hold N_CH=%0d BLANK_N=%0d ch=%0d F=%0d: o_trip low in %0d of %0d clocks after a cause, clears refused %0d/%0d while it held, latched and cycle-by-cycle (target 0 and %0d/%0d)",
                N_CH,
                BLANK_N,
                c,
                filt,
                low_clocks,
                held_clocks,
                refused,
                clears,
                clears,
                clears
                ));
  endtask

  task automatic t_target();
    target_misses = 0;
    wr_ok(A_IRQ_EN, 32'h3FF);
    for (int c = 0; c < int'(N_CH); c++) begin
      foreach (F_LIST[i]) begin
        int unsigned filt;
        bit pol;
        filt = F_LIST[i];
        pol  = 1'((c + i) % 2);
        setup_channel(c, pol, 1'b0, filt, '1);
        target_latency(c, filt);
        target_filter(c, filt);
        target_blank(c, filt, pol);
        target_hold(c, filt, pol);
        // The channel off again, its pin inactive.
        wr_ok(ch_addr(c), cfg_word(1'b0, pol, 1'b0, filt, '0));
      end
    end
    $display("targets: %0d missed", target_misses);
  endtask

  // ---------------------------------------------------------------- directed
  // Reset values and the ID, typed from the specification's register map.
  task automatic d_reset_values();
    logic [31:0] v;
    logic [11:0] ro_addrs[7] = '{A_ID, A_CTRL, A_IRQ_EN, A_STATUS, A_CAUSE, A_LIVE, A_FIRST};
    rd(A_ID, v);
    chk(v == 32'h4F54_0100, $sformatf("ID %h, expected 4F54_0100", v));
    for (int i = 1; i < 7; i++) begin
      rd(ro_addrs[i], v);
      chk(v == 0, $sformatf("register 0x%03h after reset: %h, expected 0", ro_addrs[i], v));
    end
    rd(A_TRIP_CNT, v);
    chk(v == 0, $sformatf("TRIP_CNT after reset: %h", v));
    rd(A_CMD, v);
    chk(v == 0, $sformatf("CMD reads %h, expected 0", v));
    for (int c = 0; c < int'(N_CH); c++) begin
      rd(ch_addr(c), v);
      chk(v == 0, $sformatf("CH_CFG[%0d] after reset: %h", c, v));
    end
    for (int w = 0; w < int'(BLANK_N); w++) begin
      rd(len_addr(w), v);
      chk(v == 0, $sformatf("BLANK_LEN[%0d] after reset: %h", w, v));
    end
    chk(trip === 1'b0 && irq === 1'b0, "o_trip and o_irq low after reset");
  endtask

  // Read/write registers: random values by lane, unlisted bits read 0.
  task automatic d_rw();
    logic [31:0] v;
    logic [31:0] d;
    logic [ 3:0] sel;
    logic [31:0] cfg_mask;
    logic [31:0] irq_mask;
    cfg_mask = 32'h0000_FF07 | (((32'h1 << BLANK_N) - 1) << CFG_MASK);
    irq_mask = 32'h300 | ((32'h1 << N_CH) - 1);
    for (int k = 0; k < 6; k++) begin
      for (int c = 0; c < int'(N_CH); c++) begin
        // Channels stay disabled (EN 0) so nothing trips.
        d   = $urandom & ~32'h1;
        sel = 4'($urandom);
        wr_ok(ch_addr(c), d, sel);
        rd(ch_addr(c), v);
        chk((v & ~cfg_mask) == 0, $sformatf("CH_CFG[%0d] unlisted bits %h", c, v));
      end
      for (int w = 0; w < int'(BLANK_N); w++) begin
        d = $urandom;
        wr_ok(len_addr(w), d, 4'($urandom));
        rd(len_addr(w), v);
        chk((v & ~32'hFF) == 0, $sformatf("BLANK_LEN[%0d] unlisted bits %h", w, v));
      end
      d = $urandom & ~32'h1;
      wr_ok(A_CTRL, d, 4'($urandom));
      rd(A_CTRL, v);
      chk((v & ~32'h3) == 0 && !v[0], $sformatf("CTRL %h", v));
      wr_ok(A_IRQ_EN, $urandom, 4'($urandom));
      rd(A_IRQ_EN, v);
      chk((v & ~irq_mask) == 0, $sformatf("IRQ_EN unlisted bits %h", v));
      // A write with no lane selected changes nothing.
      wr_ok(A_IRQ_EN, $urandom, 4'h0);
      wr_ok(ch_addr(0), $urandom, 4'h0);
    end
    for (int c = 0; c < int'(N_CH); c++) wr_ok(ch_addr(c), 0);
    for (int w = 0; w < int'(BLANK_N); w++) wr_ok(len_addr(w), 0);
    wr_ok(A_CTRL, 0);
    wr_ok(A_IRQ_EN, 0);
  endtask

  // ERR: unmapped offsets, read-only writes, configuration while tripped.
  task automatic d_errors();
    logic [31:0] v;
    logic err;
    logic [11:0] unmapped[$];
    logic [11:0] ro[6] = '{A_ID, A_STATUS, A_CAUSE, A_LIVE, A_FIRST, A_TRIP_CNT};
    for (int a = 12'h024; a < 12'h040; a += 4) unmapped.push_back(12'(a));
    for (int c = N_CH; c < 8; c++) unmapped.push_back(ch_addr(c));
    for (int a = 12'h060; a < 12'h080; a += 4) unmapped.push_back(12'(a));
    for (int w = BLANK_N; w < 8; w++) unmapped.push_back(len_addr(w));
    unmapped.push_back(12'h0A0);
    unmapped.push_back(12'h100);
    unmapped.push_back(12'h7FC);
    unmapped.push_back(12'hFFC);
    foreach (unmapped[i]) begin
      wb.wb_read(unmapped[i], v, err);
      chk(err && v == 0, $sformatf("read of unmapped 0x%03h: err=%b data %h", unmapped[i], err, v));
      wr(unmapped[i], $urandom, err, 4'($urandom));
      chk(err, $sformatf("write of unmapped 0x%03h: ACK, expected ERR", unmapped[i]));
    end
    foreach (ro[i]) begin
      wr(ro[i], $urandom, err, 4'($urandom));
      chk(err, $sformatf("write of read-only 0x%03h: ACK, expected ERR", ro[i]));
    end
    // Tripped by a force: CTRL, CH_CFG, BLANK_LEN writes are ERR and change
    // nothing; IRQ_EN and CMD are allowed.
    cmd(3'b010);
    tick(1);
    chk(trip === 1'b1, "o_trip high after a force");
    wr(A_CTRL, 32'h3, err);
    chk(err, "CTRL write while tripped: ACK, expected ERR");
    wr(A_CTRL, 32'h3, err, 4'h0);
    chk(err, "CTRL write with no lane while tripped: ACK, expected ERR");
    for (int c = 0; c < int'(N_CH); c++) begin
      wr(ch_addr(c), 32'h0001_0301, err);
      chk(err, $sformatf("CH_CFG[%0d] write while tripped: ACK, expected ERR", c));
      rd(ch_addr(c), v);
      chk(v == 0, $sformatf("CH_CFG[%0d] changed by an ERR write: %h", c, v));
    end
    for (int w = 0; w < int'(BLANK_N); w++) begin
      wr(len_addr(w), 32'h7, err);
      chk(err, $sformatf("BLANK_LEN[%0d] write while tripped: ACK, expected ERR", w));
    end
    rd(A_CTRL, v);
    chk(v == 0, "CTRL changed by an ERR write");
    wr_ok(A_IRQ_EN, 32'h200);
    tick(1);
    chk(irq === 1'b1, "o_irq with the force cause and its enable");
    rd(A_CAUSE, v);
    chk(v == 32'h200, $sformatf("CAUSE %h after a force, expected 200", v));
    rd(A_FIRST, v);
    chk(v == FIRST_FORCE, $sformatf("FIRST %0d after a force, expected 10", v));
    // A clear with a force in the same write is refused.
    cmd(3'b011);
    rd(A_STATUS, v);
    chk(v[ST_CLR_REFUSED] && v[ST_TRIP] && v[ST_LATCHED], $sformatf(
        "clear with force: STATUS %h, expected refused and tripped", v));
    cmd(3'b001);
    rd(A_STATUS, v);
    chk(!v[ST_CLR_REFUSED] && !v[ST_TRIP], $sformatf("clear: STATUS %h", v));
    chk(irq === 1'b0, "o_irq low after the clear");
    rd(A_TRIP_CNT, v);
    chk(v == 1, $sformatf("TRIP_CNT %0d after one force (the second was inside the trip)", v));
    // Count clear with a rise in the same clock gives 1.
    cmd(3'b110);
    rd(A_TRIP_CNT, v);
    chk(v == 1, $sformatf("TRIP_CNT %0d after CNT_CLR with a rise, expected 1", v));
    cmd(3'b100);
    rd(A_TRIP_CNT, v);
    chk(v == 0, $sformatf("TRIP_CNT %0d after CNT_CLR while tripped (no rise), expected 0", v));
    cmd(3'b001);
    cmd(3'b100);
    rd(A_TRIP_CNT, v);
    chk(v == 0, $sformatf("TRIP_CNT %0d after CNT_CLR, expected 0", v));
    // CMD with lane 0 not selected does nothing.
    cmd(3'b000);
    wr_ok(A_CMD, 32'h2, 4'hE);
    tick(2);
    chk(trip === 1'b0, "a CMD write without lane 0 forced a trip");
    wr_ok(A_IRQ_EN, 0);
  endtask

  // i_ext in both modes, cycle-by-cycle channels and i_cycle, first-cause
  // order, o_irq per cause.
  task automatic d_modes();
    logic [31:0] v;
    longint unsigned k;
    // i_ext ignored while EXT_EN is 0.
    k = now() + 2;
    ctl.ext_at(k, 1'b1);
    ctl.ext_at(k + 5, 1'b0);
    tick(8);
    chk(trip === 1'b0, "i_ext tripped with EXT_EN 0");
    // Latched i_ext.
    wr_ok(A_CTRL, 32'h1);
    wr_ok(A_IRQ_EN, 32'h100);
    k = now() + 2;
    ctl.ext_at(k, 1'b1);
    ctl.ext_at(k + 3, 1'b0);
    wait_logged(k + 1);
    chk(!trip_log[k] && trip_log[k+1], "i_ext: o_trip in the clock after");
    tick(4);
    rd(A_FIRST, v);
    chk(v == FIRST_EXT, $sformatf("FIRST %0d after i_ext, expected 9", v));
    chk(irq === 1'b1, "o_irq after i_ext");
    ctl.cycle_at(now() + 1);
    tick(3);
    chk(trip === 1'b1, "latched i_ext trip ended by i_cycle");
    clear_all();
    // Cycle-by-cycle i_ext: i_cycle with the cause there keeps the trip; the
    // next one after it ends it; the sticky cause stays.
    wr_ok(A_CTRL, 32'h3);
    k = now() + 2;
    ctl.ext_at(k, 1'b1);
    ctl.cycle_at(k + 2);
    ctl.ext_at(k + 4, 1'b0);
    ctl.cycle_at(k + 6);
    wait_logged(k + 8);
    chk(trip_log[k+3] && trip_log[k+6] && !trip_log[k+7],
        "cycle-by-cycle i_ext: o_trip ends after the i_cycle that comes without the cause");
    rd(A_CAUSE, v);
    chk(v[CB_EXT], "cycle-by-cycle end left the sticky cause");
    rd(A_STATUS, v);
    chk(!v[ST_TRIP] && !v[ST_CBC], $sformatf("STATUS %h after the cycle-by-cycle end", v));
    clear_all();
    wr_ok(A_CTRL, 32'h0);
    // Cycle-by-cycle channels; a clear accepted while the flag is set.
    for (int c = 0; c < int'(N_CH); c++) begin
      setup_channel(c, 1'b0, 1'b1, 1, '0);
      wr_ok(A_IRQ_EN, 32'h1 << c);
      k = now() + 2;
      cmp.pulse(c, k, 2);
      wait_logged(k + 6);
      chk(trip === 1'b1 && irq === 1'b1, $sformatf("cycle-by-cycle ch %0d trip and irq", c));
      rd(A_FIRST, v);
      chk(v == c + 1, $sformatf("FIRST %0d, expected %0d", v, c + 1));
      rd(A_STATUS, v);
      chk(v[ST_CBC] && !v[ST_LATCHED], $sformatf("STATUS %h, expected CBC only", v));
      if (c % 2 == 0) begin
        cmd(3'b001);
        rd(A_STATUS, v);
        chk(!v[ST_TRIP] && !v[ST_CBC], "a clear ends a cycle-by-cycle trip");
      end else begin
        ctl.cycle_at(now() + 1);
        tick(3);
        chk(trip === 1'b0, "i_cycle ends a cycle-by-cycle trip");
        clear_all();
      end
      wr_ok(ch_addr(c), 0);
    end
    // First cause: the lowest-numbered of simultaneous causes (F = 0).
    if (N_CH >= 2) begin
      for (int c = 0; c < int'(N_CH); c++) setup_channel(c, 1'b0, 1'b0, 0, '0);
      k = now() + 2;
      for (int c = 1; c < int'(N_CH); c++) cmp.pulse(c, k, 1);
      wait_logged(k + 5);
      rd(A_FIRST, v);
      chk(v == 2, $sformatf("FIRST %0d for channels 1.. together, expected 2", v));
      rd(A_CAUSE, v);
      chk(v == (((32'h1 << N_CH) - 1) & ~32'h1), $sformatf("CAUSE %h", v));
      // Later causes do not move FIRST.
      k = now() + 2;
      cmp.pulse(0, k, 1);
      wait_logged(k + 5);
      rd(A_FIRST, v);
      chk(v == 2, $sformatf("FIRST %0d moved by a later cause", v));
      settle_and_clear(0);
      for (int c = 0; c < int'(N_CH); c++) wr_ok(ch_addr(c), 0);
    end
    wr_ok(A_IRQ_EN, 0);
  endtask

  // Windows: each opened, restart, a zero length opens nothing, OPEN bits, a
  // channel not blanked by a window it does not mask.
  task automatic d_blanking();
    logic [31:0] v;
    longint unsigned k;
    for (int w = 0; w < int'(BLANK_N); w++) begin
      wr_ok(len_addr(w), 32'(4 + w));
      k = now() + 2;
      ctl.blank_at(k, BLANK_N'(1 << w));
      // OPEN[w] high in k+2 .. k+L+1; a read in the window sees it.
      tick(3);
      rd(A_STATUS, v);
      chk(v[ST_OPEN+w], $sformatf("STATUS.OPEN[%0d] low inside the window (%h)", w, v));
      tick(10);
      rd(A_STATUS, v);
      chk(v[ST_OPEN+:8] == 0, $sformatf("STATUS.OPEN %h after the windows", v[ST_OPEN+:8]));
      // Zero length: nothing opens.
      wr_ok(len_addr(w), 0);
      ctl.blank_at(now() + 1, BLANK_N'(1 << w));
      tick(2);
      rd(A_STATUS, v);
      chk(v[ST_OPEN+:8] == 0, "a zero-length window opened");
    end
    // A channel masked to window 0 only is not blanked by window 1.
    if (BLANK_N >= 2) begin
      setup_channel(0, 1'b0, 1'b0, 1, 8'h1);
      wr_ok(len_addr(1), 32'd20);
      k = now() + 2;
      ctl.blank_at(k, 2'b10);
      cmp.pulse(0, k + 2, 2);
      wait_logged(k + 10);
      chk(trip === 1'b1, "a window that does not mask the channel blanked it");
      settle_and_clear(1);
      wr_ok(ch_addr(0), 0);
      wr_ok(len_addr(1), 0);
    end
    // A window whose length is shortened by a restart with a shorter length
    // stays open for its remaining clocks.
    wr_ok(len_addr(0), 32'd30);
    k = now() + 2;
    ctl.blank_at(k, 1);
    tick(4);
    wr_ok(len_addr(0), 32'd2);
    ctl.blank_at(now() + 1, 1);
    tick(8);
    rd(A_STATUS, v);
    chk(v[ST_OPEN], "a restart with a shorter length shortened the window");
    tick(30);
    wr_ok(len_addr(0), 0);
  endtask

  // The trip count saturates at 65535: cycle-by-cycle i_ext trips, one every
  // two clocks.
  task automatic d_saturate();
    logic [31:0] v;
    wr_ok(A_CTRL, 32'h3);
    for (int i = 0; i < 65540; i++) begin
      ctl.ext_at(now() + 1, 1'b1);
      ctl.ext_at(now() + 2, 1'b0);
      ctl.cycle_at(now() + 2);
      tick(2);
    end
    tick(4);
    rd(A_TRIP_CNT, v);
    chk(v == CNT_MAX, $sformatf("TRIP_CNT %0d after 65540 trips, expected 65535", v));
    clear_all();
    rd(A_TRIP_CNT, v);
    chk(v == CNT_MAX, "an accepted clear changed the count");
    cmd(3'b100);
    rd(A_TRIP_CNT, v);
    chk(v == 0, "CNT_CLR after saturation");
    wr_ok(A_CTRL, 32'h0);
  endtask

  task automatic t_directed();
    d_reset_values();
    d_rw();
    d_errors();
    d_modes();
    d_blanking();
    d_saturate();
  endtask

  // ---------------------------------------------------------------- random
  // Random configuration, pins, windows, i_cycle, i_ext and Wishbone traffic
  // (bad accesses included), with resets in operation, in rounds; the model
  // checks every clock.
  int unsigned rnd_rounds;
  bit rnd_stop;
  int unsigned rnd_resets;

  function automatic logic [11:0] rnd_addr();
    int unsigned r;
    r = $urandom % 100;
    if (r < 30) return ch_addr($urandom % 8);
    if (r < 40) return len_addr($urandom % 8);
    if (r < 75) return 12'(4 * ($urandom % 9));
    if (r < 95) return A_CMD;
    return 12'(4 * ($urandom % 1024));
  endfunction

  // Stimulus of the pins and the synchronous inputs, planned one clock ahead.
  task automatic rnd_pins(input int unsigned rate, input int unsigned max_len);
    longint unsigned busy[N_CH];
    foreach (busy[c]) busy[c] = 0;
    while (!rnd_stop) begin
      longint unsigned k;
      k = now() + 1;
      for (int c = 0; c < int'(N_CH); c++) begin
        if (k > busy[c] && ($urandom % 100) < rate) begin
          int unsigned len;
          len = $urandom % (max_len + 1);
          cmp.pulse(c, k, len);
          busy[c] = k + len + ($urandom % 3);
        end
      end
      if (($urandom % 100) < 8) ctl.blank_at(k, BLANK_N'($urandom));
      if (($urandom % 100) < 4) ctl.cycle_at(k);
      if (($urandom % 100) < 3) ctl.ext_at(k, 1'($urandom));
      tick(1);
    end
  endtask

  task automatic rnd_bus(input int unsigned n_ops);
    logic [31:0] v;
    logic err;
    for (int i = 0; i < int'(n_ops); i++) begin
      logic [11:0] a;
      logic [31:0] d;
      int unsigned r;
      a = rnd_addr();
      r = $urandom % 100;
      d = $urandom;
      if (a == A_CMD) begin
        // Mostly clears; forces rarely.
        d = 32'($urandom % 8);
        if (d[1] && ($urandom % 4) != 0) d[1] = 1'b0;
      end else if (a[11:5] == 7'h02) begin
        // CH_CFG: short filters mostly, one channel in four enabled.
        if (($urandom % 8) != 0) d[15:8] = 8'($urandom % 6);
      end else if (a[11:5] == 7'h04) begin
        d[7:0] = 8'($urandom % 24);
      end
      if (r < 45) wb.wb_read(a, v, err);
      else if (r < 97) wr(a, d, err, ($urandom % 4 == 0) ? 4'($urandom) : 4'hF);
      else begin
        bit seen;
        wb.wb_abort(r[0], a, d, 4'hF, 1'($urandom), seen);
      end
      wb.idle_clocks = $urandom % 3;
      if (($urandom % 300) == 0) begin
        wb.idle_clocks = 0;
        rnd_resets++;
        do_reset(1 + $urandom % 3);
      end
    end
    wb.idle_clocks = 0;
  endtask

  task automatic t_random();
    int unsigned rate;
    int unsigned max_len;
    rnd_rounds = 40;
    rnd_resets = 0;
    void'($value$plusargs("rounds=%d", rnd_rounds));
    for (int r = 0; r < int'(rnd_rounds); r++) begin
      // Pin activity from none to busy, so that clears are accepted and
      // configuration writes land between trips too.
      rate = ($urandom % 4 == 0) ? 0 : 1 + ($urandom % 8);
      max_len = 1 + ($urandom % 8);
      for (int c = 0; c < int'(N_CH); c++) cmp.active_level[c] = 1'($urandom);
      rnd_stop = 1'b0;
      fork
        rnd_pins(rate, max_len);
        begin
          rnd_bus(60 + ($urandom % 60));
          rnd_stop = 1'b1;
        end
      join
      cmp.idle();
      ctl.idle();
      tick(4);
    end
    $display("random: %0d rounds, %0d resets in operation, %0d glitches", rnd_rounds, rnd_resets,
             cmp.glitch_count);
    $display(
        "random: o_trip high in %0d of %0d clocks, %0d rises, %0d clears accepted while tripped, %0d refused, %0d cycle-by-cycle ends",
        st_trip_clocks, n_clock_checks, st_rises, st_clr_ok, st_clr_refused, st_cbc_ends);
    chk(rnd_resets > 0 || rnd_rounds < 10, "random: no reset in operation");
    chk(st_rises > rnd_rounds && st_clr_ok > 0 && st_clr_refused > 0 && st_cbc_ends > 0,
        "random: the rounds did not reach trips, clears of both kinds and cycle-by-cycle ends");
  endtask

  // ---------------------------------------------------------------- reset
  // Reset while tripped with every status set, with a window open, in the
  // request clock of an access; then the reset values.
  task automatic t_reset();
    logic [31:0] v;
    bit seen;
    for (int k = 0; k < 3; k++) begin
      wr_ok(A_IRQ_EN, 32'h3FF);
      wr_ok(len_addr(0), 32'd200);
      setup_channel(0, 1'b0, 1'(k % 2), 2, '0);
      wr_ok(A_CTRL, 32'h1);
      cmp.pulse(0, now() + 2, 5);
      tick(12);
      // i_ext held high: the clear below is refused.
      ctl.ext_at(now() + 1, 1'b1);
      ctl.blank_at(now() + 1, 1);
      cmd(3'b010);
      cmd(3'b001);
      tick(3);
      chk(trip === 1'b1 && irq === 1'b1, "reset test: tripped before the reset");
      rd(A_STATUS, v);
      chk(v[ST_OPEN] && v[ST_CLR_REFUSED], $sformatf("reset test: STATUS %h before reset", v));
      if (k == 2) begin
        // Reset in the request clock of a write: it has no effect and gets no
        // answer.
        fork
          wb.wb_abort(1'b1, A_IRQ_EN, 32'h0, 4'hF, 1'b1, seen);
          begin
            #1 rst_n = 1'b0;
            @(posedge clk);
            @(posedge clk);
            #1 rst_n = 1'b1;
          end
        join
        chk(!seen, "an access cut by reset was answered");
      end else begin
        do_reset(1 + k);
      end
      tick(1);
      chk(trip === 1'b0 && irq === 1'b0, "o_trip and o_irq low after reset");
      d_reset_values();
      rd(A_STATUS, v);
      chk(v == 0, $sformatf("STATUS %h after reset (window closed, i_ext not enabled)", v));
      cmp.idle();
      ctl.idle();
      tick(4);
    end
  endtask

  initial begin
    repeat (WATCHDOG_CLOCKS) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d clocks", WATCHDOG_CLOCKS);
  end

  initial begin
    int unsigned seed;
    int unsigned problems;
    test_name = "directed";
    seed = 1;
    n_checks = 0;
    n_fail = 0;
    n_req_ack = 0;
    n_req_err = 0;
    last_req_read = 1'b0;
    st_trip_clocks = 0;
    st_rises = 0;
    st_clr_ok = 0;
    st_clr_refused = 0;
    st_cbc_ends = 0;
    trace_from = 1;
    trace_to = 0;
    mdl = new();
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("trace_from=%d", trace_from));
    void'($value$plusargs("trace_to=%d", trace_to));
    if ($value$plusargs("seed=%d", seed)) process::self().srandom(seed);
    $display("parameters: N_CH %0d BLANK_N %0d, test %s, seed %0d", N_CH, BLANK_N, test_name, seed);
    rst_n = 1'b0;
    tick(3);
    rst_n = 1'b1;
    tick(2);
    case (test_name)
      "target": t_target();
      "directed": t_directed();
      "random": t_random();
      "reset": t_reset();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    tick(20);
    problems = u_wb_chk.report();
    chk(problems == 0, "Wishbone protocol checker found problems");
    $display("checks: %0d, clock checks %0d, ACK %0d, ERR %0d", n_checks, n_clock_checks,
             n_req_ack, n_req_err);
    if (n_checks == 0 || n_clock_checks == 0) fail("no checks ran");
    if (n_fail == 0) $display("TEST PASSED: %s, %0d checks", test_name, n_checks + n_clock_checks);
    else
      $display(
          "TEST FAILED: %s, %0d mismatch(es) in %0d checks",
          test_name,
          n_fail,
          n_checks + n_clock_checks
      );
    $finish;
  end

endmodule
