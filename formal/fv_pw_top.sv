// Formal wrapper of pw_pwm at its ports (pw_pwm specification, Verification,
// properties 3, 4 and 5), every input free: shadow loads only at the edge
// after an update event or a stopped clock, the update event derived here
// from the specification's time base; kill and MOE at the pins; exactly one
// ACK or ERR per strobe. CHECK 0 gives the cover points instead.
module fv_pw_top
  import pw_pkg::*;
#(
    parameter int unsigned CNT_W = 16,
    parameter int unsigned DT_W  = 10,
    parameter bit          CHECK = 1'b1
) (
    input logic        i_clk,
    input logic        i_rst_n,
    input logic        i_wb_cyc,
    input logic        i_wb_stb,
    input logic        i_wb_we,
    input logic [11:2] i_wb_adr,
    input logic [ 3:0] i_wb_sel,
    input logic [31:0] i_wb_dat,
    input logic        i_kill,
    input logic        i_sync_in
);
  // Offsets and encodings typed from the specification (Registers).
  localparam logic [11:2] ADR_OUTEN = 10'h002;
  localparam logic [1:0] UPD_Z = 2'd0;
  localparam logic [1:0] UPD_P = 2'd1;
  localparam logic [1:0] UPD_B = 2'd2;

  logic [31:0] wb_dat;
  logic        wb_ack;
  logic        wb_err;
  logic [ 2:0] pwm_h;
  logic [ 2:0] pwm_l;
  logic        sync_zero;
  logic        sync_peak;
  logic [ 2:0] edge_pulse;
  logic        irq;

  pw_pwm #(
      .CNT_W(CNT_W),
      .DT_W (DT_W)
  ) u_dut (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_wb_cyc   (i_wb_cyc),
      .i_wb_stb   (i_wb_stb),
      .i_wb_we    (i_wb_we),
      .i_wb_adr   (i_wb_adr),
      .i_wb_sel   (i_wb_sel),
      .i_wb_dat   (i_wb_dat),
      .o_wb_dat   (wb_dat),
      .o_wb_ack   (wb_ack),
      .o_wb_err   (wb_err),
      .o_pwm_h    (pwm_h),
      .o_pwm_l    (pwm_l),
      .o_sync_zero(sync_zero),
      .o_sync_peak(sync_peak),
      .o_edge     (edge_pulse),
      .o_irq      (irq),
      .i_kill     (i_kill),
      .i_sync_in  (i_sync_in)
  );

  // Formal-only initial value: every trace starts with a reset clock.
  logic first_clk_r = 1'b1;
  always_ff @(posedge i_clk) first_clk_r <= 1'b0;
  always_comb begin
    if (first_clk_r) assume (!i_rst_n);
  end

  // ------------------------------------------------------------ Wishbone
  // A request is a strobe clock without a response; the response is due in
  // the next clock, while the strobe is still there.
  logic strobe;
  logic resp;
  logic request;
  logic pending_r;
  assign strobe  = i_wb_cyc && i_wb_stb;
  assign resp    = wb_ack || wb_err;
  assign request = strobe && !resp;
  always_ff @(posedge i_clk) pending_r <= i_rst_n && request;

  // ------------------------------------------------------------ update event
  // From the time base's state as the specification defines it (Time base):
  // a tick, its step kind, the candidates of the mode and CFG.UPD, the
  // repetition counter at 0, and no sync load replacing the step.
  logic             run;
  logic             tick;
  logic             zero_step;
  logic             peak_step;
  logic             candidate;
  logic             upd_event;
  logic [CNT_W-1:0] cnt;
  logic [CNT_W-1:0] period;
  assign run    = u_dut.run;
  assign cnt    = u_dut.cnt;
  assign period = u_dut.period_act;
  always_comb begin
    tick      = run && (u_dut.u_timebase.psc_cnt_r == u_dut.psc_act);
    zero_step = 1'b0;
    peak_step = 1'b0;
    if (tick && !u_dut.mode_updown) begin
      zero_step = (cnt >= period);
      peak_step = !zero_step && ({1'b0, cnt} + 1'b1 == {1'b0, period});
    end else if (tick) begin
      peak_step = !u_dut.dir && ({1'b0, cnt} + 1'b1 >= {1'b0, period});
      zero_step = u_dut.dir && (cnt <= CNT_W'(1));
    end
    if (!u_dut.mode_updown) candidate = zero_step;
    else
      candidate = ((u_dut.upd_sel == UPD_Z) && zero_step) ||
          ((u_dut.upd_sel == UPD_P) && peak_step) ||
          ((u_dut.upd_sel == UPD_B) && (zero_step || peak_step));
    upd_event = candidate && (u_dut.rep_cnt == '0) && !(u_dut.sync_en && i_sync_in);
  end

  // Every active copy and its shadow, in one vector.
  localparam int unsigned ACT_W = PW_PSC_W + CNT_W + 3 * (CNT_W + 1) + 2 * DT_W + 6;
  logic [ACT_W-1:0] act_all;
  logic [ACT_W-1:0] sh_all;
  logic [ACT_W-1:0] act_all_r;
  logic [ACT_W-1:0] sh_all_r;
  logic             load_ok_r;
  assign act_all = {
    u_dut.u_regs.psc_act_r,
    u_dut.u_regs.per_act_r,
    u_dut.u_regs.cmp_act_r,
    u_dut.u_regs.dtr_act_r,
    u_dut.u_regs.dtf_act_r,
    u_dut.u_regs.force_act_r
  };
  assign sh_all = {
    u_dut.u_regs.psc_sh_r,
    u_dut.u_regs.per_sh_r,
    u_dut.u_regs.cmp_sh_r,
    u_dut.u_regs.dtr_sh_r,
    u_dut.u_regs.dtf_sh_r,
    u_dut.u_regs.force_sh_r
  };

  // ------------------------------------------------------------ kill and MOE
  logic [2:0] act_h;
  logic [2:0] act_l;
  logic       moe;
  logic       moe_r;
  logic       kill_r;
  logic       set_ok_r;  // an OUTEN set with i_kill low in the clock before
  logic       reset_r;
  assign act_h = pwm_h ^ u_dut.pol_h;
  assign act_l = pwm_l ^ u_dut.pol_l;
  assign moe   = u_dut.moe;

  always_ff @(posedge i_clk) begin
    act_all_r <= act_all;
    sh_all_r <= sh_all;
    load_ok_r <= upd_event || !run;
    moe_r <= moe;
    kill_r <= i_kill;
    set_ok_r  <= request && i_wb_we && (i_wb_adr == ADR_OUTEN) && i_wb_sel[0] && i_wb_dat[0] &&
        !i_kill;
    reset_r <= !i_rst_n;
  end

  always_comb begin
    if (!first_clk_r && i_rst_n) begin
      if (CHECK) begin
        // 5: one ACK or ERR per strobe, in the clock after the request, none
        // without a strobe. Invariant: the front end's response flops are
        // the wrapper's pending request.
        a_ack_err_excl : assert (!(wb_ack && wb_err));
        a_resp_exact : assert (resp == (pending_r && strobe));
        if (!reset_r) begin
          a_inv_resp : assert ((u_dut.u_regif.ack_r || u_dut.u_regif.err_r) == pending_r);
        end
        a_inv_resp_excl : assert (!(u_dut.u_regif.ack_r && u_dut.u_regif.err_r));
        // 3: an active copy changes only at the edge after an update event
        // or a stopped clock, and there it takes the shadows. Invariants: the
        // time base's load is the specification's event, its prescaler count
        // never passes the active PSC, PERIOD is never 0, CFG.UPD never 3.
        a_inv_load : assert (u_dut.load == (upd_event || !run));
        a_inv_psc : assert (u_dut.u_timebase.psc_cnt_r <= u_dut.psc_act);
        a_inv_period : assert (period != '0 && u_dut.u_regs.per_sh_r != '0);
        a_inv_upd : assert (u_dut.upd_sel != pw_upd_e'(2'd3));
        if (!reset_r) begin
          if (act_all != act_all_r) begin
            a_load_only_at_event : assert (load_ok_r);
          end
          if (load_ok_r) begin
            a_load_takes_shadow : assert (act_all == sh_all_r);
          end
        end
        // 4: kill gives inactive outputs in the next clock; MOE 0 gives
        // inactive outputs; MOE rises only after a set with i_kill low.
        if (kill_r) begin
          a_kill_inactive : assert (act_h == '0 && act_l == '0 && !moe);
        end
        if (!moe) begin
          a_off_inactive : assert (act_h == '0 && act_l == '0);
        end
        if (moe && !moe_r && !reset_r) begin
          a_moe_rise : assert (set_ok_r);
        end
      end else begin
        c_ack : cover (wb_ack && pending_r);
        c_err : cover (wb_err);
        c_update_changes : cover (!reset_r && load_ok_r && act_all != act_all_r && run);
        c_kill_active : cover (kill_r && (act_h == '0) && moe_r);
        c_moe_rise : cover (moe && !moe_r);
        c_output_on : cover (act_h[0]);
      end
    end
  end

endmodule
