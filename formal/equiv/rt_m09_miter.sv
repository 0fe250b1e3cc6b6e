// Miter of mutant m09 of the ribbon-trace mutant table (rt_trig_seq: the
// window counter left_r reset to all ones instead of zero): the unmutated
// rt_trig_seq and the mutant rt_trig_seq_mut (written by equiv.sh from the
// table row) side by side, on the same free inputs (i_seq_en, i_window,
// i_take, the four stage events) and the same i_rst_n, from the same initial
// state (the first clock is a reset; every register of the two copies
// starts equal). After that first clock the reset is free and shared.
// Asserted: the two give the same o_cnt_cyc, o_cnt_trip, o_expired and
// o_armed in every clock (a_out_*). The a_inv_* assertions are the
// invariants that make the proof 1-inductive, proven with the outputs:
// armed_r and expired_r equal in the two copies, and left_r equal whenever
// the window is armed (a reset leaves the two left_r different, but armed_r
// is set only in a clock that loads left_r from i_window, or keeps it while
// armed, and left_r is read only while armed).
// Run (from the repository root): bash formal/equiv/equiv.sh tests/cases/mutants.tsv m09
module rt_m09_miter (
    input logic        i_clk,
    input logic        i_rst_n,
    input logic        i_seq_en,
    input logic [15:0] i_window,
    input logic        i_take,
    input logic        i_a_cyc,
    input logic        i_a_trip,
    input logic        i_b_cyc,
    input logic        i_b_trip
);
  logic cnt_cyc_a, cnt_trip_a, expired_a, armed_a;
  logic cnt_cyc_b, cnt_trip_b, expired_b, armed_b;

  rt_trig_seq u_a (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_seq_en  (i_seq_en),
      .i_window  (i_window),
      .i_take    (i_take),
      .i_a_cyc   (i_a_cyc),
      .i_a_trip  (i_a_trip),
      .i_b_cyc   (i_b_cyc),
      .i_b_trip  (i_b_trip),
      .o_cnt_cyc (cnt_cyc_a),
      .o_cnt_trip(cnt_trip_a),
      .o_expired (expired_a),
      .o_armed   (armed_a)
  );

  rt_trig_seq_mut u_b (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_seq_en  (i_seq_en),
      .i_window  (i_window),
      .i_take    (i_take),
      .i_a_cyc   (i_a_cyc),
      .i_a_trip  (i_a_trip),
      .i_b_cyc   (i_b_cyc),
      .i_b_trip  (i_b_trip),
      .o_cnt_cyc (cnt_cyc_b),
      .o_cnt_trip(cnt_trip_b),
      .o_expired (expired_b),
      .o_armed   (armed_b)
  );

  logic init_r = 1'b1;
  always_ff @(posedge i_clk) init_r <= 1'b0;

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
      assume ((u_a.armed_r == u_b.armed_r) && (u_a.expired_r == u_b.expired_r) &&
              (u_a.left_r == u_b.left_r));
    end
    // Every output of the unit, in every clock.
    a_out_cnt_cyc : assert (cnt_cyc_a == cnt_cyc_b);
    a_out_cnt_trip : assert (cnt_trip_a == cnt_trip_b);
    a_out_expired : assert (expired_a == expired_b);
    a_out_armed : assert (armed_a == armed_b);
    // Inductive invariants.
    a_inv_armed : assert (u_a.armed_r == u_b.armed_r);
    a_inv_expired : assert (u_a.expired_r == u_b.expired_r);
    if (u_a.armed_r) a_inv_left : assert (u_a.left_r == u_b.left_r);
  end

  // Not vacuous: after a reset the two window counters differ; a window
  // opened by a stage-A event in a clock where they still differ (the first
  // one after a reset) runs out, o_expired in both copies; and so does a
  // window of 3 clocks or more. fresh_r: the last window was opened while
  // the counters differed; open_r: the armed clocks since the last stage-A
  // event.
  logic [2:0] open_r;
  logic       fresh_r;
  logic       a_evt;
  assign a_evt = i_seq_en && (i_a_cyc || i_a_trip);
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fresh_r <= 1'b0;
    end else if (a_evt) begin
      fresh_r <= u_a.left_r != u_b.left_r;
    end
    if (!i_rst_n || !u_a.armed_r || a_evt) begin
      open_r <= '0;
    end else if (open_r != '1) begin
      open_r <= open_r + 3'd1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n && !init_r) begin
      c_left_differs : cover (u_a.left_r != u_b.left_r);
      c_expired_fresh : cover (expired_a && expired_b && fresh_r);
      c_expired_long : cover (expired_a && expired_b && (open_r >= 3'd3));
    end
  end

endmodule
