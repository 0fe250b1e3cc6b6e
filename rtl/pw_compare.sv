// pw_pwm compare of one phase: the reference from counter, direction and
// compare, with the phase's force, registered as the demand of the phase.
module pw_compare
  import pw_pkg::*;
#(
    parameter int unsigned CNT_W = 16
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic      [CNT_W-1:0] i_cnt,
    input  logic                  i_dir,
    input  logic                  i_mode_updown,
    input  logic      [  CNT_W:0] i_cmp,
    input  pw_force_e             i_force,
    output pw_dem_e               o_dem
);

  if (CNT_W < PW_CNT_W_MIN || CNT_W > PW_CNT_W_MAX) begin : g_bad_cnt_w
    $fatal(1, "pw_compare: CNT_W must be 8 to 16, not %0d", CNT_W);
  end

  pw_dem_e dem_r;
  pw_dem_e dem_nxt;
  logic    ref_high;

  always_comb begin
    // Counting down in up-down mode the value equal to the compare is high
    // too, so the high time is exactly twice the compare, centred on zero; a
    // compare of 0 is never high, even at a counter loaded as 0 counting down.
    if (i_mode_updown && i_dir) ref_high = ({1'b0, i_cnt} <= i_cmp) && (i_cmp != '0);
    else ref_high = ({1'b0, i_cnt} < i_cmp);
    unique case (i_force)
      FORCE_OFF: dem_nxt = DEM_OFF;
      FORCE_HIGH: dem_nxt = DEM_HIGH;
      FORCE_LOW: dem_nxt = DEM_LOW;
      FORCE_NORMAL: dem_nxt = ref_high ? DEM_HIGH : DEM_LOW;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) dem_r <= DEM_OFF;
    else dem_r <= dem_nxt;
  end

  assign o_dem = dem_r;

`ifndef SYNTHESIS
  a_dem_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dem != pw_dem_e'(2'd3));
  // 0 % and 100 % compares give a constant demand whatever the counter does.
  a_zero_duty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_force == FORCE_NORMAL) && (i_cmp == '0) |=> (o_dem == DEM_LOW));
  a_full_duty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_force == FORCE_NORMAL) && (i_cmp > {1'b0, i_cnt}) |=> (o_dem == DEM_HIGH));
`endif

endmodule
