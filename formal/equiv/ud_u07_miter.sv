// Miter of mutant u07 of the ud_port mutant table (ud_rx: the output entry
// kind reset to BYTE in every clock with no entry, instead of held): the
// unmutated ud_rx and the mutant ud_rx_mut (written by equiv.sh from the
// table row) side by side, on the same i_rx, i_ready and i_rst_n, from the
// same initial state (the first clock is a reset; every register of the
// two copies, reset or not, starts equal). Asserted: the two give the same
// o_valid in every clock, and the same o_entry (ovr, kind, data) in every
// clock with o_valid high. The other a_* assertions are the invariants that
// make the proof inductive: every register but out_kind_r equal, and
// out_kind_r equal whenever an entry is offered.
// Run (from the repository root): bash formal/equiv/equiv.sh tests/cases/ud_mutants.tsv u07
module ud_u07_miter
  import ud_pkg::*;
#(
    parameter int unsigned CLK_DIV  = 16,
    parameter int unsigned GAP_BITS = 2
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_rx,
    input logic i_ready
);
  logic      valid_a;
  logic      valid_b;
  ud_entry_t entry_a;
  ud_entry_t entry_b;

  ud_rx #(
      .CLK_DIV (CLK_DIV),
      .GAP_BITS(GAP_BITS)
  ) u_a (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_rx   (i_rx),
      .o_valid(valid_a),
      .o_entry(entry_a),
      .i_ready(i_ready)
  );

  ud_rx_mut #(
      .CLK_DIV (CLK_DIV),
      .GAP_BITS(GAP_BITS)
  ) u_b (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_rx   (i_rx),
      .o_valid(valid_b),
      .o_entry(entry_b),
      .i_ready(i_ready)
  );

  logic init_r = 1'b1;
  always_ff @(posedge i_clk) init_r <= 1'b0;

  logic same_ctrl;
  always_comb begin
    same_ctrl = (u_a.state_r == u_b.state_r) && (u_a.cnt_r == u_b.cnt_r) &&
        (u_a.bit_r == u_b.bit_r) && (u_a.gap_r == u_b.gap_r) &&
        (u_a.gap_armed_r == u_b.gap_armed_r) && (u_a.ovr_r == u_b.ovr_r) &&
        (u_a.out_valid_r == u_b.out_valid_r) && (u_a.shift_r == u_b.shift_r) &&
        (u_a.out_data_r == u_b.out_data_r) && (u_a.u_sync.meta_r == u_b.u_sync.meta_r) &&
        (u_a.u_sync.sync_r == u_b.u_sync.sync_r);
    if (init_r) begin
      assume (!i_rst_n);
      assume (same_ctrl && (u_a.out_kind_r == u_b.out_kind_r));
    end
    // The outputs of the specification's entry interface.
    a_valid : assert (valid_a == valid_b);
    if (valid_a) a_entry : assert (entry_a == entry_b);
    // Inductive invariants.
    a_same : assert (same_ctrl);
    if (u_a.out_valid_r) a_kind : assert (u_a.out_kind_r == u_b.out_kind_r);
  end

  // Not vacuous: the two copies' kinds do differ (in a clock with no
  // entry), and a frame's data bits are reached.
  always_ff @(posedge i_clk) begin
    if (i_rst_n && !init_r) begin
      c_kind_differs : cover (u_a.out_kind_r != u_b.out_kind_r);
      c_data : cover (u_a.state_r == RX_DATA);
    end
  end

endmodule
