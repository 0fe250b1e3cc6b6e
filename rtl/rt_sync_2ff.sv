// Two-flop synchronizer for one asynchronous input bit; the only
// synchronizer in the block, kept behind this wrapper.
module rt_sync_2ff #(
    parameter logic RESET_VAL = 1'b0
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_d,
    output logic o_q
);
  // BODY
endmodule
