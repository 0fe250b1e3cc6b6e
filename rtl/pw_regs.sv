// pw_pwm register file behind cm_wb_regif: decode and ERR rules, control and
// configuration, shadows and their active copies, status and o_irq.
module pw_regs
  import pw_pkg::*;
#(
    parameter int unsigned CNT_W = 16,
    parameter int unsigned DT_W  = 10
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    // request side of cm_wb_regif
    input  logic                               i_req_valid,
    input  logic                               i_req_we,
    input  logic      [         11:2]          i_req_adr,
    input  logic      [          3:0]          i_req_sel,
    input  logic      [         31:0]          i_req_dat,
    output logic                               o_req_err,
    output logic      [         31:0]          o_req_rdata,
    input  logic                               i_wr_valid,
    // status sources
    input  logic                               i_kill,
    input  logic      [    CNT_W-1:0]          i_cnt,
    input  logic                               i_dir,
    input  logic      [ PW_REP_W-1:0]          i_rep_cnt,
    input  logic                               i_upd_event,
    input  logic                               i_load,
    input  logic                               i_moe,
    input  logic      [PW_PHASES-1:0]          i_pol_h,
    input  logic      [PW_PHASES-1:0]          i_pol_l,
    input  logic                               i_refused,
    // time base
    output logic                               o_run,
    output logic                               o_mode_updown,
    output pw_upd_e                            o_upd_sel,
    output logic                               o_sync_en,
    output logic      [    CNT_W-1:0]          o_phase,
    output logic                               o_phase_dir,
    output logic                               o_cnt_wr,
    output logic      [    CNT_W-1:0]          o_cnt_wdata,
    output logic                               o_cnt_wdir,
    output logic      [ PW_PSC_W-1:0]          o_psc_act,
    output logic      [    CNT_W-1:0]          o_period_act,
    output logic      [    CNT_W-1:0]          o_period_sh,
    output logic      [ PW_REP_W-1:0]          o_rep,
    // compares and dead time
    output logic      [PW_PHASES-1:0][CNT_W:0] o_cmp_act,
    output pw_force_e [PW_PHASES-1:0]          o_force_act,
    output logic      [     DT_W-1:0]          o_dt_rise_act,
    output logic      [     DT_W-1:0]          o_dt_fall_act,
    // output stage
    output logic                               o_en_wr,
    output logic                               o_en_wdata,
    output logic                               o_pol_wr,
    output logic      [PW_PHASES-1:0]          o_pol_h_wdata,
    output logic      [PW_PHASES-1:0]          o_pol_l_wdata,
    output logic                               o_irq
);

  if (CNT_W < PW_CNT_W_MIN || CNT_W > PW_CNT_W_MAX) begin : g_bad_cnt_w
    $fatal(1, "pw_regs: CNT_W must be 8 to 16, not %0d", CNT_W);
  end
  if (DT_W < PW_DT_W_MIN || DT_W > PW_DT_W_MAX) begin : g_bad_dt_w
    $fatal(1, "pw_regs: DT_W must be 10 to 16, not %0d", DT_W);
  end

  localparam logic [CNT_W-1:0] PERIOD_RESET = '1;

  // Control, configuration and status.
  logic                                run_r;
  logic                                run_nxt;
  logic                                mode_r;
  logic                                mode_nxt;
  pw_upd_e                             upd_sel_r;
  pw_upd_e                             upd_sel_nxt;
  logic                                sync_en_r;
  logic                                sync_en_nxt;
  logic      [PW_CAUSE_W-1:0]          irq_en_r;
  logic      [PW_CAUSE_W-1:0]          irq_en_nxt;
  logic      [PW_CAUSE_W-1:0]          status_r;
  logic      [PW_CAUSE_W-1:0]          status_nxt;
  logic                                irq_r;
  logic                                irq_nxt;
  logic      [     CNT_W-1:0]          phase_r;
  logic      [     CNT_W-1:0]          phase_nxt;
  logic                                phase_dir_r;
  logic                                phase_dir_nxt;
  logic      [  PW_REP_W-1:0]          rep_r;
  logic      [  PW_REP_W-1:0]          rep_nxt;
  // Shadows, written by software.
  logic      [  PW_PSC_W-1:0]          psc_sh_r;
  logic      [  PW_PSC_W-1:0]          psc_sh_nxt;
  logic      [     CNT_W-1:0]          per_sh_r;
  logic      [     CNT_W-1:0]          per_sh_nxt;
  logic      [ PW_PHASES-1:0][CNT_W:0] cmp_sh_r;
  logic      [ PW_PHASES-1:0][CNT_W:0] cmp_sh_nxt;
  logic      [      DT_W-1:0]          dtr_sh_r;
  logic      [      DT_W-1:0]          dtr_sh_nxt;
  logic      [      DT_W-1:0]          dtf_sh_r;
  logic      [      DT_W-1:0]          dtf_sh_nxt;
  pw_force_e [ PW_PHASES-1:0]          force_sh_r;
  pw_force_e [ PW_PHASES-1:0]          force_sh_nxt;
  // Active copies, loaded from the shadows only by i_load.
  logic      [  PW_PSC_W-1:0]          psc_act_r;
  logic      [     CNT_W-1:0]          per_act_r;
  logic      [ PW_PHASES-1:0][CNT_W:0] cmp_act_r;
  logic      [      DT_W-1:0]          dtr_act_r;
  logic      [      DT_W-1:0]          dtf_act_r;
  pw_force_e [ PW_PHASES-1:0]          force_act_r;

  logic      [          11:0]          byte_adr;
  logic      [          31:0]          lane_mask;
  logic      [          31:0]          rdata;
  logic      [          31:0]          merged;
  logic                                hit;
  logic                                read_only;
  logic                                refuse_write;
  logic                                wr_ctrl;
  logic                                wr_outen;
  logic                                wr_cfg;
  logic                                wr_pol;
  logic                                wr_status;
  logic                                wr_irq_en;
  logic                                wr_cnt;
  logic                                wr_phase;
  logic                                wr_psc;
  logic                                wr_period;
  logic      [ PW_PHASES-1:0]          wr_cmp;
  logic                                wr_dt_rise;
  logic                                wr_dt_fall;
  logic                                wr_force;
  logic                                wr_rep;
  logic      [PW_CAUSE_W-1:0]          status_clr;
  logic      [PW_CAUSE_W-1:0]          status_set;

  // Field views of a 32-bit word.
  function automatic logic [31:0] force_word(input pw_force_e [PW_PHASES-1:0] forces);
    logic [31:0] word;
    word = '0;
    for (int p = 0; p < PW_PHASES; p++) word[p*PW_FORCE_STRIDE+:2] = forces[p];
    return word;
  endfunction

  // Read value of every register: also the base of a write's lane merge.
  always_comb begin
    byte_adr  = {i_req_adr, 2'b00};
    hit       = 1'b1;
    read_only = 1'b0;
    rdata     = '0;
    case (byte_adr)
      PW_REG_ID: begin
        rdata     = PW_ID_VALUE;
        read_only = 1'b1;
      end
      PW_REG_CTRL:    rdata[PW_CTRL_RUN] = run_r;
      PW_REG_OUTEN:   rdata[PW_OUTEN_MOE] = i_moe;
      PW_REG_CFG: begin
        rdata[PW_CFG_MODE]       = mode_r;
        rdata[PW_CFG_UPD_LSB+:2] = upd_sel_r;
        rdata[PW_CFG_SYNC_EN]    = sync_en_r;
      end
      PW_REG_POL: begin
        rdata[PW_POL_H_LSB+:PW_PHASES] = i_pol_h;
        rdata[PW_POL_L_LSB+:PW_PHASES] = i_pol_l;
      end
      PW_REG_STATUS: begin
        rdata[PW_CAUSE_W-1:0]    = status_r;
        rdata[PW_STATUS_KILL_IN] = i_kill;
      end
      PW_REG_IRQ_EN:  rdata[PW_CAUSE_W-1:0] = irq_en_r;
      PW_REG_CNT: begin
        rdata[CNT_W-1:0]  = i_cnt;
        rdata[PW_CNT_DIR] = i_dir;
      end
      PW_REG_PHASE: begin
        rdata[CNT_W-1:0]  = phase_r;
        rdata[PW_CNT_DIR] = phase_dir_r;
      end
      PW_REG_PSC:     rdata[PW_PSC_W-1:0] = psc_sh_r;
      PW_REG_PERIOD:  rdata[CNT_W-1:0] = per_sh_r;
      PW_REG_CMP_U:   rdata[CNT_W:0] = cmp_sh_r[0];
      PW_REG_CMP_V:   rdata[CNT_W:0] = cmp_sh_r[1];
      PW_REG_CMP_W:   rdata[CNT_W:0] = cmp_sh_r[2];
      PW_REG_DT_RISE: rdata[DT_W-1:0] = dtr_sh_r;
      PW_REG_DT_FALL: rdata[DT_W-1:0] = dtf_sh_r;
      PW_REG_FORCE:   rdata = force_word(force_sh_r);
      PW_REG_REP:     rdata[PW_REP_W-1:0] = rep_r;
      PW_REG_PSC_ACT: begin
        rdata[PW_PSC_W-1:0] = psc_act_r;
        read_only           = 1'b1;
      end
      PW_REG_PERIOD_ACT: begin
        rdata[CNT_W-1:0] = per_act_r;
        read_only        = 1'b1;
      end
      PW_REG_CMP_U_ACT: begin
        rdata[CNT_W:0] = cmp_act_r[0];
        read_only      = 1'b1;
      end
      PW_REG_CMP_V_ACT: begin
        rdata[CNT_W:0] = cmp_act_r[1];
        read_only      = 1'b1;
      end
      PW_REG_CMP_W_ACT: begin
        rdata[CNT_W:0] = cmp_act_r[2];
        read_only      = 1'b1;
      end
      PW_REG_DT_RISE_ACT: begin
        rdata[DT_W-1:0] = dtr_act_r;
        read_only       = 1'b1;
      end
      PW_REG_DT_FALL_ACT: begin
        rdata[DT_W-1:0] = dtf_act_r;
        read_only       = 1'b1;
      end
      PW_REG_FORCE_ACT: begin
        rdata     = force_word(force_act_r);
        read_only = 1'b1;
      end
      PW_REG_REP_CNT: begin
        rdata[PW_REP_W-1:0] = i_rep_cnt;
        read_only           = 1'b1;
      end
      default:        hit = 1'b0;
    endcase
  end

  // ERR rules (doc/pw_pwm.rst, Registers): decided on the merged value, in
  // the request clock, from the state of that clock.
  always_comb begin
    for (int lane = 0; lane < 4; lane++) lane_mask[lane*8+:8] = {8{i_req_sel[lane]}};
    merged       = (rdata & ~lane_mask) | (i_req_dat & lane_mask);
    refuse_write = 1'b0;
    if (read_only) refuse_write = 1'b1;
    if (((byte_adr == PW_REG_CFG) || (byte_adr == PW_REG_CNT)) && run_r) refuse_write = 1'b1;
    if ((byte_adr == PW_REG_CFG) && (pw_upd_e'(merged[PW_CFG_UPD_LSB+:2]) == UPD_RESERVED)) begin
      refuse_write = 1'b1;
    end
    if ((byte_adr == PW_REG_POL) && i_moe) refuse_write = 1'b1;
    if ((byte_adr == PW_REG_PERIOD) && (merged[CNT_W-1:0] == '0)) refuse_write = 1'b1;
    o_req_err = i_req_valid && (!hit || (i_req_we && refuse_write));
  end

  always_comb begin
    wr_ctrl    = i_wr_valid && (byte_adr == PW_REG_CTRL);
    wr_outen   = i_wr_valid && (byte_adr == PW_REG_OUTEN);
    wr_cfg     = i_wr_valid && (byte_adr == PW_REG_CFG);
    wr_pol     = i_wr_valid && (byte_adr == PW_REG_POL);
    wr_status  = i_wr_valid && (byte_adr == PW_REG_STATUS);
    wr_irq_en  = i_wr_valid && (byte_adr == PW_REG_IRQ_EN);
    wr_cnt     = i_wr_valid && (byte_adr == PW_REG_CNT);
    wr_phase   = i_wr_valid && (byte_adr == PW_REG_PHASE);
    wr_psc     = i_wr_valid && (byte_adr == PW_REG_PSC);
    wr_period  = i_wr_valid && (byte_adr == PW_REG_PERIOD);
    wr_cmp[0]  = i_wr_valid && (byte_adr == PW_REG_CMP_U);
    wr_cmp[1]  = i_wr_valid && (byte_adr == PW_REG_CMP_V);
    wr_cmp[2]  = i_wr_valid && (byte_adr == PW_REG_CMP_W);
    wr_dt_rise = i_wr_valid && (byte_adr == PW_REG_DT_RISE);
    wr_dt_fall = i_wr_valid && (byte_adr == PW_REG_DT_FALL);
    wr_force   = i_wr_valid && (byte_adr == PW_REG_FORCE);
    wr_rep     = i_wr_valid && (byte_adr == PW_REG_REP);
  end

  always_comb begin
    run_nxt       = wr_ctrl ? merged[PW_CTRL_RUN] : run_r;
    mode_nxt      = wr_cfg ? merged[PW_CFG_MODE] : mode_r;
    upd_sel_nxt   = wr_cfg ? pw_upd_e'(merged[PW_CFG_UPD_LSB+:2]) : upd_sel_r;
    sync_en_nxt   = wr_cfg ? merged[PW_CFG_SYNC_EN] : sync_en_r;
    irq_en_nxt    = wr_irq_en ? merged[PW_CAUSE_W-1:0] : irq_en_r;
    phase_nxt     = wr_phase ? merged[CNT_W-1:0] : phase_r;
    phase_dir_nxt = wr_phase ? merged[PW_CNT_DIR] : phase_dir_r;
    rep_nxt       = wr_rep ? merged[PW_REP_W-1:0] : rep_r;
    psc_sh_nxt    = wr_psc ? merged[PW_PSC_W-1:0] : psc_sh_r;
    per_sh_nxt    = wr_period ? merged[CNT_W-1:0] : per_sh_r;
    for (int p = 0; p < PW_PHASES; p++) begin
      cmp_sh_nxt[p]   = wr_cmp[p] ? merged[CNT_W:0] : cmp_sh_r[p];
      force_sh_nxt[p] = wr_force ? pw_force_e'(merged[p*PW_FORCE_STRIDE+:2]) : force_sh_r[p];
    end
    dtr_sh_nxt                   = wr_dt_rise ? merged[DT_W-1:0] : dtr_sh_r;
    dtf_sh_nxt                   = wr_dt_fall ? merged[DT_W-1:0] : dtf_sh_r;

    // W1C with the event winning: a cause present in the clear's clock stays.
    status_clr                   = (wr_status && i_req_sel[0]) ? i_req_dat[PW_CAUSE_W-1:0] : '0;
    status_set                   = '0;
    status_set[PW_CAUSE_UPD]     = i_upd_event;
    status_set[PW_CAUSE_KILL]    = i_kill;
    status_set[PW_CAUSE_REFUSED] = i_refused;
    status_nxt                   = (status_r & ~status_clr) | status_set;
    irq_nxt                      = |(status_nxt & irq_en_nxt);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r       <= 1'b0;
      mode_r      <= 1'b0;
      upd_sel_r   <= UPD_ZERO;
      sync_en_r   <= 1'b0;
      irq_en_r    <= '0;
      status_r    <= '0;
      irq_r       <= 1'b0;
      phase_r     <= '0;
      phase_dir_r <= 1'b0;
      rep_r       <= '0;
      psc_sh_r    <= '0;
      per_sh_r    <= PERIOD_RESET;
      cmp_sh_r    <= '0;
      dtr_sh_r    <= '0;
      dtf_sh_r    <= '0;
      force_sh_r  <= {PW_PHASES{FORCE_NORMAL}};
      psc_act_r   <= '0;
      per_act_r   <= PERIOD_RESET;
      cmp_act_r   <= '0;
      dtr_act_r   <= '0;
      dtf_act_r   <= '0;
      force_act_r <= {PW_PHASES{FORCE_NORMAL}};
    end else begin
      run_r       <= run_nxt;
      mode_r      <= mode_nxt;
      upd_sel_r   <= upd_sel_nxt;
      sync_en_r   <= sync_en_nxt;
      irq_en_r    <= irq_en_nxt;
      status_r    <= status_nxt;
      irq_r       <= irq_nxt;
      phase_r     <= phase_nxt;
      phase_dir_r <= phase_dir_nxt;
      rep_r       <= rep_nxt;
      psc_sh_r    <= psc_sh_nxt;
      per_sh_r    <= per_sh_nxt;
      cmp_sh_r    <= cmp_sh_nxt;
      dtr_sh_r    <= dtr_sh_nxt;
      dtf_sh_r    <= dtf_sh_nxt;
      force_sh_r  <= force_sh_nxt;
      // The active copies take the shadows of the load clock, never a write
      // of that clock, so a load never sees a half-decoded write.
      if (i_load) begin
        psc_act_r   <= psc_sh_r;
        per_act_r   <= per_sh_r;
        cmp_act_r   <= cmp_sh_r;
        dtr_act_r   <= dtr_sh_r;
        dtf_act_r   <= dtf_sh_r;
        force_act_r <= force_sh_r;
      end
    end
  end

  assign o_req_rdata   = rdata;
  assign o_run         = run_r;
  assign o_mode_updown = mode_r;
  assign o_upd_sel     = upd_sel_r;
  assign o_sync_en     = sync_en_r;
  assign o_phase       = phase_r;
  assign o_phase_dir   = phase_dir_r;
  assign o_cnt_wr      = wr_cnt;
  assign o_cnt_wdata   = merged[CNT_W-1:0];
  assign o_cnt_wdir    = merged[PW_CNT_DIR];
  assign o_psc_act     = psc_act_r;
  assign o_period_act  = per_act_r;
  assign o_period_sh   = per_sh_r;
  assign o_rep         = rep_r;
  assign o_cmp_act     = cmp_act_r;
  assign o_force_act   = force_act_r;
  assign o_dt_rise_act = dtr_act_r;
  assign o_dt_fall_act = dtf_act_r;
  // An OUTEN write is never ERR, so its strobe skips the ERR decision: the
  // enable's path into the output flops stays short.
  assign o_en_wr       = i_req_valid && i_req_we && (byte_adr == PW_REG_OUTEN) && i_req_sel[0];
  assign o_en_wdata    = i_req_dat[PW_OUTEN_MOE];
  assign o_pol_wr      = wr_pol;
  assign o_pol_h_wdata = merged[PW_POL_H_LSB+:PW_PHASES];
  assign o_pol_l_wdata = merged[PW_POL_L_LSB+:PW_PHASES];
  assign o_irq         = irq_r;

`ifndef SYNTHESIS
  logic [$bits(
psc_act_r
)+$bits(
per_act_r
)+$bits(
cmp_act_r
)+$bits(
dtr_act_r
)+
         $bits(
dtf_act_r
)+$bits(
force_act_r
)-1:0] act_all;
  logic [$bits(
psc_act_r
)+$bits(
per_act_r
)+$bits(
cmp_act_r
)+$bits(
dtr_act_r
)+
         $bits(
dtf_act_r
)+$bits(
force_act_r
)-1:0] sh_all;
  assign act_all = {psc_act_r, per_act_r, cmp_act_r, dtr_act_r, dtf_act_r, force_act_r};
  assign sh_all  = {psc_sh_r, per_sh_r, cmp_sh_r, dtr_sh_r, dtf_sh_r, force_sh_r};

  // Shadow loads only at the update event (or while stopped), and then the
  // whole set at once from the shadows of the load clock.
  a_act_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_load |=> $stable(act_all));
  a_act_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load |=> (act_all == $past(sh_all)));
  a_load_cause :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load |-> (i_upd_event || !run_r));
  // The stored configuration is never the reserved update selection, and
  // the period never 0.
  a_upd_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) upd_sel_r != UPD_RESERVED);
  a_period_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (per_sh_r != '0) && (per_act_r != '0));
  // Configuration and the counter change only while stopped.
  a_cfg_stopped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (wr_cfg || wr_cnt) |-> !run_r);
  a_en_wr_accepted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_en_wr == (wr_outen && i_req_sel[0]));
  a_pol_disabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_pol |-> !i_moe);
  a_irq_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_irq == |(status_r & irq_en_r));
  // A status bit is set only by its event and held until a clear.
  a_status_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 1'b1 |=> ((status_r & ~$past(
      status_r | status_set
  )) == '0));
  a_status_sticky :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 1'b1 |=> ((~status_r & $past(
      status_r & ~status_clr
  )) == '0));
`endif

endmodule
