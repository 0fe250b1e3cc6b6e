// Unit bench of pw_deadtime against the specification's dead-time rule
// (Dead-time generator): random demands, enables and dead times changing at
// any clock, runs shorter than, equal to and one longer than their delay,
// reset in operation; every output checked each clock, and the gate-signal
// monitor on the registered sides. +clocks=N.
module tb_pw_deadtime
  import pw_pkg::*;
  import pw_mon_pkg::*;
#(
    parameter int unsigned DT_W = 10
);
  /* verilator lint_off BLKSEQ */
  localparam int unsigned HALF = 10;
  localparam int unsigned DT_MAX = (1 << DT_W) - 1;
  // Demand encodings typed from the specification (Unit interfaces).
  localparam int unsigned D_OFF = 0;
  localparam int unsigned D_HIGH = 1;
  localparam int unsigned D_LOW = 2;

  logic            clk;
  logic            rst_n;
  logic [     1:0] dem;
  logic            en;
  logic [DT_W-1:0] dt_rise;
  logic [DT_W-1:0] dt_fall;
  logic            on_h_nxt;
  logic            on_l_nxt;

  initial clk = 1'b0;
  always #(HALF) clk = ~clk;

  pw_deadtime #(
      .DT_W(DT_W)
  ) dut (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_dem     (pw_dem_e'(dem)),
      .i_en      (en),
      .i_dt_rise (dt_rise),
      .i_dt_fall (dt_fall),
      .o_on_h_nxt(on_h_nxt),
      .o_on_l_nxt(on_l_nxt)
  );

  // Model state: the effective demand of the clock before, its run's first
  // clock and delay, and whether the clock before was a reset clock.
  longint unsigned clk_no;
  int unsigned     prev_e;
  longint unsigned run_start;
  int unsigned     run_d;
  bit              prev_reset;
  bit              known;  // a reset clock has been seen
  // The DUT's sides of this clock, as the output flops would hold them.
  bit              side_h_r;
  bit              side_l_r;
  int unsigned     want_e_r;
  int unsigned     want_d_r;
  pw_gate_mon      mon;
  longint unsigned n_checks;
  int unsigned     n_fail;
  longint unsigned n_runs                                [3];
  longint unsigned n_short;
  longint unsigned n_equal;
  longint unsigned n_one_longer;

  function automatic void fail(string what);
    n_fail++;
    $error("clock %0d: %s", clk_no, what);
    if (n_fail >= 20) begin
      $display("TEST FAILED: pw_deadtime, stopped after %0d mismatches", n_fail);
      $finish;
    end
  endfunction

  // At the falling edge: the outputs of this clock's inputs against the
  // rule, then the state of the next clock.
  always @(negedge clk) begin
    int unsigned e;
    bit exp_h;
    bit exp_l;
    mon_in_t mi;
    clk_no++;
    if (known) begin
      mi.pin[0][SIDE_H] = side_h_r;
      mi.pin[0][SIDE_L] = side_l_r;
      mi.want[0][SIDE_H] = (want_e_r == D_HIGH);
      mi.want[0][SIDE_L] = (want_e_r == D_LOW);
      mi.dt[0][SIDE_H] = want_d_r;
      mi.dt[0][SIDE_L] = want_d_r;
      mi.judged[0] = 1'b1;
      for (int ph = 1; ph < PHASES; ph++) begin
        mi.pin[ph] = '{1'b0, 1'b0};
        mi.want[ph] = '{1'b0, 1'b0};
        mi.dt[ph] = '{0, 0};
        mi.judged[ph] = 1'b0;
      end
      mon.sample(clk_no, mi);
    end
    if (!rst_n) begin
      prev_reset = 1'b1;
      known = 1'b1;
      side_h_r = 1'b0;
      side_l_r = 1'b0;
      want_e_r = D_OFF;
      mon.reset_history();
    end else if (known) begin
      e = en ? dem : D_OFF;
      if (prev_reset || e != prev_e) begin
        if (!prev_reset) begin
          // How the run that ends here compared with its delay.
          if (prev_e != D_OFF) begin
            if (clk_no - run_start < run_d) n_short++;
            else if (clk_no - run_start == run_d) n_equal++;
            else if (clk_no - run_start == run_d + 1) n_one_longer++;
          end
        end
        run_start = clk_no;
        run_d = (e == D_HIGH) ? dt_rise : ((e == D_LOW) ? dt_fall : 0);
        n_runs[e]++;
      end
      exp_h = (e == D_HIGH) && (clk_no - run_start >= run_d);
      exp_l = (e == D_LOW) && (clk_no - run_start >= run_d);
      n_checks++;
      if (on_h_nxt !== exp_h || on_l_nxt !== exp_l)
        fail($sformatf(
             "on_h_nxt %b on_l_nxt %b, expected %b %b (demand %0d, enable %b, run of %0d clocks, delay %0d)",
             on_h_nxt,
             on_l_nxt,
             exp_h,
             exp_l,
             dem,
             en,
             clk_no - run_start,
             run_d
             ));
      prev_e = e;
      prev_reset = 1'b0;
      side_h_r = on_h_nxt;
      side_l_r = on_l_nxt;
      want_e_r = e;
      want_d_r = run_d;
    end
  end

  // Stimulus, changed one time unit after the rising edge.
  task automatic drive_clock();
    @(posedge clk);
    #1;
  endtask

  function automatic int unsigned pick_dt();
    case ($urandom_range(
        7
    ))
      0: return 0;
      1: return 1;
      2: return DT_MAX;
      3: return $urandom_range(DT_MAX);
      default: return $urandom_range(9);
    endcase
  endfunction

  initial begin
    longint unsigned clocks = 200000;
    int unsigned seed = 1;
    longint unsigned done = 0;
    void'($value$plusargs("clocks=%d", clocks));
    if ($value$plusargs("seed=%d", seed)) process::self().srandom(seed);
    mon = new("monitor");
    clk_no = 0;
    known = 1'b0;
    prev_reset = 1'b1;
    prev_e = D_OFF;
    run_start = 0;
    run_d = 0;
    n_checks = 0;
    n_fail = 0;
    n_short = 0;
    n_equal = 0;
    n_one_longer = 0;
    foreach (n_runs[k]) n_runs[k] = 0;
    rst_n = 1'b0;
    dem = 2'(D_OFF);
    en = 1'b0;
    dt_rise = '0;
    dt_fall = '0;
    repeat (2) drive_clock();
    rst_n = 1'b1;
    while (done < clocks) begin
      int unsigned len;
      int unsigned target;
      int unsigned level;
      bit jitter_dt;
      // A run of one level, of a length around its delay, or long.
      level = $urandom_range(2);
      if ($urandom_range(3) == 0) dt_rise = DT_W'(pick_dt());
      if ($urandom_range(3) == 0) dt_fall = DT_W'(pick_dt());
      target = (level == D_HIGH) ? dt_rise : dt_fall;
      if (target > 2000) target = $urandom_range(2000);
      case ($urandom_range(
          5
      ))
        0: len = (target > 0) ? target - 1 : 1;
        1: len = (target > 0) ? target : 1;
        2: len = target + 1;
        3: len = target + 2;
        4: len = $urandom_range(3, 1);
        default: len = target + $urandom_range(30);
      endcase
      if (len == 0) len = 1;
      jitter_dt = ($urandom_range(3) == 0);
      dem = 2'(level);
      if ($urandom_range(9) == 0) en = !en;
      else if (!en && $urandom_range(1) == 0) en = 1'b1;
      for (int unsigned k = 0; k < len; k++) begin
        drive_clock();
        done++;
        // The delay of a run is its first clock's: change it meanwhile.
        if (jitter_dt) begin
          dt_rise = DT_W'(pick_dt());
          dt_fall = DT_W'(pick_dt());
        end
        if ($urandom_range(400) == 0) en = !en;
        if ($urandom_range(20000) == 0) begin
          rst_n = 1'b0;
          drive_clock();
          rst_n = 1'b1;
        end
      end
    end
    drive_clock();
    drive_clock();
    mon.print_figures();
    $display(
        "runs: off %0d, high %0d, low %0d; shorter than the delay %0d, equal %0d, one longer %0d",
        n_runs[D_OFF], n_runs[D_HIGH], n_runs[D_LOW], n_short, n_equal, n_one_longer);
    $display(
        "TARGET pw_deadtime no overlap (DT_W %0d): %0d overlap(s), %0d short gap(s) in %0d (target 0)",
        DT_W, mon.n_overlap, mon.n_gap_short, mon.n_gaps);
    $display(
        "TARGET pw_deadtime dead time exact (DT_W %0d): %0d mismatch(es) in %0d turn-ons, %0d runs suppressed (target 0)",
        DT_W, mon.n_wrong_on + mon.n_missing + mon.n_wrong_off + mon.n_width_bad, mon.n_timed_on,
        mon.n_suppressed);
    if (mon.problems() != 0) fail($sformatf("gate monitor: %0d problem(s)", mon.problems()));
    if (n_short == 0 || n_equal == 0 || n_one_longer == 0) fail("a run class never occurred");
    if (n_checks == 0) fail("no checks ran");
    if (n_fail == 0) $display("TEST PASSED: pw_deadtime, %0d checks", n_checks);
    else $display("TEST FAILED: pw_deadtime, %0d mismatch(es)", n_fail);
    $finish;
  end

  initial begin
    repeat (5_000_000) @(posedge clk);
    $fatal(1, "watchdog: no end after 5000000 clocks");
  end

endmodule
