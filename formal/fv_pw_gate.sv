// Formal wrapper of the gate path of pw_pwm (pw_pwm specification,
// Verification, properties 1, 2 and 4): three dead-time generators and the
// output stage with any demands, dead times changing at any clock, kills,
// enable and polarity writes. The wrapper's own run tracking is the rule of
// the specification (Dead-time generator); CHECK 0 gives its cover points.
module fv_pw_gate
  import pw_pkg::*;
#(
    parameter int unsigned DT_W  = 10,
    parameter bit          CHECK = 1'b1
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic [          1:0] i_dem_u,
    input logic [          1:0] i_dem_v,
    input logic [          1:0] i_dem_w,
    input logic [     DT_W-1:0] i_dt_rise,
    input logic [     DT_W-1:0] i_dt_fall,
    input logic                 i_kill,
    input logic                 i_en_wr,
    input logic                 i_en_wdata,
    input logic                 i_pol_wr,
    input logic [PW_PHASES-1:0] i_pol_h,
    input logic [PW_PHASES-1:0] i_pol_l
);
  localparam int unsigned AGE_W = DT_W + 1;
  localparam logic [AGE_W-1:0] AGE_MAX = '1;
  // Demand encodings as the specification gives them (Unit interfaces).
  localparam logic [1:0] D_OFF = 2'd0;
  localparam logic [1:0] D_HIGH = 2'd1;
  localparam logic [1:0] D_LOW = 2'd2;

  logic [PW_PHASES-1:0][1:0] dem;
  logic [PW_PHASES-1:0]      on_h_nxt;
  logic [PW_PHASES-1:0]      on_l_nxt;
  logic                      en_nxt;
  logic                      moe;
  logic                      refused;
  logic [PW_PHASES-1:0]      pol_h;
  logic [PW_PHASES-1:0]      pol_l;
  logic [PW_PHASES-1:0]      pwm_h;
  logic [PW_PHASES-1:0]      pwm_l;
  logic [PW_PHASES-1:0]      edge_pulse;

  assign dem = {i_dem_w, i_dem_v, i_dem_u};

  for (genvar p = 0; p < PW_PHASES; p++) begin : g_phase
    pw_deadtime #(
        .DT_W(DT_W)
    ) u_deadtime (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_dem     (pw_dem_e'(dem[p])),
        .i_en      (en_nxt),
        .i_dt_rise (i_dt_rise),
        .i_dt_fall (i_dt_fall),
        .o_on_h_nxt(on_h_nxt[p]),
        .o_on_l_nxt(on_l_nxt[p])
    );
  end

  pw_outstage u_outstage (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_kill    (i_kill),
      .i_en_wr   (i_en_wr),
      .i_en_wdata(i_en_wdata),
      .i_pol_wr  (i_pol_wr),
      .i_pol_h   (i_pol_h),
      .i_pol_l   (i_pol_l),
      .i_on_h_nxt(on_h_nxt),
      .i_on_l_nxt(on_l_nxt),
      .o_en_nxt  (en_nxt),
      .o_moe     (moe),
      .o_refused (refused),
      .o_pol_h   (pol_h),
      .o_pol_l   (pol_l),
      .o_pwm_h   (pwm_h),
      .o_pwm_l   (pwm_l),
      .o_edge    (edge_pulse)
  );

  // Formal-only initial value: every trace starts with a reset clock.
  logic first_clk_r = 1'b1;
  always_ff @(posedge i_clk) first_clk_r <= 1'b0;

  // Active levels at the pins: an output differs from its polarity bit.
  logic [PW_PHASES-1:0] act_h;
  logic [PW_PHASES-1:0] act_l;
  assign act_h = pwm_h ^ pol_h;
  assign act_l = pwm_l ^ pol_l;

  // The specification's runs: the effective demand, the first clock of its
  // run (as an age, saturating) and the delay active in that clock; and
  // for each phase the clocks both sides have been off, saturating.
  logic [PW_PHASES-1:0][1:0] eff;
  logic [PW_PHASES-1:0][1:0] eff_prev_r;
  logic [PW_PHASES-1:0][AGE_W-1:0] age_now;
  logic [PW_PHASES-1:0][AGE_W-1:0] age_r;  // age of the run of the clock before
  logic [PW_PHASES-1:0][DT_W-1:0] d_now;
  logic [PW_PHASES-1:0][DT_W-1:0] d_r;  // delay of the run of the clock before
  logic [PW_PHASES-1:0][AGE_W-1:0] both_off_r;  // clocks with both sides off, up to the one before
  logic kill_r;
  logic en_set_ok_r;  // the clock before had an OUTEN set with i_kill low
  logic [PW_PHASES-1:0] act_h_r;
  logic [PW_PHASES-1:0] act_l_r;

  always_comb begin
    for (int p = 0; p < PW_PHASES; p++) begin
      eff[p] = en_nxt ? dem[p] : D_OFF;
      if (first_clk_r || !i_rst_n) begin
        age_now[p] = '0;
        d_now[p]   = '0;
      end else if (eff[p] != eff_prev_r[p]) begin
        age_now[p] = '0;
        d_now[p]   = (eff[p] == D_HIGH) ? i_dt_rise : ((eff[p] == D_LOW) ? i_dt_fall : '0);
      end else begin
        age_now[p] = (age_r[p] == AGE_MAX) ? AGE_MAX : age_r[p] + 1'b1;
        d_now[p]   = d_r[p];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    kill_r <= i_kill;
    en_set_ok_r <= i_en_wr && i_en_wdata && !i_kill;
    act_h_r <= act_h;
    act_l_r <= act_l;
    for (int p = 0; p < PW_PHASES; p++) begin
      // A reset clock ends every run: the outputs leave it inactive.
      eff_prev_r[p] <= i_rst_n ? eff[p] : D_OFF;
      age_r[p] <= age_now[p];
      d_r[p] <= d_now[p];
      if (!i_rst_n) both_off_r[p] <= AGE_MAX;
      else if (act_h[p] || act_l[p]) both_off_r[p] <= '0;
      else if (both_off_r[p] != AGE_MAX) both_off_r[p] <= both_off_r[p] + 1'b1;
    end
  end

  // The environment: no demand 3 (pw_compare never gives it). Polarity
  // writes come at any clock, even with MOE 1 (the register file refuses
  // those; the unit does not need it).
  always_comb begin
    if (first_clk_r) assume (!i_rst_n);
    assume (dem[0] != 2'd3 && dem[1] != 2'd3 && dem[2] != 2'd3);
  end

  for (genvar p = 0; p < PW_PHASES; p++) begin : g_check
    always_comb begin
      if (CHECK && !first_clk_r && i_rst_n) begin
        // 1: no overlap at the pins.
        a_no_overlap : assert (!(act_h[p] && act_l[p]));
        // 2: a side is on only in a run of its level that has lasted its
        // delay; so a turn-on follows at least that many clocks with both
        // sides off.
        if (act_h[p]) begin
          a_h_after_delay : assert (eff_prev_r[p] == D_HIGH && age_r[p] >= AGE_W'(d_r[p]));
        end
        if (act_l[p]) begin
          a_l_after_delay : assert (eff_prev_r[p] == D_LOW && age_r[p] >= AGE_W'(d_r[p]));
        end
        if ((act_h[p] && !act_h_r[p]) || (act_l[p] && !act_l_r[p])) begin
          a_spacing : assert (both_off_r[p] >= AGE_W'(d_r[p]));
        end
        // The rule in full: on exactly when the run has lasted its delay.
        a_h_exact : assert (act_h[p] == (eff_prev_r[p] == D_HIGH && age_r[p] >= AGE_W'(d_r[p])));
        a_l_exact : assert (act_l[p] == (eff_prev_r[p] == D_LOW && age_r[p] >= AGE_W'(d_r[p])));
        // Invariants for the induction: the generator's state is the
        // specification's run (its last demand, and the clocks still to wait
        // are the delay less the age), and a side not yet on has seen both
        // sides off since its run began.
        a_inv_prev : assert (g_phase[p].u_deadtime.dem_prev_r == pw_dem_e'(eff_prev_r[p]));
        a_inv_wait :
        assert (AGE_W'(g_phase[p].u_deadtime.wait_r) ==
                ((AGE_W'(d_r[p]) > age_r[p]) ? AGE_W'(d_r[p]) - age_r[p] : '0));
        if ((eff_prev_r[p] == D_HIGH && !act_h[p]) || (eff_prev_r[p] == D_LOW && !act_l[p])) begin
          a_inv_gap : assert (both_off_r[p] >= age_r[p]);
        end
      end
    end
  end

  always_comb begin
    if (!first_clk_r && i_rst_n) begin
      if (CHECK) begin
        // 4: kill gives inactive outputs in the next clock; MOE 0 means
        // inactive outputs.
        if (kill_r) begin
          a_kill_inactive : assert (act_h == '0 && act_l == '0 && !moe);
        end
        if (!moe) begin
          a_off_inactive : assert (act_h == '0 && act_l == '0);
        end
      end else begin
        c_h_on_after_delay : cover (act_h[0] && !act_h_r[0] && d_r[0] >= DT_W'(3));
        c_l_on_after_delay : cover (act_l[1] && !act_l_r[1] && d_r[1] >= DT_W'(2));
        c_short_run_suppressed :
        cover (eff_prev_r[2] == D_HIGH && eff[2] == D_LOW && age_r[2] + 1'b1 == AGE_W'(d_r[2])
               && d_r[2] != '0);
        c_kill_active : cover (kill_r && (act_h_r[0] || act_l_r[0]));
        c_enable_after_kill : cover (moe && act_h[0] && both_off_r[0] > AGE_W'(4));
        c_switch_dt0 : cover (act_h[1] && act_l_r[1]);
        c_refused : cover (refused);
        c_active_low : cover (act_h[2] && pol_h[2]);
      end
    end
  end

  // MOE rises only after an OUTEN set in a clock with i_kill low; checked
  // at the edge, as it needs the clock before.
  logic moe_r;
  always_ff @(posedge i_clk) moe_r <= moe;
  always_comb begin
    if (CHECK && !first_clk_r && i_rst_n) begin
      if (moe && !moe_r) begin
        a_moe_rise : assert (en_set_ok_r);
      end
    end
  end

endmodule
