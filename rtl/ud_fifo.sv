// ud_port synchronous FIFO over ud_flop_ram: DEPTH entries (any DEPTH, not
// only powers of two), ready and valid from the count register.
module ud_fifo #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 2
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_push,
    input  logic [          WIDTH-1:0] i_data,
    output logic                       o_ready,
    output logic                       o_valid,
    output logic [          WIDTH-1:0] o_data,
    input  logic                       i_pop,
    output logic [$clog2(DEPTH+1)-1:0] o_count
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam logic [PTR_W-1:0] PTR_LAST = PTR_W'(DEPTH - 1);
  localparam logic [COUNT_W-1:0] COUNT_FULL = COUNT_W'(DEPTH);

  if (DEPTH < 2 || WIDTH < 1) begin : g_bad_depth
    $fatal(
        1, "ud_fifo: DEPTH must be at least 2 and WIDTH at least 1, not %0d x %0d", DEPTH, WIDTH
    );
  end

  logic [  PTR_W-1:0] rd_ptr_r;
  logic [  PTR_W-1:0] rd_ptr_nxt;
  logic [  PTR_W-1:0] wr_ptr_r;
  logic [  PTR_W-1:0] wr_ptr_nxt;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic               push;
  logic               pop;

  // Pointers wrap at DEPTH, which need not be a power of two.
  function automatic logic [PTR_W-1:0] ptr_inc(input logic [PTR_W-1:0] ptr);
    return (ptr == PTR_LAST) ? '0 : ptr + 1'b1;
  endfunction

  // A place freed by a pop is free from the next clock, so a full FIFO's
  // ready never depends on this clock's pop. Ready and valid depend on the
  // count alone, each in its own statement, so the engine that pushes and
  // pops in the same clock sees no loop through this unit.
  assign o_ready = (count_r != COUNT_FULL);
  assign o_valid = (count_r != '0);

  always_comb begin
    push       = i_push && o_ready;
    pop        = i_pop && o_valid;
    wr_ptr_nxt = push ? ptr_inc(wr_ptr_r) : wr_ptr_r;
    rd_ptr_nxt = pop ? ptr_inc(rd_ptr_r) : rd_ptr_r;
    count_nxt  = count_r + COUNT_W'(push) - COUNT_W'(pop);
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

  ud_flop_ram #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .i_clk    (i_clk),
      .i_wr_en  (push),
      .i_wr_addr(wr_ptr_r),
      .i_wr_data(i_data),
      .i_rd_addr(rd_ptr_r),
      .o_rd_data(o_data)
  );

  assign o_count = count_r;

`ifndef SYNTHESIS
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_FULL);
  a_ptr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (32'(rd_ptr_r) < DEPTH) && (32'(wr_ptr_r) < DEPTH));
  // The pointers are count entries apart.
  a_ptr_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((32'(wr_ptr_r) + DEPTH - 32'(rd_ptr_r)) % DEPTH) == (32'(count_r) % DEPTH));
  // A pop of an empty FIFO does nothing (the block's users never make one;
  // ud_port asserts that).
  a_no_underrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_valid |=> (rd_ptr_r == $past(
      rd_ptr_r
  )) && (count_r <= COUNT_W'(1)));
  // The head of a non-empty FIFO stays put until popped.
  a_head_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid && !i_pop |=> $stable(o_data));
`endif

endmodule
