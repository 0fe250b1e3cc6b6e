// Two-flop synchronizer for one asynchronous input bit, shared by the drive
// blocks (UART rx, comparator inputs, SPI MISO): every crossing sits behind it.
module cm_sync_2ff #(
    parameter logic RESET_VAL = 1'b0
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_d,
    output logic o_q
);

  // The first flop may go metastable; the second gives it a full clock period
  // to resolve. Keep both flops adjacent and free of logic between them.
  logic meta_r;
  logic sync_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      meta_r <= RESET_VAL;
      sync_r <= RESET_VAL;
    end else begin
      meta_r <= i_d;
      sync_r <= meta_r;
    end
  end

  assign o_q = sync_r;

`ifndef SYNTHESIS
  // Reset sets both stages: the output shows RESET_VAL in the clock after a
  // reset clock. Checked through reset, so no disable iff here.
  a_reset_val :
  assert property (@(posedge i_clk) !i_rst_n |=> (o_q == RESET_VAL));
  // Two clocks of latency, no more and no less, once out of reset.
  a_two_clocks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $past(
      i_rst_n, 2
  ) |-> (o_q == $past(
      i_d, 2
  )));
`endif

endmodule
