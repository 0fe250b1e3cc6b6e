// Unit bench of ot_blank against the window model of ot_top_pkg (ot_trip
// specification, Leading-edge blanking): pulses on every input, restarts
// inside a window with longer, equal and shorter lengths, length 0, 1 and
// 255, length changes while open, resets in operation; every hold is
// compared in every clock. +clocks=N.
module tb_ot_blank
  import ot_top_pkg::*;
#(
    parameter int unsigned BLANK_N = 3
);
  /* verilator lint_off BLKSEQ */
  localparam int unsigned HALF = 10;
  localparam int unsigned ERROR_STOP = 20;
  localparam int unsigned WATCHDOG_CLOCKS = 2_000_000;

  logic                    clk;
  logic                    rst_n;
  logic [BLANK_N-1:0]      blank;
  logic [BLANK_N-1:0][7:0] len;
  logic [BLANK_N-1:0]      hold;

  initial clk = 1'b0;
  always #(HALF) clk = ~clk;

  ot_blank #(
      .BLANK_N(BLANK_N)
  ) u_dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_blank(blank),
      .i_len  (len),
      .o_hold (hold)
  );

  clocking cb_s @(posedge clk);
    default input #1step;
    input rst_n;
    input blank;
    input len;
    input hold;
  endclocking

  ot_blank_model #(BLANK_N) mdl;
  bit valid;
  int unsigned n_checks;
  int unsigned n_fail;
  int unsigned n_restarts;
  int unsigned n_hold_clocks;
  longint unsigned clock;

  function automatic void fail(string what);
    n_fail++;
    $error("%s", what);
    if (n_fail >= ERROR_STOP) begin
      $display("TEST FAILED: stopped after %0d mismatches", n_fail);
      $finish;
    end
  endfunction

  always @(cb_s) begin
    int unsigned lens[BLANK_N];
    clock++;
    if (valid) begin
      n_checks++;
      if (cb_s.hold !== mdl.hold_vec())
        fail($sformatf("clock %0d: o_hold=%b exp %b", clock, cb_s.hold, mdl.hold_vec()));
      for (int w = 0; w < int'(BLANK_N); w++) begin
        if (mdl.hold[w]) n_hold_clocks++;
        if (cb_s.blank[w] && mdl.rem[w] != 0) n_restarts++;
      end
    end
    if (cb_s.rst_n !== 1'b1) begin
      mdl.reset();
      valid = 1'b1;
    end else begin
      for (int w = 0; w < int'(BLANK_N); w++) lens[w] = int'(cb_s.len[w]);
      mdl.step(cb_s.blank, lens);
    end
  end

  task automatic next();
    @(posedge clk);
    #1;
  endtask

  // A phase of random pulses at a rate, lengths drawn from a range.
  task automatic phase(input int unsigned clocks, input int unsigned rate,
                       input int unsigned len_max);
    for (int i = 0; i < int'(clocks); i++) begin
      next();
      for (int w = 0; w < int'(BLANK_N); w++) begin
        blank[w] = (($urandom % 100) < rate);
        if ($urandom % 20 == 0) len[w] = 8'($urandom % (len_max + 1));
      end
      rst_n = ($urandom % 2500 != 0);
    end
    next();
    blank = '0;
  endtask

  initial begin
    repeat (WATCHDOG_CLOCKS) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d clocks", WATCHDOG_CLOCKS);
  end

  initial begin
    int unsigned seed;
    seed = 1;
    n_checks = 0;
    n_fail = 0;
    n_restarts = 0;
    n_hold_clocks = 0;
    clock = 0;
    valid = 1'b0;
    mdl = new();
    if ($value$plusargs("seed=%d", seed)) process::self().srandom(seed);
    $display("parameters: BLANK_N %0d, seed %0d", BLANK_N, seed);
    rst_n = 1'b0;
    blank = '0;
    len   = '0;
    repeat (2) next();
    rst_n = 1'b1;
    // Directed: a length-255 window, a restart that is shorter, one that is
    // longer, length 0 and 1, on each input.
    for (int w = 0; w < int'(BLANK_N); w++) begin
      len[w] = 8'd255;
      next();
      blank[w] = 1'b1;
      next();
      blank[w] = 1'b0;
      repeat (100) next();
      len[w]   = 8'd3;
      blank[w] = 1'b1;
      next();
      blank[w] = 1'b0;
      repeat (200) next();
      len[w]   = 8'd10;
      blank[w] = 1'b1;
      next();
      blank[w] = 1'b0;
      repeat (5) next();
      len[w]   = 8'd20;
      blank[w] = 1'b1;
      next();
      blank[w] = 1'b0;
      repeat (30) next();
      len[w]   = 8'd0;
      blank[w] = 1'b1;
      next();
      len[w] = 8'd1;
      next();
      blank[w] = 1'b0;
      repeat (4) next();
    end
    phase(20000, 5, 12);
    phase(20000, 30, 6);
    phase(20000, 2, 255);
    phase(5000, 60, 2);
    repeat (4) next();
    $display("checks: %0d clocks, %0d window clocks, %0d restarts", n_checks, n_hold_clocks,
             n_restarts);
    if (n_restarts < 100) fail("too few restarts inside an open window");
    if (n_fail == 0) $display("TEST PASSED: blank, %0d checks", n_checks);
    else $display("TEST FAILED: blank, %0d mismatch(es) in %0d checks", n_fail, n_checks);
    $finish;
  end

endmodule
