// Stamper: gives each record its delta, the clocks since the previous
// record's stamping clock, and adds the TS_WRAP marker on overflow.
module rt_stamper
  import rt_pkg::*;
#(
    parameter int unsigned TS_W = 16
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_arm,
    input  logic              i_capturing,
    input  logic [ SRC_N-1:0] i_valid,
    input  rec_t [ SRC_N-1:0] i_rec,
    output logic [SLOT_N-1:0] o_valid,
    output rec_t [SLOT_N-1:0] o_rec
);
  // BODY
endmodule
