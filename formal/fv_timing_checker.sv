// Formal wrapper of rt_timing_checker (doc/spec.rst, Timing checker): each of
// the nine violation bits is raised iff its rule holds, computed here from the
// registered descriptor and limits, and the live timeout follows its rule.
module fv_timing_checker
  import rt_pkg::*;
#(
    parameter  int unsigned DATA_W = 32,
    parameter  int unsigned TCNT_W = 4,
    localparam int unsigned LANES  = DATA_W / 8,
    localparam int unsigned WCNT_W = (TCNT_W > WCNT_W_MIN) ? TCNT_W : WCNT_W_MIN
) (
    input logic                     i_clk,
    input logic                     i_rst_n,
    input limits_t                  i_limits,
    input logic        [WCNT_W-1:0] i_live_run,
    input logic                     i_desc_valid,
    input cycle_desc_t              i_desc
);

  localparam logic [CNT_W_MAX-1:0] TCNT_MASK = {CNT_W_MAX{1'b1}} >> (CNT_W_MAX - TCNT_W);
  localparam logic [CNT_W_MAX-1:0] WCNT_MASK = {CNT_W_MAX{1'b1}} >> (CNT_W_MAX - WCNT_W);
  localparam logic [LANES_MAX-1:0] BE_MASK = {LANES_MAX{1'b1}} >> (LANES_MAX - LANES);
  localparam logic [DATA_W_MAX-1:0] DATA_MASK = {DATA_W_MAX{1'b1}} >> (DATA_W_MAX - DATA_W);

  logic timeout;
  logic cyc_valid;
  rec_t cyc_rec;

  rt_timing_checker #(
      .DATA_W(DATA_W),
      .TCNT_W(TCNT_W)
  ) u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_limits    (i_limits),
      .i_live_run  (i_live_run),
      .o_timeout   (timeout),
      .i_desc_valid(i_desc_valid),
      .i_desc      (i_desc),
      .o_cyc_valid (cyc_valid),
      .o_cyc_rec   (cyc_rec)
  );

  // Formal-only initial values: every trace starts with a reset clock, and
  // prev_run_r is i_rst_n of the previous clock.
  logic first_clk_r = 1'b1;
  logic prev_run_r = 1'b0;
  always_ff @(posedge i_clk) begin
    first_clk_r <= 1'b0;
    prev_run_r  <= i_rst_n;
  end

  // The structs are laid out at the widest parameters and a narrower build
  // zero-extends every field (rt_pkg): the decoder and the register file
  // leave the bits above the used widths at zero.
  always_comb begin
    if (first_clk_r) begin
      assume (!i_rst_n);
    end
    assume ((i_limits.l_as & ~TCNT_MASK) == '0);
    assume ((i_limits.l_cs & ~TCNT_MASK) == '0);
    assume ((i_limits.l_st & ~TCNT_MASK) == '0);
    assume ((i_limits.l_hold & ~TCNT_MASK) == '0);
    assume ((i_limits.l_to & ~WCNT_MASK) == '0);
    assume ((i_desc.be & ~BE_MASK) == '0);
    assume ((i_desc.data & ~DATA_MASK) == '0);
    assume ((i_desc.t_as & ~TCNT_MASK) == '0);
    assume ((i_desc.t_cs & ~TCNT_MASK) == '0);
    assume ((i_desc.t_st & ~TCNT_MASK) == '0);
    assume ((i_desc.t_hold & ~TCNT_MASK) == '0);
    assume ((i_desc.t_wait & ~WCNT_MASK) == '0);
    assume ((i_desc.wait_run & ~WCNT_MASK) == '0);
    for (int lane = 0; lane < LANES_MAX; lane++) begin
      if (lane < LANES) begin
        assume ((i_desc.lane_cnt[lane] & ~TCNT_MASK) == '0);
      end else begin
        assume (i_desc.lane_cnt[lane] == '0);
      end
    end
  end

  // The descriptor and limits of the previous clock, for the record of this one.
  logic        prev_desc_valid_r;
  cycle_desc_t prev_desc_r;
  limits_t     prev_limits_r;
  always_ff @(posedge i_clk) begin
    prev_desc_valid_r <= i_desc_valid;
    prev_desc_r       <= i_desc;
    prev_limits_r     <= i_limits;
  end

  // The rules of the spec table, on the full (zero-extended) fields.
  logic  [CNT_W_MAX-1:0] lane_min;
  logic  [CNT_W_MAX-1:0] lane_max;
  logic                  lane_any;
  viol_t                 rule;
  always_comb begin
    lane_any = 1'b0;
    lane_min = '1;
    lane_max = '0;
    for (int lane = 0; lane < LANES_MAX; lane++) begin
      if (prev_desc_r.lane_cnt[lane] != '0) begin
        lane_any = 1'b1;
        if (prev_desc_r.lane_cnt[lane] < lane_min) begin
          lane_min = prev_desc_r.lane_cnt[lane];
        end
        if (prev_desc_r.lane_cnt[lane] > lane_max) begin
          lane_max = prev_desc_r.lane_cnt[lane];
        end
      end
    end
    rule = '0;
    rule[VB_SHORT_AS] = prev_desc_r.t_as < prev_limits_r.l_as;
    rule[VB_SHORT_CS] = prev_desc_r.t_cs < prev_limits_r.l_cs;
    rule[VB_SHORT_ST] = prev_desc_r.t_st < prev_limits_r.l_st;
    rule[VB_SHORT_HOLD] = (prev_desc_r.kind == KIND_WRITE) && !prev_desc_r.timeout &&
        (prev_desc_r.t_hold < prev_limits_r.l_hold);
    rule[VB_NO_CS] = prev_desc_r.no_cs;
    rule[VB_RW_BOTH] = prev_desc_r.rw_both;
    rule[VB_CS_LOST] = prev_desc_r.cs_lost;
    // Two nonzero lane counts differ iff the nonzero counts are not all equal.
    rule[VB_LANE_MISMATCH] = lane_any && (lane_min != lane_max);
    rule[VB_TIMEOUT] = (prev_limits_r.l_to != '0) && (prev_desc_r.wait_run > prev_limits_r.l_to);
  end

  // T_wait has no rule.
  logic unused_t_wait;
  assign unused_t_wait = ^prev_desc_r.t_wait;

  logic live_rule;
  assign live_rule = (i_limits.l_to != '0) && (CNT_W_MAX'(i_live_run) > i_limits.l_to);

  always_comb begin
    if (!first_clk_r) begin
      a_chk_timeout_live : assert (timeout == live_rule);
      a_chk_cyc_valid : assert (cyc_valid == (prev_run_r && prev_desc_valid_r));
    end
  end

  for (genvar bit_idx = 0; bit_idx < VIOL_W; bit_idx++) begin : g_flag
    always_comb begin
      if (!first_clk_r && cyc_valid) begin
        a_chk_flag : assert (cyc_rec.viol[bit_idx] == rule[bit_idx]);
      end
    end
  end

  // The payload is the descriptor's; mark and delta are filled later.
  always_comb begin
    if (!first_clk_r && cyc_valid) begin
      a_chk_payload :
      assert ((cyc_rec.kind == prev_desc_r.kind) && (cyc_rec.be == prev_desc_r.be) &&
                           (cyc_rec.addr == prev_desc_r.addr) &&
                           (cyc_rec.data == prev_desc_r.data) && !cyc_rec.mark &&
                           (cyc_rec.delta == '0));
    end
  end

  // Reachability, for the cover task: every flag raised and cleared.
  for (genvar bit_idx = 0; bit_idx < VIOL_W; bit_idx++) begin : g_cover
    always_comb begin
      if (!first_clk_r && cyc_valid) begin
        c_flag_set : cover (cyc_rec.viol[bit_idx] && (cyc_rec.viol != '1));
        c_flag_clear : cover (!cyc_rec.viol[bit_idx] && (cyc_rec.viol != '0));
      end
    end
  end

  always_comb begin
    if (!first_clk_r && cyc_valid) begin
      c_lanes_equal :
      cover (lane_any && (lane_min == lane_max) && (prev_desc_r.lane_cnt[0] == '0) &&
                             (prev_desc_r.lane_cnt[LANES-1] != '0) && (LANES > 2));
      c_timeout_at_limit :
      cover ((prev_limits_r.l_to != '0) && (prev_desc_r.wait_run == prev_limits_r.l_to));
    end
    if (!first_clk_r) begin
      c_live_timeout : cover (timeout && (CNT_W_MAX'(i_live_run) == i_limits.l_to + 1'b1));
    end
  end

endmodule
