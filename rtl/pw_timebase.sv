// pw_pwm time base: prescaler, counter and direction in up and up-down mode,
// software and sync loads, the zero and peak steps, the repetition counter
// and the update event that loads the active copies.
module pw_timebase
  import pw_pkg::*;
#(
    parameter int unsigned CNT_W = 16
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_run,
    input  logic                   i_mode_updown,
    input  pw_upd_e                i_upd_sel,
    input  logic                   i_sync_en,
    input  logic                   i_sync_in,
    input  logic    [   CNT_W-1:0] i_phase,
    input  logic                   i_phase_dir,
    input  logic                   i_cnt_wr,
    input  logic    [   CNT_W-1:0] i_cnt_wdata,
    input  logic                   i_cnt_wdir,
    input  logic    [PW_PSC_W-1:0] i_psc,
    input  logic    [   CNT_W-1:0] i_period,
    input  logic    [   CNT_W-1:0] i_period_sh,
    input  logic    [PW_REP_W-1:0] i_rep,
    output logic    [   CNT_W-1:0] o_cnt,
    output logic                   o_dir,
    output logic    [PW_REP_W-1:0] o_rep_cnt,
    output logic                   o_upd_event,
    output logic                   o_load,
    output logic                   o_sync_zero,
    output logic                   o_sync_peak
);

  if (CNT_W < PW_CNT_W_MIN || CNT_W > PW_CNT_W_MAX) begin : g_bad_cnt_w
    $fatal(1, "pw_timebase: CNT_W must be 8 to 16, not %0d", CNT_W);
  end

  localparam logic DIR_UP = 1'b0;
  localparam logic DIR_DOWN = 1'b1;

  logic [PW_PSC_W-1:0] psc_cnt_r;
  logic [PW_PSC_W-1:0] psc_cnt_nxt;
  logic [   CNT_W-1:0] cnt_r;
  logic [   CNT_W-1:0] cnt_nxt;
  logic                dir_r;
  logic                dir_nxt;
  logic [PW_REP_W-1:0] rep_cnt_r;
  logic [PW_REP_W-1:0] rep_cnt_nxt;
  logic                sync_zero_r;
  logic                sync_peak_r;

  logic                tick;
  logic                sync_load;
  logic                step;
  logic [     CNT_W:0] cnt_inc;
  logic                zero_cond;
  logic                peak_cond;
  logic                zero_step;
  logic                peak_step;
  logic                candidate;
  logic                upd_event;
  logic [   CNT_W-1:0] peak_value;

  always_comb begin
    tick      = i_run && (psc_cnt_r == i_psc);
    // A CNT write is accepted only while stopped, so it never meets a tick;
    // a load replaces the step of its clock.
    sync_load = i_sync_en && i_sync_in;
    step      = tick && !sync_load && !i_cnt_wr;
    cnt_inc   = {1'b0, cnt_r} + 1'b1;
    if (i_mode_updown) begin
      peak_cond = (dir_r == DIR_UP) && (cnt_inc >= {1'b0, i_period});
      zero_cond = (dir_r == DIR_DOWN) && (cnt_r <= CNT_W'(1));
    end else begin
      zero_cond = (cnt_r >= i_period);
      peak_cond = !zero_cond && (cnt_inc == {1'b0, i_period});
    end
    zero_step = step && zero_cond;
    peak_step = step && peak_cond;
    if (!i_mode_updown) candidate = zero_step;
    else begin
      unique case (i_upd_sel)
        UPD_ZERO: candidate = zero_step;
        UPD_PEAK: candidate = peak_step;
        // The reserved value is refused by the register file.
        UPD_BOTH, UPD_RESERVED: candidate = zero_step || peak_step;
      endcase
    end
    upd_event  = candidate && (rep_cnt_r == '0);
    // At an update at the peak the down half is counted with the new period.
    peak_value = upd_event ? i_period_sh : i_period;

    cnt_nxt    = cnt_r;
    dir_nxt    = dir_r;
    if (i_cnt_wr) begin
      cnt_nxt = i_cnt_wdata;
      dir_nxt = i_cnt_wdir;
    end else if (sync_load) begin
      cnt_nxt = i_phase;
      dir_nxt = i_phase_dir;
    end else if (step) begin
      if (zero_cond) begin
        cnt_nxt = '0;
        dir_nxt = DIR_UP;
      end else if (peak_cond && i_mode_updown) begin
        cnt_nxt = peak_value;
        dir_nxt = DIR_DOWN;
      end else if (i_mode_updown && (dir_r == DIR_DOWN)) begin
        cnt_nxt = cnt_r - 1'b1;
      end else begin
        cnt_nxt = cnt_inc[CNT_W-1:0];
        dir_nxt = DIR_UP;
      end
    end

    if (!i_run || tick || sync_load) psc_cnt_nxt = '0;
    else psc_cnt_nxt = psc_cnt_r + 1'b1;

    if (!i_run) rep_cnt_nxt = i_rep;
    else if (upd_event) rep_cnt_nxt = i_rep;
    else if (candidate) rep_cnt_nxt = rep_cnt_r - 1'b1;
    else rep_cnt_nxt = rep_cnt_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      psc_cnt_r   <= '0;
      cnt_r       <= '0;
      dir_r       <= DIR_UP;
      rep_cnt_r   <= '0;
      sync_zero_r <= 1'b0;
      sync_peak_r <= 1'b0;
    end else begin
      psc_cnt_r   <= psc_cnt_nxt;
      cnt_r       <= cnt_nxt;
      dir_r       <= dir_nxt;
      rep_cnt_r   <= rep_cnt_nxt;
      sync_zero_r <= zero_step;
      sync_peak_r <= peak_step;
    end
  end

  assign o_cnt       = cnt_r;
  assign o_dir       = dir_r;
  assign o_rep_cnt   = rep_cnt_r;
  assign o_upd_event = upd_event;
  assign o_load      = !i_run || upd_event;
  assign o_sync_zero = sync_zero_r;
  assign o_sync_peak = sync_peak_r;

`ifndef SYNTHESIS
  // The prescaler count never passes the active PSC (which changes only at a
  // tick or while stopped, when the count restarts).
  a_psc_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) psc_cnt_r <= i_psc);
  a_psc_stopped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_run |=> (psc_cnt_r == '0));
  // A sync pulse follows a tick and shows the value of its step.
  a_zero_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sync_zero |-> $past(
      tick
  ) && (cnt_r == '0) && (dir_r == DIR_UP));
  a_peak_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sync_peak |-> $past(tick));
  a_zero_peak_excl :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_sync_zero && o_sync_peak));
  // The counter changes only by a step at a tick or by a load.
  a_cnt_change :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !tick && !sync_load && !i_cnt_wr |=> $stable(
      cnt_r
  ) && $stable(
      dir_r
  ));
  // An update event only at a candidate step with the repetition count at 0.
  a_upd_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_upd_event |-> step && (zero_cond || peak_cond) && (rep_cnt_r == '0));
  // In up-down mode the counter never passes the period by counting: from a
  // value within the period it stays within it.
  a_updown_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_mode_updown && step && (cnt_r <= i_period) && !upd_event |=> (cnt_r <= $past(
      i_period
  )));
`endif

endmodule
