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

  localparam int unsigned IDX_W = $clog2(REC_FIFO_DEPTH);
  localparam int unsigned LEVEL_W = 3;
  localparam logic [LEVEL_W-1:0] LEVEL_FULL = LEVEL_W'(REC_FIFO_DEPTH);

  // Pointers wrap by truncation and the level port must hold a full FIFO.
  if (REC_FIFO_DEPTH != (1 << IDX_W) || REC_FIFO_DEPTH >= (1 << LEVEL_W)) begin : g_bad_depth
    $fatal(
        1, "rt_rec_fifo: REC_FIFO_DEPTH must be a power of two below 8, not %0d", REC_FIFO_DEPTH
    );
  end

  // Payload storage, not reset: an entry is only read while it is counted.
  rec_t               entry_r    [REC_FIFO_DEPTH];
  rec_t               entry_nxt  [REC_FIFO_DEPTH];
  logic [  IDX_W-1:0] head_r;
  logic [  IDX_W-1:0] head_nxt;
  logic [  IDX_W-1:0] tail_r;
  logic [  IDX_W-1:0] tail_nxt;
  logic [LEVEL_W-1:0] level_r;
  logic [LEVEL_W-1:0] level_nxt;

  logic               pop_taken;
  logic [LEVEL_W-1:0] space;
  logic [ SLOT_N-1:0] push_taken;
  logic [LEVEL_W-1:0] push_count;
  logic [  IDX_W-1:0] push_idx   [        SLOT_N];

  assign o_valid = (level_r != '0);
  assign o_rec = entry_r[head_r];
  assign o_level = level_r;

  assign pop_taken = i_pop && o_valid;
  // The entry popped this clock can be rewritten at the same edge.
  assign space = LEVEL_FULL - level_r + LEVEL_W'(pop_taken);

  // Valid slots are packed into consecutive entries: a slot lands after the
  // valid slots before it. Pushes beyond the free space are dropped, which
  // the overflow assertion reports; the load bound in the spec rules it out.
  always_comb begin
    push_count = '0;
    for (int unsigned slot = 0; slot < SLOT_N; slot++) begin
      push_idx[slot] = tail_r + push_count[IDX_W-1:0];
      push_taken[slot] = i_push[slot] && !i_flush && (push_count < space);
      push_count = push_count + LEVEL_W'(push_taken[slot]);
    end
  end

  always_comb begin
    entry_nxt = entry_r;
    for (int unsigned slot = 0; slot < SLOT_N; slot++) begin
      if (push_taken[slot]) begin
        entry_nxt[push_idx[slot]] = i_rec[slot];
      end
    end
  end

  always_comb begin
    if (i_flush) begin
      head_nxt  = '0;
      tail_nxt  = '0;
      level_nxt = '0;
    end else begin
      head_nxt  = head_r + IDX_W'(pop_taken);
      tail_nxt  = tail_r + push_count[IDX_W-1:0];
      level_nxt = level_r + push_count - LEVEL_W'(pop_taken);
    end
  end

  always_ff @(posedge i_clk) begin
    entry_r <= entry_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r  <= '0;
      tail_r  <= '0;
      level_r <= '0;
    end else begin
      head_r  <= head_nxt;
      tail_r  <= tail_nxt;
      level_r <= level_nxt;
    end
  end

`ifndef SYNTHESIS
  logic [LEVEL_W:0] demand;
  assign demand = {1'b0, level_r} + (LEVEL_W + 1)'($countones(i_push)) - (LEVEL_W + 1)'(pop_taken);

  // Every record offered is kept: level + pushes - pop never exceeds the depth.
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_flush |-> (demand <= (LEVEL_W + 1)'(REC_FIFO_DEPTH)));
  // The consumer only pops a record that is there.
  a_no_pop_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_valid);
  a_level_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) level_r <= LEVEL_FULL);
  // Head, tail and level stay consistent.
  a_ptr_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tail_r == head_r + level_r[IDX_W-1:0]);
`endif

endmodule
