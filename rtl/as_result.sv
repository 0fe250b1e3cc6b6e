// as_adc_seq result and limit unit: bit selection, window compare, the
// working result set, the CPU-visible set latched at each sequence end, the
// per-entry limit flags and o_limit. Three register stages for 50 MHz.
module as_result
  import as_pkg::*;
#(
    parameter int unsigned SEQ_N = 8
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic                                 i_res_valid,
    input  logic [  AS_IDX_W-1:0]                i_res_entry,
    input  logic [ AS_WORD_W-1:0]                i_rx_data,
    input  logic [AS_SHIFT_W-1:0]                i_shift,
    input  logic [AS_WIDTH_W-1:0]                i_width_m1,
    input  logic [     SEQ_N-1:0][AS_WORD_W-1:0] i_win,
    input  logic                                 i_seq_end,
    input  logic [  AS_IDX_W-1:0]                i_len_m1,
    input  logic [     SEQ_N-1:0]                i_limit_clr,
    output logic                                 o_busy,
    output logic [     SEQ_N-1:0][ AS_RES_W-1:0] o_result,
    output logic [     SEQ_N-1:0]                o_limit_flags,
    output logic                                 o_limit
);

  localparam logic [AS_RES_W-1:0] ALL_ONES = '1;

  // Stage A: the selected bits. Stage B: the value and its compares.
  // Valid bits reset; payloads are data.
  logic                              a_valid_r;
  logic [AS_IDX_W-1:0]               a_entry_r;
  logic [AS_RES_W-1:0]               a_value_r;
  logic [AS_RES_W-1:0]               a_value_nxt;
  logic                              b_valid_r;
  logic [AS_IDX_W-1:0]               b_entry_r;
  logic [AS_RES_W-1:0]               b_value_r;
  logic                              b_out_r;
  logic                              b_out_nxt;
  // Working set: written as frames finish, read only by the copy of a
  // sequence end, which follows a sequence that wrote every copied entry.
  logic [   SEQ_N-1:0][AS_RES_W-1:0] work_r;
  logic [   SEQ_N-1:0][AS_RES_W-1:0] work_nxt;
  logic [   SEQ_N-1:0][AS_RES_W-1:0] vis_r;
  logic [   SEQ_N-1:0][AS_RES_W-1:0] vis_nxt;
  logic [   SEQ_N-1:0]               flags_r;
  logic [   SEQ_N-1:0]               flags_nxt;
  logic                              limit_r;
  logic                              limit_nxt;

  logic [AS_RES_W-1:0]               shifted;
  logic [AS_RES_W-1:0]               width_mask;
  logic [AS_RES_W-1:0]               win_lo;
  logic [AS_RES_W-1:0]               win_hi;
  logic [   SEQ_N-1:0]               out_set;

  always_comb begin
    shifted     = AS_RES_W'(i_rx_data >> i_shift);
    width_mask  = ALL_ONES >> (AS_WIDTH_W'(AS_RES_W - 1) - i_width_m1);
    a_value_nxt = shifted & width_mask;

    win_lo      = i_win[a_entry_r][AS_RES_W-1:0];
    win_hi      = i_win[a_entry_r][AS_WINDOW_HI_LSB+:AS_RES_W];
    b_out_nxt   = (a_value_r < win_lo) || (a_value_r > win_hi);

    work_nxt    = work_r;
    out_set     = '0;
    for (int k = 0; k < SEQ_N; k++) begin
      if (b_valid_r && (b_entry_r == AS_IDX_W'(k))) begin
        work_nxt[k] = b_value_r;
        out_set[k]  = b_out_r;
      end
    end
    // A clear takes effect first, so a result of the clear clock is kept.
    flags_nxt = (flags_r & ~i_limit_clr) | out_set;
    limit_nxt = |flags_nxt;

    vis_nxt   = vis_r;
    if (i_seq_end) begin
      for (int k = 0; k < SEQ_N; k++) begin
        if (AS_IDX_W'(k) <= i_len_m1) vis_nxt[k] = work_r[k];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_valid_r <= 1'b0;
      b_valid_r <= 1'b0;
      vis_r     <= '0;
      flags_r   <= '0;
      limit_r   <= 1'b0;
    end else begin
      a_valid_r <= i_res_valid;
      b_valid_r <= a_valid_r;
      vis_r     <= vis_nxt;
      flags_r   <= flags_nxt;
      limit_r   <= limit_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    a_entry_r <= i_res_entry;
    a_value_r <= a_value_nxt;
    b_entry_r <= a_entry_r;
    b_value_r <= a_value_r;
    b_out_r   <= b_out_nxt;
    work_r    <= work_nxt;
  end

  assign o_busy        = a_valid_r || b_valid_r;
  assign o_result      = vis_r;
  assign o_limit_flags = flags_r;
  assign o_limit       = limit_r;

`ifndef SYNTHESIS
  // The CPU-visible set changes only at a sequence end.
  a_visible_at_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $changed(
      o_result
  ) |-> $past(
      i_seq_end
  ));
  // A sequence end never meets a result still in the path.
  a_end_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_seq_end |-> !o_busy && !i_res_valid);
  a_limit_or :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_limit == (|o_limit_flags));
  // Limit flags are sticky: only a clear lowers one.
  a_flags_sticky :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 1'b1 |=> ((~o_limit_flags & $past(
      o_limit_flags & ~i_limit_clr
  )) == '0));
  // A flag rises only with an out-of-window result of its entry.
  a_flags_by_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 1'b1 |=> ((o_limit_flags & ~$past(
      o_limit_flags
  ) & ~$past(
      out_set
  )) == '0));
  a_entry_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_res_valid |-> (32'(i_res_entry) < SEQ_N));
`endif

endmodule
