// Cover points of the pw_pwm test plan (doc/pw_pwm.rst, Test plan: cover
// points), bound into every pw_pwm of the benches; each is a cover property
// whose count lands in the coverage data (make coverage counts the bins).
module pw_top_cover
  import pw_pkg::*;
/* verilator tracing_off */
#(
    parameter int unsigned CNT_W = 16,
    parameter int unsigned DT_W  = 10
) (
    input logic                i_clk,
    input logic                i_rst_n,
    input logic                i_run,
    input logic                i_mode_updown,
    input logic [         1:0] i_upd_sel,
    input logic                i_upd_event,
    input logic [PW_PSC_W-1:0] i_psc,
    input logic [   CNT_W-1:0] i_period,
    input logic [   CNT_W-1:0] i_period_sh,
    input logic [PW_REP_W-1:0] i_rep,
    input logic [   CNT_W-1:0] i_cnt,
    input logic                i_dir,
    input logic [     CNT_W:0] i_cmp_u,
    input logic [    DT_W-1:0] i_dt_rise,
    input logic [    DT_W-1:0] i_dt_fall,
    input logic [         5:0] i_force,
    input logic [         1:0] i_dem_u,
    input logic                i_en_nxt,
    input logic                i_moe,
    input logic [         2:0] i_pol_h,
    input logic [         2:0] i_pol_l,
    input logic [         2:0] i_pwm_h,
    input logic [         2:0] i_pwm_l,
    input logic                i_kill,
    input logic                i_sync_en,
    input logic                i_sync_in,
    input logic                i_tick,
    input logic                i_cnt_wr,
    input logic                i_refused,
    input logic                i_req_valid,
    input logic                i_req_we,
    input logic [        11:2] i_req_adr,
    input logic [         3:0] i_req_sel,
    input logic [        31:0] i_req_dat,
    input logic                i_req_err,
    input logic [         2:0] i_status,
    input logic [         2:0] i_status_set,
    input logic                i_irq,
    input logic                i_sync_zero,
    input logic                i_sync_peak
);
  localparam logic [CNT_W-1:0] P_MAX = '1;
  // Offsets typed from the specification (Registers), word addresses.
  localparam logic [11:2] W_CTRL = 10'h001;
  localparam logic [11:2] W_OUTEN = 10'h002;
  localparam logic [11:2] W_CFG = 10'h003;
  localparam logic [11:2] W_POL = 10'h004;
  localparam logic [11:2] W_STATUS = 10'h005;
  localparam logic [11:2] W_CNT = 10'h007;
  localparam logic [11:2] W_PERIOD = 10'h011;
  localparam logic [11:2] W_ID = 10'h000;

  logic [2:0] act_h;
  logic [2:0] act_l;
  logic       any_active;
  logic       zero_step;
  logic       peak_step;
  logic       wr;
  logic       rd_only;
  assign act_h      = i_pwm_h ^ i_pol_h;
  assign act_l      = i_pwm_l ^ i_pol_l;
  assign any_active = (act_h | act_l) != '0;
  // The steps of the next clock show as the sync pulses.
  assign zero_step  = i_sync_zero;
  assign peak_step  = i_sync_peak;
  assign wr         = i_req_valid && i_req_we;
  assign rd_only    = (i_req_adr == W_ID) || (i_req_adr >= 10'h020 && i_req_adr <= 10'h028);

  // Phase U's dead-time runs as the specification defines them.
  logic [     1:0] eff;
  logic [     1:0] eff_r;
  logic [DT_W+1:0] age_r;
  logic [  DT_W:0] d_r;
  logic            run_end;
  assign eff     = i_en_nxt ? i_dem_u : 2'd0;
  assign run_end = (eff != eff_r) && (eff_r != 2'd0);
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      eff_r <= 2'd0;
      age_r <= '0;
      d_r   <= '0;
    end else begin
      eff_r <= eff;
      if (eff != eff_r) begin
        age_r <= 1;
        d_r   <= (eff == 2'd1) ? {1'b0, i_dt_rise} : ((eff == 2'd2) ? {1'b0, i_dt_fall} : '0);
      end else if (age_r != '1) begin
        age_r <= age_r + 1'b1;
      end
    end
  end

  // Mode x update.
  c_upd_up :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_upd_event && !i_mode_updown);
  c_upd_ud_zero :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_upd_event && i_mode_updown && i_upd_sel == 2'd0);
  c_upd_ud_peak :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_upd_event && i_mode_updown && i_upd_sel == 2'd1);
  c_upd_ud_both :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_upd_event && i_mode_updown && i_upd_sel == 2'd2);
  // Period.
  c_period_1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_tick && i_period == 1);
  c_period_small :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_tick && i_period >= 2 && i_period <= 7);
  c_period_max :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_tick && i_period == P_MAX);
  // Prescaler.
  c_psc_0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_tick && i_psc == 0);
  c_psc_mid :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_tick && i_psc > 0 && i_psc < 255);
  c_psc_255 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_tick && i_psc == 255);
  // Repetition.
  c_rep_0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_upd_event && i_rep == 0);
  c_rep_gt0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_upd_event && i_rep > 0);
  // Duty, each mode, at a zero step.
  c_duty_0_up :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) zero_step && !i_mode_updown && i_cmp_u == 0);
  c_duty_mid_up :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    zero_step && !i_mode_updown && i_cmp_u != 0 && i_cmp_u < {1'b0, i_period});
  c_duty_p_up :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    zero_step && !i_mode_updown && i_cmp_u == {1'b0, i_period});
  c_duty_above_up :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    zero_step && !i_mode_updown && i_cmp_u > {1'b0, i_period});
  c_duty_0_ud :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) zero_step && i_mode_updown && i_cmp_u == 0);
  c_duty_mid_ud :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    zero_step && i_mode_updown && i_cmp_u != 0 && i_cmp_u < {1'b0, i_period});
  c_duty_p_ud :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    zero_step && i_mode_updown && i_cmp_u == {1'b0, i_period});
  c_duty_above_ud :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    zero_step && i_mode_updown && i_cmp_u > {1'b0, i_period});
  // Dead time (phase U): delay 0, runs shorter than, equal to and one longer
  // than their delay.
  c_dt_0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) eff != eff_r && eff != 0 &&
    ((eff == 2'd1) ? i_dt_rise == 0 : i_dt_fall == 0));
  c_run_short :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) run_end && {1'b0, age_r} < {2'b0, d_r});
  c_run_equal :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) run_end && {1'b0, age_r} == {2'b0, d_r});
  c_run_one_longer :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    run_end && {1'b0, age_r} == {2'b0, d_r} + 1 && d_r != 0);
  // Force: each value while running, and a change while running.
  c_force_normal :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_run && i_force[1:0] == 0);
  c_force_off :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_run && i_force[1:0] == 1);
  c_force_high :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_run && i_force[1:0] == 2);
  c_force_low :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_run && i_force[1:0] == 3);
  c_force_change :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_run && i_force[1:0] != $past(
      i_force[1:0]
  ));
  // Loads.
  c_sync_running :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_run && i_sync_en && i_sync_in);
  c_sync_tick :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_tick && i_sync_en && i_sync_in);
  c_cnt_write :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cnt_wr);
  c_above_up :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_run && !i_mode_updown && i_cnt > i_period);
  c_above_ud :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_run && i_mode_updown && i_cnt > i_period);
  // Update.
  c_write_in_event :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_upd_event && wr && i_req_adr >= 10'h010 && i_req_adr <= 10'h017);
  c_write_stopped :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_run && wr && i_req_adr >= 10'h010 && i_req_adr <= 10'h017);
  // PERIOD larger and smaller at an update at zero (up mode, or counting
  // down) and at the peak (counting up in up-down mode).
  c_period_larger_zero :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_upd_event && (!i_mode_updown || i_dir) && i_period_sh > i_period);
  c_period_smaller_zero :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_upd_event && (!i_mode_updown || i_dir) && i_period_sh < i_period);
  c_period_larger_peak :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_upd_event && i_mode_updown && !i_dir && i_period_sh > i_period);
  c_period_smaller_peak :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_upd_event && i_mode_updown && !i_dir && i_period_sh < i_period);
  // Output stage.
  c_kill_active :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_kill && any_active);
  c_refused :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_refused);
  c_enable_demand :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) !i_moe && i_en_nxt && i_dem_u != 0);
  c_pol_disabled :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) wr && !i_req_err && i_req_adr == W_POL);
  c_pol_h_low :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) act_h[0] && i_pol_h[0]);
  c_pol_h_high :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) act_h[0] && !i_pol_h[0]);
  c_pol_l_low :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) act_l[0] && i_pol_l[0]);
  c_pol_l_high :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) act_l[0] && !i_pol_l[0]);
  // Wishbone.
  c_wb_ack :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_req_valid && !i_req_err);
  c_wb_err_unmapped :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_req_valid && i_req_err && (i_req_adr > 10'h028 || (i_req_adr > 10'h008 && i_req_adr < 10'h010)));
  c_wb_err_ro :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) wr && i_req_err && rd_only);
  c_wb_err_running :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    wr && i_req_err && i_run && (i_req_adr == W_CFG || i_req_adr == W_CNT));
  c_wb_err_upd3 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    wr && i_req_err && !i_run && i_req_adr == W_CFG);
  c_wb_err_pol :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) wr && i_req_err && i_req_adr == W_POL);
  c_wb_err_period0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) wr && i_req_err && i_req_adr == W_PERIOD);
  c_wb_partial :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) wr && !i_req_err && i_req_sel != 4'hF);
  // Status.
  c_status_upd :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_status_set[0]);
  c_status_kill :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_status_set[1]);
  c_status_refused :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_status_set[2]);
  c_clear_with_event :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    wr && i_req_adr == W_STATUS && i_req_sel[0] && (i_req_dat[2:0] & i_status_set) != 0);
  c_irq_rise :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) $rose(i_irq));
  c_irq_fall :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) $fell(i_irq));
  // Reset.
  c_reset_active :
  cover property (@(posedge i_clk) !i_rst_n && any_active);
  c_reset_running :
  cover property (@(posedge i_clk) !i_rst_n && i_run);

endmodule

bind pw_pwm pw_top_cover #(
    .CNT_W(CNT_W),
    .DT_W (DT_W)
) u_pw_cover (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_run        (run),
    .i_mode_updown(mode_updown),
    .i_upd_sel    (upd_sel),
    .i_upd_event  (upd_event),
    .i_psc        (psc_act),
    .i_period     (period_act),
    .i_period_sh  (period_sh),
    .i_rep        (rep),
    .i_cnt        (cnt),
    .i_dir        (dir),
    .i_cmp_u      (cmp_act[0]),
    .i_dt_rise    (dt_rise_act),
    .i_dt_fall    (dt_fall_act),
    .i_force      ({force_act[2], force_act[1], force_act[0]}),
    .i_dem_u      (dem[0]),
    .i_en_nxt     (en_nxt),
    .i_moe        (moe),
    .i_pol_h      (pol_h),
    .i_pol_l      (pol_l),
    .i_pwm_h      (o_pwm_h),
    .i_pwm_l      (o_pwm_l),
    .i_kill       (i_kill),
    .i_sync_en    (sync_en),
    .i_sync_in    (i_sync_in),
    .i_tick       (u_timebase.tick),
    .i_cnt_wr     (cnt_wr),
    .i_refused    (refused),
    .i_req_valid  (req_valid),
    .i_req_we     (req_we),
    .i_req_adr    (req_adr),
    .i_req_sel    (req_sel),
    .i_req_dat    (req_dat),
    .i_req_err    (req_err),
    .i_status     (u_regs.status_r),
    .i_status_set (u_regs.status_set),
    .i_irq        (o_irq),
    .i_sync_zero  (o_sync_zero),
    .i_sync_peak  (o_sync_peak)
);
