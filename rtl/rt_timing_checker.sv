// Timing checker: compares each cycle's phase counts with the limits, raises
// the structural flags and registers the 9-bit violation code with the cycle.
module rt_timing_checker
  import rt_pkg::*;
#(
    parameter  int unsigned DATA_W = 16,
    parameter  int unsigned TCNT_W = 8,
    localparam int unsigned WCNT_W = (TCNT_W > WCNT_W_MIN) ? TCNT_W : WCNT_W_MIN
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  limits_t                  i_limits,
    input  logic        [WCNT_W-1:0] i_live_run,
    output logic                     o_timeout,
    input  logic                     i_desc_valid,
    input  cycle_desc_t              i_desc,
    output logic                     o_cyc_valid,
    output rec_t                     o_cyc_rec
);

  localparam int unsigned LANES = DATA_W / 8;

  typedef logic [TCNT_W-1:0] tcnt_t;
  typedef logic [WCNT_W-1:0] wcnt_t;

  // Limits and counts at their used widths; the package fields are wider.
  tcnt_t l_as;
  tcnt_t l_cs;
  tcnt_t l_st;
  tcnt_t l_hold;
  wcnt_t l_to;
  tcnt_t t_as;
  tcnt_t t_cs;
  tcnt_t t_st;
  tcnt_t t_hold;
  wcnt_t wait_run;
  logic [LANES-1:0][TCNT_W-1:0] lane_cnt;

  logic lane_mismatch;
  viol_t viol;
  rec_t cyc_rec_r;
  rec_t cyc_rec_nxt;
  logic cyc_valid_r;
  logic cyc_valid_nxt;

  always_comb begin
    l_as     = i_limits.l_as[TCNT_W-1:0];
    l_cs     = i_limits.l_cs[TCNT_W-1:0];
    l_st     = i_limits.l_st[TCNT_W-1:0];
    l_hold   = i_limits.l_hold[TCNT_W-1:0];
    l_to     = i_limits.l_to[WCNT_W-1:0];
    t_as     = i_desc.t_as[TCNT_W-1:0];
    t_cs     = i_desc.t_cs[TCNT_W-1:0];
    t_st     = i_desc.t_st[TCNT_W-1:0];
    t_hold   = i_desc.t_hold[TCNT_W-1:0];
    wait_run = i_desc.wait_run[WCNT_W-1:0];
    for (int lane = 0; lane < LANES; lane++) begin
      lane_cnt[lane] = i_desc.lane_cnt[lane][TCNT_W-1:0];
    end
  end

  // Live ready timeout back to the decoder: a short compare, so that the
  // decoder can close the cycle in the same sample.
  assign o_timeout = (l_to != '0) && (i_live_run > l_to);

  // Two write lanes that were both active must have been active equally long.
  always_comb begin
    lane_mismatch = 1'b0;
    for (int lane_a = 0; lane_a < LANES; lane_a++) begin
      for (int lane_b = lane_a + 1; lane_b < LANES; lane_b++) begin
        if ((lane_cnt[lane_a] != '0) && (lane_cnt[lane_b] != '0) &&
            (lane_cnt[lane_a] != lane_cnt[lane_b])) begin
          lane_mismatch = 1'b1;
        end
      end
    end
  end

  // A limit of 0 never flags: no count is below 0.
  always_comb begin
    viol                   = '0;
    viol[VB_SHORT_AS]      = (t_as < l_as);
    viol[VB_SHORT_CS]      = (t_cs < l_cs);
    viol[VB_SHORT_ST]      = (t_st < l_st);
    viol[VB_SHORT_HOLD]    = (i_desc.kind == KIND_WRITE) && !i_desc.timeout && (t_hold < l_hold);
    viol[VB_NO_CS]         = i_desc.no_cs;
    viol[VB_RW_BOTH]       = i_desc.rw_both;
    viol[VB_CS_LOST]       = i_desc.cs_lost;
    viol[VB_LANE_MISMATCH] = lane_mismatch;
    viol[VB_TIMEOUT]       = (l_to != '0) && (wait_run > l_to);
  end

  always_comb begin
    cyc_rec_nxt                  = '0;
    cyc_rec_nxt.kind             = i_desc.kind;
    cyc_rec_nxt.be[LANES-1:0]    = i_desc.be[LANES-1:0];
    cyc_rec_nxt.addr             = i_desc.addr;
    cyc_rec_nxt.data[DATA_W-1:0] = i_desc.data[DATA_W-1:0];
    cyc_rec_nxt.viol             = viol;
    cyc_valid_nxt                = i_desc_valid;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cyc_valid_r <= 1'b0;
    end else begin
      cyc_valid_r <= cyc_valid_nxt;
    end
  end

  // The record payload is qualified by o_cyc_valid: not reset.
  always_ff @(posedge i_clk) begin
    if (i_desc_valid) begin
      cyc_rec_r <= cyc_rec_nxt;
    end
  end

  assign o_cyc_valid = cyc_valid_r;
  assign o_cyc_rec   = cyc_rec_r;

  // Descriptor fields above the used widths are zero by construction, the
  // limit bits above them are ignored by definition and T_wait has no rule.
  logic unused_bits;
  assign unused_bits = ^{i_limits, i_desc};

`ifndef SYNTHESIS
  localparam logic [LANES_MAX-1:0] BE_MASK = {LANES_MAX{1'b1}} >> (LANES_MAX - LANES);
  localparam logic [DATA_W_MAX-1:0] DATA_MASK = {DATA_W_MAX{1'b1}} >> (DATA_W_MAX - DATA_W);

  // LANE_MISMATCH restated: some active lane differs from the first active one.
  function automatic logic lanes_unequal(logic [LANES-1:0][TCNT_W-1:0] cnt);
    logic found;
    logic differ;
    logic [TCNT_W-1:0] first_cnt;
    found = 1'b0;
    differ = 1'b0;
    first_cnt = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (cnt[lane] != '0) begin
        if (!found) begin
          found = 1'b1;
          first_cnt = cnt[lane];
        end else if (cnt[lane] != first_cnt) begin
          differ = 1'b1;
        end
      end
    end
    return differ;
  endfunction

  // Checker-only copies of the inputs of the previous clock.
  cycle_desc_t chk_desc_r;
  limits_t chk_limits_r;
  logic [LANES-1:0][TCNT_W-1:0] chk_lane_cnt_r;
  logic chk_desc_valid_r;
  always_ff @(posedge i_clk) begin
    chk_desc_r     <= i_desc;
    chk_limits_r   <= i_limits;
    chk_lane_cnt_r <= lane_cnt;
    if (!i_rst_n) begin
      chk_desc_valid_r <= 1'b0;
    end else begin
      chk_desc_valid_r <= i_desc_valid;
    end
  end

  // T_wait has no rule; the lane counts are checked from their used bits.
  logic unused_chk;
  assign unused_chk = ^{chk_desc_r.t_wait, chk_desc_r.lane_cnt};

  // The record follows its descriptor by exactly one clock.
  a_cyc_after_desc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_desc_valid |=> o_cyc_valid);
  a_cyc_only_after_desc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cyc_valid |-> chk_desc_valid_r);
  // A zero timeout limit never times out.
  a_timeout_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_timeout == ((i_limits.l_to[WCNT_W-1:0] != '0) && (i_live_run > i_limits.l_to[WCNT_W-1:0])));

  // Each flag against its rule, from the descriptor and limits it was built from.
  a_flag_short_as :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_cyc_valid |-> (o_cyc_rec.viol[VB_SHORT_AS] ==
                     (chk_desc_r.t_as[TCNT_W-1:0] < chk_limits_r.l_as[TCNT_W-1:0])));
  a_flag_short_cs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_cyc_valid |-> (o_cyc_rec.viol[VB_SHORT_CS] ==
                     (chk_desc_r.t_cs[TCNT_W-1:0] < chk_limits_r.l_cs[TCNT_W-1:0])));
  a_flag_short_st :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_cyc_valid |-> (o_cyc_rec.viol[VB_SHORT_ST] ==
                     (chk_desc_r.t_st[TCNT_W-1:0] < chk_limits_r.l_st[TCNT_W-1:0])));
  a_flag_short_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_cyc_valid |-> (o_cyc_rec.viol[VB_SHORT_HOLD] ==
                     ((chk_desc_r.kind == KIND_WRITE) && !chk_desc_r.timeout &&
                      (chk_desc_r.t_hold[TCNT_W-1:0] < chk_limits_r.l_hold[TCNT_W-1:0]))));
  a_flag_no_cs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_cyc_valid |-> (o_cyc_rec.viol[VB_NO_CS] == chk_desc_r.no_cs));
  a_flag_rw_both :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_cyc_valid |-> (o_cyc_rec.viol[VB_RW_BOTH] == chk_desc_r.rw_both));
  a_flag_cs_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_cyc_valid |-> (o_cyc_rec.viol[VB_CS_LOST] == chk_desc_r.cs_lost));
  a_flag_lane_mismatch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_cyc_valid |-> (o_cyc_rec.viol[VB_LANE_MISMATCH] == lanes_unequal(
      chk_lane_cnt_r
  )));
  a_flag_timeout :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_cyc_valid |-> (o_cyc_rec.viol[VB_TIMEOUT] ==
                     ((chk_limits_r.l_to[WCNT_W-1:0] != '0) &&
                      (chk_desc_r.wait_run[WCNT_W-1:0] > chk_limits_r.l_to[WCNT_W-1:0]))));

  // The payload is the descriptor's; the trigger and stamper fill the rest.
  a_rec_payload :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_cyc_valid |-> ((o_cyc_rec.kind == chk_desc_r.kind) &&
                     (o_cyc_rec.be == (chk_desc_r.be & BE_MASK)) &&
                     (o_cyc_rec.addr == chk_desc_r.addr) &&
                     (o_cyc_rec.data == (chk_desc_r.data & DATA_MASK)) &&
                     !o_cyc_rec.mark && (o_cyc_rec.delta == '0)));
`endif

endmodule
