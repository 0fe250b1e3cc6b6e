// Capture buffer: DEPTH x WIDTH flops, one write port and one asynchronous
// read port. Data is not reset; readers qualify it with the records held.
module rt_flop_ram #(
    parameter  int unsigned WIDTH = 51,
    parameter  int unsigned DEPTH = 64,
    localparam int unsigned PTR_W = $clog2(DEPTH)
) (
    input  logic             i_clk,
    input  logic             i_we,
    input  logic [PTR_W-1:0] i_waddr,
    input  logic [WIDTH-1:0] i_wdata,
    input  logic [PTR_W-1:0] i_raddr,
    output logic [WIDTH-1:0] o_rdata
);
  // BODY
endmodule
