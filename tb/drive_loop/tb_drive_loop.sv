// Drive-loop test: pw_pwm and ot_trip wired as the drive wires them (o_edge to
// i_blank, o_sync_zero to i_cycle, o_trip to i_kill), the comparator pins from
// the pin driver, one Wishbone master per block. Latencies and windows come
// from the two specifications: a pin active in pin clock n trips in clock
// n + F + 3 (ot_trip), and i_kill high in clock m makes the six outputs
// inactive in m + 1 (pw_pwm): all six inactive from n + F + 4.
module tb_drive_loop;
  /* verilator lint_off BLKSEQ */
  localparam int unsigned HALF = 10;
  localparam int unsigned ERROR_STOP = 20;
  localparam longint unsigned WATCHDOG_CLOCKS = 1_000_000;
  localparam int unsigned N_CH = 4;
  localparam int unsigned BLANK_N = 3;
  // pw_pwm set-up (pw_pwm specification, Registers): up-down, P = 50, PSC 0
  // (a period of 2 x P = 100 clocks), compares 20, 25, 30, dead times 3.
  localparam int unsigned PERIOD_CLOCKS = 100;
  localparam logic [11:0] PW_CTRL = 12'h004;
  localparam logic [11:0] PW_OUTEN = 12'h008;
  localparam logic [11:0] PW_CFG = 12'h00C;
  localparam logic [11:0] PW_POL = 12'h010;
  localparam logic [11:0] PW_PERIOD = 12'h044;
  localparam logic [11:0] PW_CMP_U = 12'h048;
  localparam logic [11:0] PW_CMP_V = 12'h04C;
  localparam logic [11:0] PW_CMP_W = 12'h050;
  localparam logic [11:0] PW_DT_RISE = 12'h054;
  localparam logic [11:0] PW_DT_FALL = 12'h058;
  // Polarity: high side V and low side W active low.
  localparam logic [2:0] POL_H = 3'b010;
  localparam logic [2:0] POL_L = 3'b100;
  // ot_trip (ot_trip specification, Register map).
  localparam logic [11:0] OT_CMD = 12'h00C;
  localparam logic [11:0] OT_STATUS = 12'h010;
  localparam logic [11:0] OT_CH_CFG0 = 12'h040;
  localparam logic [11:0] OT_BLANK_LEN = 12'h080;
  localparam int unsigned WINDOW = 8;

  logic clk;
  initial clk = 1'b0;
  always #(HALF) clk = ~clk;

  logic       rst_n;
  logic [2:0] pwm_h;
  logic [2:0] pwm_l;
  logic       sync_zero;
  logic       sync_peak;
  logic [2:0] pw_edge;
  logic       pw_irq;
  logic       trip;
  logic       ot_irq;

  ot_cmp_if #(
      .N_CH(N_CH),
      .HALF(HALF)
  ) cmp (
      .clk(clk)
  );
  rt_wb_if wb_pw (.clk(clk));
  rt_wb_if wb_ot (.clk(clk));

  pw_pwm u_pw (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_wb_cyc   (wb_pw.cyc),
      .i_wb_stb   (wb_pw.stb),
      .i_wb_we    (wb_pw.we),
      .i_wb_adr   (wb_pw.adr),
      .i_wb_sel   (wb_pw.sel),
      .i_wb_dat   (wb_pw.dat_w),
      .o_wb_dat   (wb_pw.dat_r),
      .o_wb_ack   (wb_pw.ack),
      .o_wb_err   (wb_pw.err),
      .o_pwm_h    (pwm_h),
      .o_pwm_l    (pwm_l),
      .o_sync_zero(sync_zero),
      .o_sync_peak(sync_peak),
      .o_edge     (pw_edge),
      .o_irq      (pw_irq),
      .i_kill     (trip),
      .i_sync_in  (1'b0)
  );

  ot_trip #(
      .N_CH   (N_CH),
      .BLANK_N(BLANK_N)
  ) u_ot (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_cmp   (cmp.pins),
      .i_blank (pw_edge),
      .i_cycle (sync_zero),
      .i_ext   (1'b0),
      .o_trip  (trip),
      .o_irq   (ot_irq),
      .i_wb_cyc(wb_ot.cyc),
      .i_wb_stb(wb_ot.stb),
      .i_wb_we (wb_ot.we),
      .i_wb_adr(wb_ot.adr),
      .i_wb_sel(wb_ot.sel),
      .i_wb_dat(wb_ot.dat_w),
      .o_wb_dat(wb_ot.dat_r),
      .o_wb_ack(wb_ot.ack),
      .o_wb_err(wb_ot.err)
  );

  rt_wb_checker u_chk_pw (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_cyc  (wb_pw.cyc),
      .i_stb  (wb_pw.stb),
      .i_we   (wb_pw.we),
      .i_adr  (wb_pw.adr),
      .i_sel  (wb_pw.sel),
      .i_dat_w(wb_pw.dat_w),
      .i_dat_r(wb_pw.dat_r),
      .i_ack  (wb_pw.ack),
      .i_err  (wb_pw.err)
  );
  rt_wb_checker u_chk_ot (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_cyc  (wb_ot.cyc),
      .i_stb  (wb_ot.stb),
      .i_we   (wb_ot.we),
      .i_adr  (wb_ot.adr),
      .i_sel  (wb_ot.sel),
      .i_dat_w(wb_ot.dat_w),
      .i_dat_r(wb_ot.dat_r),
      .i_ack  (wb_ot.ack),
      .i_err  (wb_ot.err)
  );

  // ---------------------------------------------------------------- logs
  // Every clock since time zero (index = clock), as it is in that clock.
  clocking cb_s @(posedge clk);
    default input #1step;
    input pwm_h;
    input pwm_l;
    input pw_edge;
    input sync_zero;
    input trip;
  endclocking

  bit active_log[$];  // some gate output active
  bit trip_log[$];
  bit zero_log[$];
  longint unsigned edge_clocks[$];  // clocks with an o_edge pulse
  always @(cb_s) begin
    logic [2:0] act_h;
    logic [2:0] act_l;
    act_h = cb_s.pwm_h ^ POL_H;
    act_l = cb_s.pwm_l ^ POL_L;
    if (cb_s.pw_edge != 3'b000) edge_clocks.push_back(active_log.size());
    active_log.push_back((act_h != 3'b000) || (act_l != 3'b000));
    trip_log.push_back(cb_s.trip === 1'b1);
    zero_log.push_back(cb_s.sync_zero === 1'b1);
  end

  int unsigned n_checks;
  int unsigned n_fail;
  int unsigned target_misses;

  function automatic void fail(string what);
    n_fail++;
    $error("%s", what);
    if (n_fail >= ERROR_STOP) begin
      $display("TEST FAILED: drive loop, stopped after %0d mismatches", n_fail);
      $finish;
    end
  endfunction

  function automatic void chk(bit ok, string what);
    n_checks++;
    if (!ok) fail(what);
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

  string yes_str = "yes";
  string no_str = "no";
  // A conditional of two string literals would be padded to one width.
  function automatic string str_if(input bit cond, input string text);
    string none;
    none = "";
    return cond ? text : none;
  endfunction

  task automatic tick(input int unsigned n);
    repeat (n) @(posedge clk);
    #2;
  endtask

  function automatic longint unsigned now();
    return cmp.edge_count;
  endfunction

  task automatic wait_logged(input longint unsigned c);
    while (active_log.size() <= c) tick(1);
  endtask

  task automatic pw_wr(input logic [11:0] addr, input logic [31:0] data);
    logic err;
    wb_pw.wb_write(addr, data, 4'hF, err);
    chk(!err, $sformatf("pw_pwm write 0x%03h = %h: ERR", addr, data));
  endtask

  task automatic ot_wr(input logic [11:0] addr, input logic [31:0] data);
    logic err;
    wb_ot.wb_write(addr, data, 4'hF, err);
    chk(!err, $sformatf("ot_trip write 0x%03h = %h: ERR", addr, data));
  endtask

  // Channel 0: enable, polarity 0, mode, filter, mask (CH_CFG fields).
  task automatic ot_channel(input bit mode, input int unsigned filt, input logic [2:0] mask);
    ot_wr(OT_CH_CFG0, 32'h1 | (32'(mode) << 2) | (32'(filt) << 8) | (32'(mask) << 16));
  endtask

  // The pin clocks that the last period's turn-on pulses, repeated one
  // period later, will blank (a window of WINDOW clocks from each pulse).
  function automatic bit blanked_later(input longint unsigned first, input longint unsigned last);
    foreach (edge_clocks[i]) begin
      longint unsigned t;
      t = edge_clocks[i] + PERIOD_CLOCKS;
      if (edge_clocks[i] + 2 * PERIOD_CLOCKS < now()) continue;
      if (t <= last && t + WINDOW - 1 >= first) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Whether a window covered any pin clock of first .. last, from the
  // pulses that came.
  function automatic bit blanked_seen(input longint unsigned first, input longint unsigned last);
    foreach (edge_clocks[i]) begin
      longint unsigned t;
      t = edge_clocks[i];
      if (t <= last && t + WINDOW - 1 >= first) return 1'b1;
    end
    return 1'b0;
  endfunction

  // The first clock from which all six outputs stay inactive up to last.
  function automatic longint unsigned quiet_from(input longint unsigned from,
                                                 input longint unsigned last);
    longint unsigned k;
    k = last + 1;
    while (k > from && !active_log[k-1]) k--;
    return k;
  endfunction

  // Enable the PWM outputs again (the trip must be low).
  task automatic pw_enable();
    pw_wr(PW_OUTEN, 32'h1);
    tick(2);
  endtask

  // A pulse outside blanking on channel 0; returns its first pin clock.
  task automatic pulse_outside(input int unsigned len, input bit masked, output longint unsigned n);
    int unsigned tries;
    tries = 0;
    n = now() + 2 + ($urandom % 7);
    while (masked && blanked_later(
        n, n + len - 1
    ) && tries < 400) begin
      n++;
      tries++;
    end
    cmp.pulse(0, n, len);
  endtask

  // ---------------------------------------------------------------- cases
  task automatic setup();
    pw_wr(PW_CFG, 32'h1);
    pw_wr(PW_PERIOD, 32'd50);
    pw_wr(PW_CMP_U, 32'd20);
    pw_wr(PW_CMP_V, 32'd25);
    pw_wr(PW_CMP_W, 32'd30);
    pw_wr(PW_DT_RISE, 32'd3);
    pw_wr(PW_DT_FALL, 32'd3);
    pw_wr(PW_POL, 32'(POL_H) | (32'(POL_L) << 4));
    tick(3);
    pw_wr(PW_CTRL, 32'h1);
    pw_enable();
    for (int w = 0; w < int'(BLANK_N); w++) ot_wr(OT_BLANK_LEN + 12'(4 * w), 32'(WINDOW));
    // Two periods to settle and to record the turn-on pulses.
    tick(2 * PERIOD_CLOCKS);
  endtask

  // A comparator event outside blanking: o_trip in n + F + 3, all six
  // outputs inactive from n + F + 4.
  task automatic t_kill(input int unsigned filt, input bit masked);
    int unsigned trials;
    int unsigned good;
    int unsigned worst;
    int unsigned trip_ok;
    trials = 3;
    good = 0;
    worst = 0;
    trip_ok = 0;
    ot_channel(1'b0, filt, masked ? 3'b111 : 3'b000);
    for (int t = 0; t < int'(trials); t++) begin
      longint unsigned n;
      longint unsigned last;
      longint unsigned quiet;
      int unsigned len;
      logic [31:0] st;
      len = (filt == 0) ? 1 : filt;
      pulse_outside(len, masked, n);
      last = n + filt + 4 + 60;
      wait_logged(last);
      chk(!masked || !blanked_seen(n, n + len - 1), $sformatf(
          "kill F %0d: the pulse at pin clock %0d was blanked after all", filt, n));
      if (!trip_log[n+filt+2] && trip_log[n+filt+3]) trip_ok++;
      quiet = quiet_from(n, last);
      chk(active_log[n] || active_log[n+1] || quiet > n,
          "kill: no output was active before the event");
      if (quiet <= n + filt + 4) good++;
      if (quiet > n && int'(quiet - n) > worst) worst = int'(quiet - n);
      // Cause gone: clear, enable again.
      tick(filt + 6);
      ot_wr(OT_CMD, 32'h1);
      wb_ot.wb_read(OT_STATUS, st, st[31]);
      chk(!st[0], "kill: the trip did not clear");
      pw_enable();
      tick(PERIOD_CLOCKS);
    end
    target_line(good == trials && trip_ok == trials, $sformatf(
                "drive_kill F=%0d%s: all six outputs inactive from pin clock + %0d at the latest, o_trip at + %0d in %0d/%0d, %0d/%0d within the latency (target + %0d, o_trip + %0d)",
                filt,
                str_if(
                    !masked, " (channel not blanked)"
                ),
                worst,
                filt + 3,
                trip_ok,
                trials,
                good,
                trials,
                filt + 4,
                filt + 3
                ));
  endtask

  // Pulses inside the window that a turn-on pulse opens: no trip, the
  // outputs go on switching.
  task automatic t_blanked();
    int unsigned trials;
    int unsigned trips;
    int unsigned switching;
    trials = 6;
    trips = 0;
    switching = 0;
    ot_channel(1'b0, 2, 3'b111);
    for (int t = 0; t < int'(trials); t++) begin
      longint unsigned e;
      int unsigned seen;
      int unsigned skip;
      bit any_trip;
      bit any_active;
      // Wait for the (skip+1)-th turn-on pulse from now, so that the trials
      // fall on different phases and edges.
      skip = t % 3;
      seen = edge_clocks.size();
      while (edge_clocks.size() < seen + skip + 1) tick(1);
      e = edge_clocks[seen+skip];
      // Window of pin clocks e .. e + WINDOW - 1; the pulse is e + 2 ..
      // e + WINDOW - 1 (planned in clock e + 1 at the latest).
      cmp.pulse(0, e + 2, WINDOW - 2);
      wait_logged(e + WINDOW + 40);
      any_trip   = 1'b0;
      any_active = 1'b0;
      for (longint unsigned k = e; k <= e + WINDOW + 40; k++) begin
        if (trip_log[k]) any_trip = 1'b1;
        if (active_log[k] && k > e + WINDOW + 6) any_active = 1'b1;
      end
      if (any_trip) begin
        trips++;
        tick(10);
        ot_wr(OT_CMD, 32'h1);
        pw_enable();
      end
      if (any_active) switching++;
      tick(30);
    end
    target_line(trips == 0 && switching == trials, $sformatf(
                "drive_blank F=2: pulses of %0d clocks inside a turn-on window tripped %0d/%0d, outputs still switching %0d/%0d (target 0/%0d and %0d/%0d)",
                WINDOW - 2,
                trips,
                trials,
                switching,
                trials,
                trials,
                trials,
                trials
                ));
  endtask

  // Cycle-by-cycle: o_trip falls in the clock after the first period start
  // without the cause; an enable attempt while tripped is refused, the first
  // after the fall is taken, and the outputs switch again in that period,
  // with no clear written.
  task automatic t_cbc();
    longint unsigned n;
    longint unsigned z;
    longint unsigned back;
    bit ok;
    int unsigned filt;
    filt = 2;
    ot_channel(1'b1, filt, 3'b111);
    pulse_outside(filt, 1'b1, n);
    wait_logged(n + filt + 4);
    chk(trip_log[n+filt+3], "cycle-by-cycle: no trip");
    // Software keeps setting the enable every few clocks.
    z = 0;
    back = 0;
    for (int i = 0; i < 2 * PERIOD_CLOCKS / 4 && back == 0; i++) begin
      pw_wr(PW_OUTEN, 32'h1);
      tick(2);
      for (longint unsigned k = n + filt + 3; k < active_log.size(); k++) begin
        if (z == 0 && zero_log[k]) z = k;
        if (z != 0 && k > z && active_log[k]) begin
          back = k;
          break;
        end
      end
    end
    wait_logged(z + 1);
    ok = (z != 0) && trip_log[z] && !trip_log[z+1] && (back != 0) && (back < z + PERIOD_CLOCKS) &&
        (quiet_from(n, z) <= n + filt + 4);
    target_line(ok, $sformatf(
                "drive_cbc F=2: o_trip from pin clock + %0d until the period start + 1 (clock %0d), outputs switching again %0d clocks into that period, no clear (target: off from + %0d, on again in the next period)",
                filt + 3,
                z + 1,
                (back > z) ? back - z : 0,
                filt + 4
                ));
    tick(PERIOD_CLOCKS);
  endtask

  // Latched: enable attempts over three periods are refused, the outputs
  // stay inactive; after an accepted clear they stay inactive until the
  // enable is set again, and then switch again.
  task automatic t_latched();
    longint unsigned n;
    longint unsigned clr_clk;
    longint unsigned en_clk;
    longint unsigned back;
    bit quiet_ok;
    bit after_clear_ok;
    int unsigned filt;
    logic [31:0] st;
    logic err;
    filt = 2;
    ot_channel(1'b0, filt, 3'b111);
    pulse_outside(filt, 1'b1, n);
    wait_logged(n + filt + 4);
    for (int i = 0; i < 3 * PERIOD_CLOCKS / 4; i++) begin
      pw_wr(PW_OUTEN, 32'h1);
      tick(2);
    end
    wait_logged(now() - 1);
    quiet_ok = (quiet_from(n, now() - 1) <= n + filt + 4);
    ot_wr(OT_CMD, 32'h1);
    clr_clk = wb_ot.last_req_clk;
    wb_ot.wb_read(OT_STATUS, st, err);
    chk(!st[0], "latched: the clear was not accepted");
    tick(20);
    en_clk = now();
    pw_enable();
    wait_logged(en_clk + PERIOD_CLOCKS);
    after_clear_ok = 1'b1;
    for (longint unsigned k = clr_clk; k <= en_clk; k++) if (active_log[k]) after_clear_ok = 1'b0;
    back = 0;
    for (longint unsigned k = en_clk; k <= en_clk + PERIOD_CLOCKS; k++)
      if (back == 0 && active_log[k]) back = k;
    target_line(quiet_ok && after_clear_ok && back != 0, $sformatf(
                "drive_latched F=2: outputs inactive through %0d refused enables over 3 periods (%s), still inactive after the clear until the enable (%s), switching %0d clocks after it (target: inactive until clear and enable, then switching)",
                3 * PERIOD_CLOCKS / 4,
                quiet_ok ? yes_str : no_str,
                after_clear_ok ? yes_str : no_str,
                (back != 0) ? back - en_clk : 0
                ));
  endtask

  initial begin
    repeat (WATCHDOG_CLOCKS) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d clocks", WATCHDOG_CLOCKS);
  end

  initial begin
    int unsigned seed;
    int unsigned problems;
    int unsigned f_list[4] = '{0, 1, 2, 255};
    seed = 1;
    n_checks = 0;
    n_fail = 0;
    target_misses = 0;
    if ($value$plusargs("seed=%d", seed)) process::self().srandom(seed);
    rst_n = 1'b0;
    tick(3);
    rst_n = 1'b1;
    tick(2);
    setup();
    foreach (f_list[i]) t_kill(f_list[i], f_list[i] != 255);
    t_kill(2, 1'b0);
    t_blanked();
    t_cbc();
    t_latched();
    tick(20);
    problems = u_chk_pw.report() + u_chk_ot.report();
    chk(problems == 0, "Wishbone protocol checkers found problems");
    $display("targets: %0d missed", target_misses);
    if (n_fail == 0) $display("TEST PASSED: drive loop, %0d checks", n_checks);
    else $display("TEST FAILED: drive loop, %0d mismatch(es) in %0d checks", n_fail, n_checks);
    $finish;
  end

endmodule
