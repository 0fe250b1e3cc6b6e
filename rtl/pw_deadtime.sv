// pw_pwm dead-time generator of one phase: each side turns on its dead time
// after the effective demand enters its level and off at once when it leaves.
module pw_deadtime
  import pw_pkg::*;
#(
    parameter int unsigned DT_W = 10
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  pw_dem_e            i_dem,
    input  logic               i_en,
    input  logic    [DT_W-1:0] i_dt_rise,
    input  logic    [DT_W-1:0] i_dt_fall,
    output logic               o_on_h_nxt,
    output logic               o_on_l_nxt
);

  if (DT_W < PW_DT_W_MIN || DT_W > PW_DT_W_MAX) begin : g_bad_dt_w
    $fatal(1, "pw_deadtime: DT_W must be 10 to 16, not %0d", DT_W);
  end

  // The effective demand of the last clock: a change starts a new run.
  pw_dem_e            dem_prev_r;
  pw_dem_e            dem_prev_nxt;
  // Clocks still to wait in the current run; 1 or 0 means the side may
  // conduct in the next clock.
  logic    [DT_W-1:0] wait_r;
  logic    [DT_W-1:0] wait_nxt;

  pw_dem_e            dem_eff;
  logic               new_run;
  logic    [DT_W-1:0] delay;
  logic               side_ready;

  always_comb begin
    // Disabled or killed, the demand is off: leaving a level is immediate and
    // the enable that follows starts a fresh run with its full dead time.
    dem_eff      = i_en ? i_dem : DEM_OFF;
    new_run      = (dem_eff != dem_prev_r);
    delay        = (dem_eff == DEM_HIGH) ? i_dt_rise : (dem_eff == DEM_LOW) ? i_dt_fall : '0;
    side_ready   = new_run ? (delay == '0) : (wait_r[DT_W-1:1] == '0);
    wait_nxt     = new_run ? delay : ((wait_r != '0) ? wait_r - 1'b1 : '0);
    dem_prev_nxt = dem_eff;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dem_prev_r <= DEM_OFF;
      wait_r     <= '0;
    end else begin
      dem_prev_r <= dem_prev_nxt;
      wait_r     <= wait_nxt;
    end
  end

  // The enable is the last term, so that a kill reaches the output flops
  // through one gate whatever the run state.
  assign o_on_h_nxt = (dem_eff == DEM_HIGH) && side_ready && i_en;
  assign o_on_l_nxt = (dem_eff == DEM_LOW) && side_ready && i_en;

`ifndef SYNTHESIS
  // Observers of the run: its age (clocks since its first clock, saturating
  // at the largest delay, which keeps every comparison with a delay exact)
  // and the delay taken at its first clock.
  localparam int unsigned AGE_W = DT_W;
  localparam logic [AGE_W-1:0] AGE_MAX = '1;

  logic [AGE_W-1:0] age_r;
  logic [AGE_W-1:0] age_now;
  logic [ DT_W-1:0] run_delay_r;
  logic [ DT_W-1:0] run_delay_now;
  logic             on_h_r;
  logic             on_l_r;
  // Clocks since each side was last on, saturating.
  logic [AGE_W-1:0] off_h_age_r;
  logic [AGE_W-1:0] off_l_age_r;

  assign age_now       = new_run ? '0 : age_r;
  assign run_delay_now = new_run ? delay : run_delay_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      age_r       <= '0;
      run_delay_r <= '0;
      on_h_r      <= 1'b0;
      on_l_r      <= 1'b0;
      off_h_age_r <= AGE_MAX;
      off_l_age_r <= AGE_MAX;
    end else begin
      age_r       <= (age_now == AGE_MAX) ? AGE_MAX : age_now + 1'b1;
      run_delay_r <= run_delay_now;
      on_h_r      <= o_on_h_nxt;
      on_l_r      <= o_on_l_nxt;
      off_h_age_r <= o_on_h_nxt ? '0 : ((off_h_age_r == AGE_MAX) ? AGE_MAX : off_h_age_r + 1'b1);
      off_l_age_r <= o_on_l_nxt ? '0 : ((off_l_age_r == AGE_MAX) ? AGE_MAX : off_l_age_r + 1'b1);
    end
  end

  a_demand_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_dem != pw_dem_e'(2'd3));
  // No overlap: the two sides never conduct together.
  a_no_overlap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_on_h_nxt && o_on_l_nxt));
  // Exact rule: a side is on in the next clock if and only if the run of its
  // level has lasted its delay.
  a_on_h_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_on_h_nxt == ((dem_eff == DEM_HIGH) && (32'(age_now) >= 32'(run_delay_now))));
  a_on_l_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_on_l_nxt == ((dem_eff == DEM_LOW) && (32'(age_now) >= 32'(run_delay_now))));
  // Dead-time spacing: a turn-on follows at least its delay of clocks with
  // the other side off (off_*_age_r counts the clocks since it was on).
  a_spacing_h :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_on_h_nxt && !on_h_r |-> (32'(off_l_age_r) >= 32'(run_delay_now)));
  a_spacing_l :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_on_l_nxt && !on_l_r |-> (32'(off_h_age_r) >= 32'(run_delay_now)));
  a_off_when_disabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_en |-> !(o_on_h_nxt || o_on_l_nxt));
`endif

endmodule
