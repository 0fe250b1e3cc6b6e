// Record FIFO: takes up to SLOT_N records a clock in slot order, gives one a
// clock to the capture control; sized from the worst-case load in the spec.
module rt_rec_fifo
  import rt_pkg::*;
(
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_flush,
    input  logic [SLOT_N-1:0] i_push,
    input  rec_t [SLOT_N-1:0] i_rec,
    output logic              o_valid,
    output rec_t              o_rec,
    input  logic              i_pop,
    output logic [       2:0] o_level
);
  // BODY
endmodule
