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

  // Every address of the PTR_W-bit ports must name a slot.
  if (DEPTH != (1 << PTR_W)) begin : g_bad_depth
    $fatal(1, "rt_flop_ram: DEPTH must be a power of two, not %0d", DEPTH);
  end

  // Storage holds payload only, so it has no reset: a slot is meaningful
  // only once the capture control counts it as held.
  logic [WIDTH-1:0] mem_r  [DEPTH];
  logic [WIDTH-1:0] mem_nxt[DEPTH];

  always_comb begin
    mem_nxt = mem_r;
    if (i_we) begin
      mem_nxt[i_waddr] = i_wdata;
    end
  end

  always_ff @(posedge i_clk) begin
    mem_r <= mem_nxt;
  end

  // A plain DEPTH:1 mux; the Wishbone slave registers the readout.
  assign o_rdata = mem_r[i_raddr];

`ifndef SYNTHESIS
  // No reset reaches this wrapper, so the check runs on every clock; it
  // bites in four-state simulators, where an unknown address would corrupt
  // an unknown slot.
  a_waddr_known :
  assert property (@(posedge i_clk) i_we |-> !$isunknown(i_waddr));
`endif

endmodule
