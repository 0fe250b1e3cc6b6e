// hb_bridge posted-write buffer: the one request queue, in host order. Each
// request is held from its accept to the end of its Wishbone access.
module hb_wbuf
  import hb_pkg::*;
#(
    parameter int unsigned ENTRIES = 2
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_in_valid,
    input  hb_req_t                  i_in_req,
    output logic                     o_in_ready,
    output hb_req_t                  o_head,
    output logic    [HB_COUNT_W-1:0] o_count,
    output logic                     o_next_valid,
    input  logic                     i_pop
);

  if (ENTRIES < 1 || ENTRIES > HB_WBUF_DEPTH_MAX) begin : g_bad_entries
    $fatal(1, "hb_wbuf: ENTRIES must be 1 to 8, not %0d", ENTRIES);
  end

  localparam int unsigned PTR_W = (ENTRIES > 1) ? $clog2(ENTRIES) : 1;
  localparam logic [PTR_W-1:0] PTR_LAST = PTR_W'(ENTRIES - 1);
  localparam logic [HB_COUNT_W-1:0] COUNT_FULL = HB_COUNT_W'(ENTRIES);

  // Entries are data, not reset: one is read only while it is counted.
  hb_req_t                  entry_r    [ENTRIES];
  logic    [     PTR_W-1:0] rd_ptr_r;
  logic    [     PTR_W-1:0] rd_ptr_nxt;
  logic    [     PTR_W-1:0] wr_ptr_r;
  logic    [     PTR_W-1:0] wr_ptr_nxt;
  logic    [HB_COUNT_W-1:0] count_r;
  logic    [HB_COUNT_W-1:0] count_nxt;
  logic                     push;

  // Pointers wrap at ENTRIES, which need not be a power of two.
  function automatic logic [PTR_W-1:0] ptr_inc(input logic [PTR_W-1:0] ptr);
    return (ptr == PTR_LAST) ? '0 : ptr + 1'b1;
  endfunction

  // An entry freed by a pop is free from the next clock: the Wishbone answer
  // then never reaches the entries' write enables. Ready depends on the
  // count alone, in its own statement, so the request path sees no loop.
  assign o_in_ready = (count_r != COUNT_FULL);

  always_comb begin
    push       = i_in_valid && o_in_ready;
    wr_ptr_nxt = push ? ptr_inc(wr_ptr_r) : wr_ptr_r;
    rd_ptr_nxt = i_pop ? ptr_inc(rd_ptr_r) : rd_ptr_r;
    count_nxt  = count_r + HB_COUNT_W'(push) - HB_COUNT_W'(i_pop);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_ptr_r <= '0;
      wr_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      rd_ptr_r <= rd_ptr_nxt;
      wr_ptr_r <= wr_ptr_nxt;
      count_r  <= count_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) entry_r[wr_ptr_r] <= i_in_req;
  end

  assign o_head       = entry_r[rd_ptr_r];
  assign o_count      = count_r;
  assign o_next_valid = (count_nxt != '0);

`ifndef SYNTHESIS
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_FULL);
  a_ptr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (32'(rd_ptr_r) < ENTRIES) && (32'(wr_ptr_r) < ENTRIES));
  // Never popped when empty, never pushed over an entry still held.
  a_no_underrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> (count_r != '0));
  a_no_overrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> (count_r != COUNT_FULL));
  // The pointers are count entries apart.
  a_ptr_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((32'(wr_ptr_r) + ENTRIES - 32'(rd_ptr_r)) % ENTRIES) == (32'(count_r) % ENTRIES));
  // The head of a non-empty queue stays put until popped.
  a_head_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (count_r != '0) && !i_pop |=> $stable(
      o_head
  ));
`endif

endmodule
