// Unit bench of ot_channel against the channel model of ot_top_pkg (ot_trip
// specification, Comparator channel): pin runs around the filter length at F
// 0, 1, 2, 3, 7, 254 and 255 and random F, enable and polarity changes, hold
// patterns on masked and unmasked windows, resets in operation; Q is compared
// in every clock. +clocks=N.
module tb_ot_channel
  import ot_top_pkg::*;
#(
    parameter int unsigned BLANK_N = 3
);
  /* verilator lint_off BLKSEQ */
  localparam int unsigned HALF = 10;
  localparam int unsigned ERROR_STOP = 20;
  localparam int unsigned WATCHDOG_CLOCKS = 2_000_000;

  logic               clk;
  logic               rst_n;
  logic               cmp;
  logic               en;
  logic               pol;
  logic [        7:0] filt;
  logic [BLANK_N-1:0] mask;
  logic [BLANK_N-1:0] hold;
  logic               qual;

  initial clk = 1'b0;
  always #(HALF) clk = ~clk;

  ot_channel #(
      .BLANK_N(BLANK_N)
  ) u_dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_cmp  (cmp),
      .i_en   (en),
      .i_pol  (pol),
      .i_filt (filt),
      .i_mask (mask),
      .i_hold (hold),
      .o_qual (qual)
  );

  // Inputs and Q as they are in the clock that the edge ends.
  clocking cb_s @(posedge clk);
    default input #1step;
    input rst_n;
    input cmp;
    input en;
    input pol;
    input filt;
    input mask;
    input hold;
    input qual;
  endclocking

  ot_chan_model mdl;
  bit valid;
  int unsigned n_checks;
  int unsigned n_fail;
  int unsigned n_qual;
  int unsigned n_rises;

  function automatic void fail(string what);
    n_fail++;
    $error("%s", what);
    if (n_fail >= ERROR_STOP) begin
      $display("TEST FAILED: stopped after %0d mismatches", n_fail);
      $finish;
    end
  endfunction

  longint unsigned clock;
  bit qual_prev;
  always @(cb_s) begin
    bit held;
    bit exp_q;
    clock++;
    held = |(cb_s.hold & cb_s.mask);
    if (valid) begin
      exp_q = mdl.q(cb_s.en, cb_s.pol, int'(cb_s.filt), held);
      n_checks++;
      if (cb_s.qual !== exp_q)
        fail($sformatf(
             "clock %0d: o_qual=%b exp %b (F %0d run %0d sync %b)",
             clock,
             cb_s.qual,
             exp_q,
             cb_s.filt,
             mdl.run,
             mdl.sync
             ));
      if (exp_q) n_qual++;
      if (exp_q && !qual_prev) n_rises++;
      qual_prev = exp_q;
    end
    if (cb_s.rst_n !== 1'b1) begin
      mdl.reset();
      valid = 1'b1;
    end else begin
      mdl.step(cb_s.cmp, cb_s.en, cb_s.pol, int'(cb_s.filt), held);
    end
  end

  // Inputs change one time unit after an edge.
  task automatic next();
    @(posedge clk);
    #1;
  endtask

  // A segment at one filter length: pin runs of lengths around F, holds,
  // and rare enable, polarity and mask changes.
  task automatic segment(input int unsigned f, input int unsigned clocks);
    int unsigned left;
    int unsigned hold_left;
    filt = 8'(f);
    mask = BLANK_N'($urandom);
    left = 0;
    hold_left = 0;
    for (int i = 0; i < int'(clocks); i++) begin
      next();
      if (left == 0) begin
        int unsigned around;
        around = (f == 0) ? 1 : f;
        cmp = !cmp;
        // Active runs of F - 1, F, F + 1 clocks or random; idle runs short.
        left = ($urandom % 4 == 0) ? 1 + $urandom % 4 : ((around > 1 ? around - 1 : 1) + $urandom % 3);
      end
      left--;
      if (hold_left == 0) begin
        hold = ($urandom % 3 == 0) ? BLANK_N'($urandom) : '0;
        hold_left = 1 + $urandom % (f + 4);
      end
      hold_left--;
      if ($urandom % 400 == 0) en = !en;
      if ($urandom % 600 == 0) pol = !pol;
      if ($urandom % 500 == 0) mask = BLANK_N'($urandom);
      if ($urandom % 3000 == 0) rst_n = 1'b0;
      else rst_n = 1'b1;
    end
  endtask

  initial begin
    repeat (WATCHDOG_CLOCKS) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d clocks", WATCHDOG_CLOCKS);
  end

  initial begin
    int unsigned seed;
    int unsigned f_list[7] = '{0, 1, 2, 3, 7, 254, 255};
    seed = 1;
    n_checks = 0;
    n_fail = 0;
    n_qual = 0;
    n_rises = 0;
    clock = 0;
    valid = 1'b0;
    qual_prev = 1'b0;
    mdl = new();
    if ($value$plusargs("seed=%d", seed)) process::self().srandom(seed);
    $display("parameters: BLANK_N %0d, seed %0d", BLANK_N, seed);
    rst_n = 1'b0;
    cmp = 1'b0;
    en = 1'b1;
    pol = 1'b0;
    filt = '0;
    mask = '0;
    hold = '0;
    repeat (2) next();
    rst_n = 1'b1;
    foreach (f_list[i]) segment(f_list[i], (f_list[i] > 100) ? 8000 : 3000);
    for (int i = 0; i < 10; i++) segment($urandom % 256, 2000);
    next();
    rst_n = 1'b1;
    repeat (4) next();
    $display("checks: %0d clocks, Q high in %0d, %0d rises", n_checks, n_qual, n_rises);
    if (n_rises < 100) fail("too few qualifications: the stimulus does not reach the filter");
    if (n_fail == 0) $display("TEST PASSED: channel, %0d checks", n_checks);
    else $display("TEST FAILED: channel, %0d mismatch(es) in %0d checks", n_fail, n_checks);
    $finish;
  end

endmodule
