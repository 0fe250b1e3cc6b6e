// ud_port flop storage: DEPTH x WIDTH, one write and one read port, read
// combinational from the flops; the FIFOs' storage and the write buffer.
module ud_flop_ram #(
    parameter  int unsigned WIDTH  = 8,
    parameter  int unsigned DEPTH  = 2,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_wr_en,
    input  logic [ADDR_W-1:0] i_wr_addr,
    input  logic [ WIDTH-1:0] i_wr_data,
    input  logic [ADDR_W-1:0] i_rd_addr,
    output logic [ WIDTH-1:0] o_rd_data
);

  if (WIDTH < 1 || DEPTH < 1) begin : g_bad_size
    $fatal(1, "ud_flop_ram: WIDTH and DEPTH must be at least 1, not %0d x %0d", DEPTH, WIDTH);
  end

  // Data only, never reset: a word is read only after it has been written.
  logic [WIDTH-1:0] mem_r[DEPTH];

  always_ff @(posedge i_clk) begin
    if (i_wr_en) mem_r[i_wr_addr] <= i_wr_data;
  end

  // An address past DEPTH (DEPTH not a power of two) reads zero.
  always_comb begin
    o_rd_data = '0;
    if (32'(i_rd_addr) < DEPTH) o_rd_data = mem_r[i_rd_addr];
  end

endmodule
