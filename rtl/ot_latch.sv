// ot_trip trip latch: latched and cycle-by-cycle trip flags and o_trip, the
// clear and its refusal, sticky causes, first cause, trip count, interrupt.
module ot_latch
  import ot_pkg::*;
#(
    parameter int unsigned N_CH = 4
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic [      N_CH-1:0] i_qual,
    input  logic [      N_CH-1:0] i_mode,
    input  logic                  i_ext,
    input  logic                  i_ext_en,
    input  logic                  i_ext_mode,
    input  logic                  i_force,
    input  logic                  i_clear,
    input  logic                  i_cnt_clr,
    input  logic                  i_cycle,
    input  logic [      N_CH+1:0] i_irq_en,
    output logic                  o_trip,
    output logic                  o_lat,
    output logic                  o_cbc,
    output logic [        N_CH:0] o_live,
    output logic                  o_clr_refused,
    output logic [      N_CH+1:0] o_cause,
    output logic [OT_FIRST_W-1:0] o_first,
    output logic [  OT_CNT_W-1:0] o_count,
    output logic                  o_irq
);

  // Cause vector order inside the block: channels, then i_ext, then force.
  localparam int unsigned CAUSE_W = N_CH + 2;

  logic                  lat_r;
  logic                  lat_nxt;
  logic                  cbc_r;
  logic                  cbc_nxt;
  logic                  trip_r;
  logic                  trip_nxt;
  logic                  clr_refused_r;
  logic                  clr_refused_nxt;
  logic [   CAUSE_W-1:0] cause_r;
  logic [   CAUSE_W-1:0] cause_nxt;
  logic [OT_FIRST_W-1:0] first_r;
  logic [OT_FIRST_W-1:0] first_nxt;
  logic [  OT_CNT_W-1:0] count_r;
  logic [  OT_CNT_W-1:0] count_nxt;
  logic [  OT_CNT_W-1:0] count_kept;
  logic                  irq_r;
  logic                  irq_nxt;

  logic                  ext_cause;
  logic [   CAUSE_W-1:0] causes;
  logic                  any_cause;
  logic                  lat_cause;
  logic                  cbc_cause;
  logic                  clr_ok;
  logic                  trip_rise;
  logic [OT_FIRST_W-1:0] first_code;

  always_comb begin
    ext_cause = i_ext && i_ext_en;
    causes = {i_force, ext_cause, i_qual};
    any_cause = |causes;
    lat_cause = |(i_qual & ~i_mode) || (ext_cause && (i_ext_mode == OT_MODE_LATCHED)) || i_force;
    cbc_cause = |(i_qual & i_mode) || (ext_cause && (i_ext_mode == OT_MODE_CBC));

    // A clear is refused while any cause holds, so o_trip cannot fall then.
    clr_ok = i_clear && !any_cause;
    lat_nxt = lat_cause || (lat_r && !clr_ok);
    cbc_nxt = cbc_cause || (cbc_r && !i_cycle && !clr_ok);
    trip_nxt = lat_nxt || cbc_nxt;
    trip_rise = trip_nxt && !trip_r;

    clr_refused_nxt = clr_refused_r;
    if (clr_ok) clr_refused_nxt = 1'b0;
    else if (i_clear) clr_refused_nxt = 1'b1;

    cause_nxt  = (clr_ok ? '0 : cause_r) | causes;

    // The lowest-numbered cause of the clock wins.
    first_code = OT_FIRST_NONE;
    if (i_force) first_code = OT_FIRST_FORCE;
    if (ext_cause) first_code = OT_FIRST_EXT;
    for (int c = N_CH - 1; c >= 0; c--) begin
      if (i_qual[c]) first_code = OT_FIRST_CH0 + OT_FIRST_W'(c);
    end
    first_nxt = first_r;
    if (clr_ok) first_nxt = OT_FIRST_NONE;
    else if (first_r == OT_FIRST_NONE) first_nxt = first_code;

    // A count clear takes effect first, so a rise in its clock counts.
    count_kept = i_cnt_clr ? '0 : count_r;
    count_nxt  = count_kept;
    if (trip_rise && (count_kept != OT_CNT_MAX)) count_nxt = count_kept + 1'b1;

    irq_nxt = |(cause_nxt & i_irq_en);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lat_r         <= 1'b0;
      cbc_r         <= 1'b0;
      trip_r        <= 1'b0;
      clr_refused_r <= 1'b0;
      cause_r       <= '0;
      first_r       <= OT_FIRST_NONE;
      count_r       <= '0;
      irq_r         <= 1'b0;
    end else begin
      lat_r         <= lat_nxt;
      cbc_r         <= cbc_nxt;
      trip_r        <= trip_nxt;
      clr_refused_r <= clr_refused_nxt;
      cause_r       <= cause_nxt;
      first_r       <= first_nxt;
      count_r       <= count_nxt;
      irq_r         <= irq_nxt;
    end
  end

  assign o_trip        = trip_r;
  assign o_lat         = lat_r;
  assign o_cbc         = cbc_r;
  assign o_live        = {ext_cause, i_qual};
  assign o_clr_refused = clr_refused_r;
  assign o_cause       = cause_r;
  assign o_first       = first_r;
  assign o_count       = count_r;
  assign o_irq         = irq_r;

`ifndef SYNTHESIS
  a_trip_is_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_trip == (o_lat || o_cbc));
  // Every cause trips in the next clock, so o_trip never falls while one
  // holds.
  a_cause_trips :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) any_cause |=> o_trip);
  // o_trip never rises without a cause.
  a_no_trip_without_cause :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_trip && !any_cause |=> !o_trip);
  // The latched flag falls only on an accepted clear, the cycle-by-cycle
  // flag only at i_cycle or an accepted clear.
  a_lat_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lat && !clr_ok |=> o_lat);
  a_cbc_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cbc && !i_cycle && !clr_ok |=> o_cbc);
  // A clear while a cause holds changes nothing: flags, sticky causes, first
  // cause and count stay as they would without it; only the refusal shows.
  a_refused_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear && any_cause |=> o_trip
      && o_clr_refused && (o_lat || !$past(
      o_lat
  )) && (o_cbc || !$past(
      o_cbc
  ) || $past(
      i_cycle
  )) && ((o_cause & $past(
      o_cause
  )) == $past(
      o_cause
  )) && (($past(
      o_first
  ) == OT_FIRST_NONE) || (o_first == $past(
      o_first
  ))) && ($past(
      i_cnt_clr
  ) || (o_count >= $past(
      o_count
  ))));
  // An accepted clear ends the trip and the status (not the count).
  a_clear_accepted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) clr_ok |=> !o_trip && (o_cause == '0)
      && (o_first == OT_FIRST_NONE) && !o_clr_refused);
  // Sticky: without an accepted clear no cause bit falls, and each cause
  // sets its bit; no bit is set without its cause.
  a_cause_sticky :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !clr_ok |=> ((o_cause & $past(
      o_cause
  )) == $past(
      o_cause
  )));
  a_cause_sets :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 1'b1 |=> ((o_cause & $past(
      causes
  )) == $past(
      causes
  )));
  a_cause_by_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 1'b1 |=> ((o_cause & ~$past(
      o_cause | causes
  )) == '0));
  // The first cause changes only from none or on an accepted clear, and is
  // set together with the first cause bit.
  a_first_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_first != OT_FIRST_NONE) && !clr_ok |=> $stable(
      o_first
  ));
  a_first_with_cause :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_first == OT_FIRST_NONE) == (o_cause == '0));
  // o_irq follows the sticky causes and the enables of the same clock
  // (i_irq_en is the IRQ_EN register's next value).
  a_irq_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 1'b1 |=> (o_irq == |(o_cause & $past(
      i_irq_en
  ))));
  // The count steps by one on a rise only, and never wraps.
  a_count_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_cnt_clr |=> (o_count == $past(
      o_count
  )) || ((o_count == $past(
      o_count
  ) + 1'b1) && $past(
      trip_rise
  )));
  a_count_sat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_count == OT_CNT_MAX) && !i_cnt_clr |=> (o_count == OT_CNT_MAX));
  a_count_rise :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    trip_rise && (o_count != OT_CNT_MAX) && !i_cnt_clr |=> (o_count == $past(
      o_count
  ) + 1'b1));
`endif

endmodule
