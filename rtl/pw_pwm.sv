// pw_pwm top level: three-phase PWM with dead time, a Wishbone B4 classic
// register slave. Parameter checks, the wiring of the units and the
// block-level assertions; doc/pw_pwm.rst describes every unit.
module pw_pwm
  import pw_pkg::*;
#(
    parameter int unsigned CNT_W = 16,
    parameter int unsigned DT_W  = 10
) (
    input  logic        i_clk,
    input  logic        i_rst_n,
    // Wishbone B4 classic slave
    input  logic        i_wb_cyc,
    input  logic        i_wb_stb,
    input  logic        i_wb_we,
    input  logic [11:2] i_wb_adr,
    input  logic [ 3:0] i_wb_sel,
    input  logic [31:0] i_wb_dat,
    output logic [31:0] o_wb_dat,
    output logic        o_wb_ack,
    output logic        o_wb_err,
    // gate outputs at the pins, phase 0, 1, 2 = U, V, W
    output logic [ 2:0] o_pwm_h,
    output logic [ 2:0] o_pwm_l,
    // to the other drive blocks
    output logic        o_sync_zero,
    output logic        o_sync_peak,
    output logic [ 2:0] o_edge,
    output logic        o_irq,
    input  logic        i_kill,
    input  logic        i_sync_in
);

  // Parameter ranges (doc/pw_pwm.rst, Parameters).
  if (CNT_W < PW_CNT_W_MIN || CNT_W > PW_CNT_W_MAX) begin : g_bad_cnt_w
    $fatal(1, "pw_pwm: CNT_W must be 8 to 16, not %0d", CNT_W);
  end
  if (DT_W < PW_DT_W_MIN || DT_W > PW_DT_W_MAX) begin : g_bad_dt_w
    $fatal(1, "pw_pwm: DT_W must be 10 to 16, not %0d", DT_W);
  end

  logic                               req_valid;
  logic                               req_we;
  logic      [         11:2]          req_adr;
  logic      [          3:0]          req_sel;
  logic      [         31:0]          req_dat;
  logic                               req_err;
  logic      [         31:0]          req_rdata;
  logic                               wr_valid;
  // Reads have no side effects here.
  logic                               rd_valid_unused;

  logic                               run;
  logic                               mode_updown;
  pw_upd_e                            upd_sel;
  logic                               sync_en;
  logic      [    CNT_W-1:0]          phase;
  logic                               phase_dir;
  logic                               cnt_wr;
  logic      [    CNT_W-1:0]          cnt_wdata;
  logic                               cnt_wdir;
  logic      [ PW_PSC_W-1:0]          psc_act;
  logic      [    CNT_W-1:0]          period_act;
  logic      [    CNT_W-1:0]          period_sh;
  logic      [ PW_REP_W-1:0]          rep;
  logic      [PW_PHASES-1:0][CNT_W:0] cmp_act;
  pw_force_e [PW_PHASES-1:0]          force_act;
  logic      [     DT_W-1:0]          dt_rise_act;
  logic      [     DT_W-1:0]          dt_fall_act;
  logic                               en_wr;
  logic                               en_wdata;
  logic                               pol_wr;
  logic      [PW_PHASES-1:0]          pol_h_wdata;
  logic      [PW_PHASES-1:0]          pol_l_wdata;

  logic      [    CNT_W-1:0]          cnt;
  logic                               dir;
  logic      [ PW_REP_W-1:0]          rep_cnt;
  logic                               upd_event;
  logic                               load;

  pw_dem_e   [PW_PHASES-1:0]          dem;
  logic      [PW_PHASES-1:0]          on_h_nxt;
  logic      [PW_PHASES-1:0]          on_l_nxt;
  logic                               en_nxt;
  logic                               moe;
  logic                               refused;
  logic      [PW_PHASES-1:0]          pol_h;
  logic      [PW_PHASES-1:0]          pol_l;

  cm_wb_regif u_regif (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_wb_cyc   (i_wb_cyc),
      .i_wb_stb   (i_wb_stb),
      .i_wb_we    (i_wb_we),
      .i_wb_adr   (i_wb_adr),
      .i_wb_sel   (i_wb_sel),
      .i_wb_dat   (i_wb_dat),
      .o_wb_dat   (o_wb_dat),
      .o_wb_ack   (o_wb_ack),
      .o_wb_err   (o_wb_err),
      .o_req_valid(req_valid),
      .o_req_we   (req_we),
      .o_req_adr  (req_adr),
      .o_req_sel  (req_sel),
      .o_req_dat  (req_dat),
      .i_req_err  (req_err),
      .i_req_rdata(req_rdata),
      .o_wr_valid (wr_valid),
      .o_rd_valid (rd_valid_unused)
  );

  pw_regs #(
      .CNT_W(CNT_W),
      .DT_W (DT_W)
  ) u_regs (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req_valid  (req_valid),
      .i_req_we     (req_we),
      .i_req_adr    (req_adr),
      .i_req_sel    (req_sel),
      .i_req_dat    (req_dat),
      .o_req_err    (req_err),
      .o_req_rdata  (req_rdata),
      .i_wr_valid   (wr_valid),
      .i_kill       (i_kill),
      .i_cnt        (cnt),
      .i_dir        (dir),
      .i_rep_cnt    (rep_cnt),
      .i_upd_event  (upd_event),
      .i_load       (load),
      .i_moe        (moe),
      .i_pol_h      (pol_h),
      .i_pol_l      (pol_l),
      .i_refused    (refused),
      .o_run        (run),
      .o_mode_updown(mode_updown),
      .o_upd_sel    (upd_sel),
      .o_sync_en    (sync_en),
      .o_phase      (phase),
      .o_phase_dir  (phase_dir),
      .o_cnt_wr     (cnt_wr),
      .o_cnt_wdata  (cnt_wdata),
      .o_cnt_wdir   (cnt_wdir),
      .o_psc_act    (psc_act),
      .o_period_act (period_act),
      .o_period_sh  (period_sh),
      .o_rep        (rep),
      .o_cmp_act    (cmp_act),
      .o_force_act  (force_act),
      .o_dt_rise_act(dt_rise_act),
      .o_dt_fall_act(dt_fall_act),
      .o_en_wr      (en_wr),
      .o_en_wdata   (en_wdata),
      .o_pol_wr     (pol_wr),
      .o_pol_h_wdata(pol_h_wdata),
      .o_pol_l_wdata(pol_l_wdata),
      .o_irq        (o_irq)
  );

  pw_timebase #(
      .CNT_W(CNT_W)
  ) u_timebase (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_run        (run),
      .i_mode_updown(mode_updown),
      .i_upd_sel    (upd_sel),
      .i_sync_en    (sync_en),
      .i_sync_in    (i_sync_in),
      .i_phase      (phase),
      .i_phase_dir  (phase_dir),
      .i_cnt_wr     (cnt_wr),
      .i_cnt_wdata  (cnt_wdata),
      .i_cnt_wdir   (cnt_wdir),
      .i_psc        (psc_act),
      .i_period     (period_act),
      .i_period_sh  (period_sh),
      .i_rep        (rep),
      .o_cnt        (cnt),
      .o_dir        (dir),
      .o_rep_cnt    (rep_cnt),
      .o_upd_event  (upd_event),
      .o_load       (load),
      .o_sync_zero  (o_sync_zero),
      .o_sync_peak  (o_sync_peak)
  );

  for (genvar p = 0; p < PW_PHASES; p++) begin : g_phase
    pw_compare #(
        .CNT_W(CNT_W)
    ) u_compare (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_cnt        (cnt),
        .i_dir        (dir),
        .i_mode_updown(mode_updown),
        .i_cmp        (cmp_act[p]),
        .i_force      (force_act[p]),
        .o_dem        (dem[p])
    );

    pw_deadtime #(
        .DT_W(DT_W)
    ) u_deadtime (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_dem     (dem[p]),
        .i_en      (en_nxt),
        .i_dt_rise (dt_rise_act),
        .i_dt_fall (dt_fall_act),
        .o_on_h_nxt(on_h_nxt[p]),
        .o_on_l_nxt(on_l_nxt[p])
    );
  end

  pw_outstage u_outstage (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_kill    (i_kill),
      .i_en_wr   (en_wr),
      .i_en_wdata(en_wdata),
      .i_pol_wr  (pol_wr),
      .i_pol_h   (pol_h_wdata),
      .i_pol_l   (pol_l_wdata),
      .i_on_h_nxt(on_h_nxt),
      .i_on_l_nxt(on_l_nxt),
      .o_en_nxt  (en_nxt),
      .o_moe     (moe),
      .o_refused (refused),
      .o_pol_h   (pol_h),
      .o_pol_l   (pol_l),
      .o_pwm_h   (o_pwm_h),
      .o_pwm_l   (o_pwm_l),
      .o_edge    (o_edge)
  );

`ifndef SYNTHESIS
  // Block-level checks at the pins, after polarity.
  logic [PW_PHASES-1:0] act_h;
  logic [PW_PHASES-1:0] act_l;
  assign act_h = o_pwm_h ^ pol_h;
  assign act_l = o_pwm_l ^ pol_l;

  a_pins_no_overlap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (act_h & act_l) == '0);
  a_pins_kill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_kill |=> (act_h == '0) && (act_l == '0));
  a_pins_disabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !moe |-> (act_h == '0) && (act_l == '0));
  // Polarity changes only with the outputs disabled (the register file
  // refuses a POL write while MOE is 1).
  a_pol_disabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pol_wr |-> !moe);
  // In reset the pins are at the reset polarity's inactive level.
  a_pins_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> (o_pwm_h == '0) && (o_pwm_l == '0));
  // One ACK or ERR per strobe: never both, never two in a row, none without
  // a strobe.
  a_wb_one_resp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_wb_ack || o_wb_err) |=> !(o_wb_ack || o_wb_err));
  a_wb_excl :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_wb_ack && o_wb_err));
  a_wb_strobe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_wb_ack || o_wb_err) |-> (i_wb_cyc && i_wb_stb));
  a_wb_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    req_valid |=> (o_wb_ack || o_wb_err || !(i_wb_cyc && i_wb_stb)));
`endif

endmodule
