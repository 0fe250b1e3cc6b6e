// ot_trip comparator channel: the pin through cm_sync_2ff, enable and
// polarity, the blanking hold of the windows it is masked by, and a digital
// filter that qualifies F consecutive active clocks outside blanking.
module ot_channel
  import ot_pkg::*;
#(
    parameter int unsigned BLANK_N = 3
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_cmp,
    input  logic               i_en,
    input  logic               i_pol,
    input  logic [ OT_F_W-1:0] i_filt,
    input  logic [BLANK_N-1:0] i_mask,
    input  logic [BLANK_N-1:0] i_hold,
    output logic               o_qual
);

  logic              cmp_sync;
  logic              active;
  logic              held;
  logic              counted;
  // Consecutive active clocks outside blanking up to the clock before.
  logic [OT_F_W-1:0] run_r;
  logic [OT_F_W-1:0] run_nxt;
  logic              qual_r;
  logic              qual_nxt;
  // run_r + 1 without overflow, to compare with F.
  logic [  OT_F_W:0] run_incl;

  cm_sync_2ff #(
      .RESET_VAL(1'b0)
  ) u_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (i_cmp),
      .o_q    (cmp_sync)
  );

  always_comb begin
    active   = i_en && (cmp_sync ^ i_pol);
    held     = |(i_hold & i_mask);
    counted  = active && !held;
    run_incl = {1'b0, run_r} + 1'b1;
    run_nxt  = '0;
    if (counted) run_nxt = (run_r == OT_F_MAX) ? OT_F_MAX : run_r + 1'b1;
    qual_nxt = counted && (run_incl >= {1'b0, i_filt});
    // F = 0 bypasses the filter's flop: the synchronized sample qualifies in
    // its own clock, one clock ahead of F = 1.
    o_qual   = (i_filt == '0) ? counted : qual_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r  <= '0;
      qual_r <= 1'b0;
    end else begin
      run_r  <= run_nxt;
      qual_r <= qual_nxt;
    end
  end

`ifndef SYNTHESIS
  // The filter is held reset inside blanking and while inactive.
  a_held_resets :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !counted |=> (run_r == '0) && !qual_r);
  // The run counts clocks one at a time and saturates.
  a_run_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) counted |=> (run_r == ($past(
      run_r
  ) == OT_F_MAX ? OT_F_MAX : $past(
      run_r
  ) + 1'b1)));
  // Qualified only after F counted clocks (one for F = 0 and 1).
  a_qual_needs_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    qual_r |-> ({1'b0, run_r} >= {1'b0, $past(
      i_filt
  )}) && (run_r != '0));
  // Never a cause without an enabled, active, unblanked sample behind it.
  a_qual_has_sample :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_qual |-> ((i_filt == '0) ? counted : $past(
      counted
  )));

  // Latency through the filter, checked against an independent observer of
  // the counted clocks: F counted clocks in a row qualify in the clock after
  // the F-th (F = 0: in the same clock), whatever F was before.
  localparam logic [OT_F_W:0] OBS_RUN_MAX = {1'b0, OT_F_MAX};
  logic [OT_F_W:0] obs_run_r;
  logic [OT_F_W:0] obs_run_now;

  assign obs_run_now = counted ? ((obs_run_r == OBS_RUN_MAX) ? obs_run_r : obs_run_r + 1'b1) : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) obs_run_r <= '0;
    else obs_run_r <= obs_run_now;
  end

  a_filter_latency_f0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_filt == '0) && counted |-> o_qual);
  a_filter_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_filt != '0) && (obs_run_now >= {1'b0, i_filt}) |=> qual_r);
`endif

endmodule
