// Trigger unit: two comparator stages with their source enables, the
// sequencer, trip alignment, Nth-event counter, FORCE, the trigger mark and
// o_trig. Emits the cycle, trip and force records.
module rt_trigger
  import rt_pkg::*;
#(
    parameter int unsigned DATA_W = 16,
    parameter int unsigned ADDR_W = 4
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_arm,
    input  logic                  i_capturing,
    input  trig_cfg_t             i_cfg,
    input  logic                  i_cyc_valid,
    input  rec_t                  i_cyc_rec,
    input  logic                  i_trip_evt,
    input  logic                  i_force,
    output logic      [SRC_N-1:0] o_valid,
    output rec_t      [SRC_N-1:0] o_rec,
    output logic                  o_trig,
    output logic                  o_fired,
    output logic                  o_seq_armed
);

  // A trip event leaves the front end two clocks before a cycle closed in the
  // same sample leaves the checker (decoder and checker stages); delaying it
  // by as much puts both at the trigger stage together.
  localparam int unsigned TRIP_ALIGN = 2;
  localparam int unsigned CNT_W = $bits(i_cfg.count);
  localparam logic [CNT_W:0] CNT_MAX = {1'b0, {CNT_W{1'b1}}};
  localparam logic [CNT_W:0] CNT_ONE = (CNT_W + 1)'(1);

  // Trip alignment pipe.
  logic [TRIP_ALIGN-1:0] trip_pipe_r;
  logic [TRIP_ALIGN-1:0] trip_pipe_nxt;
  logic                  trip_aligned;

  // Stage inputs and events. Stage B (TRIG_CTRL and TRIG_*) feeds the counter;
  // stage A (TRIGA_*) only arms it, in sequence mode.
  logic                  cap;
  logic                  take;
  logic                  cyc_in;
  logic                  trip_in;
  logic                  match_cycle_hit;
  logic                  match_viol_hit;
  logic                  match_a_cycle_hit;
  logic                  match_a_viol_hit;
  logic                  b_cyc_evt;
  logic                  b_trip_evt;
  logic                  a_cyc_evt;
  logic                  a_trip_evt;
  logic                  seq_expired;
  // Events that reach the counter.
  logic                  cyc_evt;
  logic                  trip_evt;

  // Nth-event counter and firing.
  logic [     CNT_W-1:0] cnt_r;
  logic [     CNT_W-1:0] cnt_nxt;
  logic [     CNT_W-1:0] cnt_base;
  logic [       CNT_W:0] cnt_ext;
  logic [       CNT_W:0] cnt_sum;
  logic [       CNT_W:0] count_n;
  logic                  cyc_fire;
  logic                  trip_fire;
  logic                  force_fire;
  logic                  any_fire;
  logic                  fired_r;
  logic                  fired_nxt;
  logic                  trig_r;
  logic                  trig_nxt;

  // Output records: valids are control, payloads are not reset.
  logic [     SRC_N-1:0] valid_r;
  logic [     SRC_N-1:0] valid_nxt;
  rec_t                  cyc_rec_r;
  rec_t                  cyc_rec_nxt;
  logic                  trip_mark_r;
  logic                  trip_mark_nxt;

  rt_trig_match #(
      .DATA_W(DATA_W),
      .ADDR_W(ADDR_W)
  ) u_match (
      .i_cfg      (i_cfg.match),
      .i_rec      (i_cyc_rec),
      .o_cycle_hit(match_cycle_hit),
      .o_viol_hit (match_viol_hit)
  );

  rt_trig_match #(
      .DATA_W(DATA_W),
      .ADDR_W(ADDR_W)
  ) u_match_a (
      .i_cfg      (i_cfg.stage_a.match),
      .i_rec      (i_cyc_rec),
      .o_cycle_hit(match_a_cycle_hit),
      .o_viol_hit (match_a_viol_hit)
  );

  rt_trig_seq u_seq (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_seq_en  (i_cfg.seq_en),
      .i_window  (i_cfg.window),
      .i_take    (take),
      .i_a_cyc   (a_cyc_evt),
      .i_a_trip  (a_trip_evt),
      .i_b_cyc   (b_cyc_evt),
      .i_b_trip  (b_trip_evt),
      .o_cnt_cyc (cyc_evt),
      .o_cnt_trip(trip_evt),
      .o_expired (seq_expired),
      .o_armed   (o_seq_armed)
  );

  always_comb begin
    trip_pipe_nxt = {trip_pipe_r[TRIP_ALIGN-2:0], i_trip_evt};
    trip_aligned = trip_pipe_r[TRIP_ALIGN-1];

    // Nothing enters the stage in the ARM clock: the capture restarts after it.
    cap = i_capturing && !i_arm;
    cyc_in = i_cyc_valid && cap;
    trip_in = trip_aligned && cap;

    // Events are taken only before the trigger has fired.
    take = cap && !fired_r;
    b_cyc_evt = i_cyc_valid && take &&
                ((i_cfg.src_cycle && match_cycle_hit) || (i_cfg.src_viol && match_viol_hit));
    b_trip_evt = trip_aligned && take && i_cfg.src_trip;
    a_cyc_evt = i_cyc_valid && take &&
                ((i_cfg.stage_a.src_cycle && match_a_cycle_hit) ||
                 (i_cfg.stage_a.src_viol && match_a_viol_hit));
    a_trip_evt = trip_aligned && take && i_cfg.stage_a.src_trip;
  end

  always_comb begin
    // An expired window clears the count before this clock's events.
    cnt_base = seq_expired ? '0 : cnt_r;

    // The cycle is counted before the trip of the same clock. The compares are
    // one bit wider than the counter, so N = 0 never matches.
    cnt_ext = {1'b0, cnt_base};
    count_n = {1'b0, i_cfg.count};
    cyc_fire = cyc_evt && (cnt_ext + CNT_ONE == count_n);
    trip_fire = trip_evt && !cyc_fire && (cnt_ext + (CNT_W + 1)'(cyc_evt) + CNT_ONE == count_n);
    force_fire = i_force && cap && !fired_r && !cyc_fire && !trip_fire;
    any_fire = cyc_fire || trip_fire || force_fire;

    cnt_sum = cnt_ext + (CNT_W + 1)'(cyc_evt) + (CNT_W + 1)'(trip_evt);
    if (i_arm) begin
      cnt_nxt = '0;
    end else if (cnt_sum > CNT_MAX) begin
      cnt_nxt = CNT_MAX[CNT_W-1:0];
    end else begin
      cnt_nxt = cnt_sum[CNT_W-1:0];
    end

    fired_nxt            = !i_arm && (fired_r || any_fire);
    trig_nxt             = any_fire;

    valid_nxt            = '0;
    valid_nxt[SRC_CYCLE] = cyc_in;
    valid_nxt[SRC_TRIP]  = trip_in;
    valid_nxt[SRC_FORCE] = force_fire;

    cyc_rec_nxt          = cyc_rec_r;
    if (cyc_in) begin
      cyc_rec_nxt      = i_cyc_rec;
      cyc_rec_nxt.mark = cyc_fire;
    end
    trip_mark_nxt = trip_fire;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trip_pipe_r <= '0;
      cnt_r       <= '0;
      fired_r     <= 1'b0;
      trig_r      <= 1'b0;
      valid_r     <= '0;
    end else begin
      trip_pipe_r <= trip_pipe_nxt;
      cnt_r       <= cnt_nxt;
      fired_r     <= fired_nxt;
      trig_r      <= trig_nxt;
      valid_r     <= valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    cyc_rec_r   <= cyc_rec_nxt;
    trip_mark_r <= trip_mark_nxt;
  end

  // Event records carry only their kind and the mark; every other field is 0.
  always_comb begin
    o_rec                 = '0;
    o_rec[SRC_CYCLE]      = cyc_rec_r;
    o_rec[SRC_TRIP].kind  = KIND_TRIP;
    o_rec[SRC_TRIP].mark  = trip_mark_r;
    o_rec[SRC_FORCE].kind = KIND_FORCE;
    o_rec[SRC_FORCE].mark = 1'b1;
  end

  assign o_valid = valid_r;
  assign o_trig  = trig_r;
  assign o_fired = fired_r;

`ifndef SYNTHESIS
  logic [SRC_N-1:0] marked;
  always_comb begin
    for (int src = 0; src < SRC_N; src++) begin
      marked[src] = o_valid[src] && o_rec[src].mark;
    end
  end

  // One o_trig per arm: once fired, no further pulse until the next ARM.
  a_trig_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_fired && !i_arm) |=> !o_trig);
  // o_fired rises with o_trig.
  a_trig_fired :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_trig |-> o_fired);
  // The mark is on exactly one record, and only in the o_trig clock.
  a_mark_trig :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (marked != '0) |-> o_trig);
  a_trig_mark :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_trig |-> $onehot(marked));
  // Before firing, a step of the counter never reaches N without firing.
  a_cnt_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!i_arm && !fired_r && !any_fire && i_cfg.count != '0 && cnt_r < i_cfg.count)
    |-> (cnt_nxt < i_cfg.count));
  // ARM empties the stage and clears the trigger for the next clock.
  a_arm_clears :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_arm |=> (o_valid == '0 && !o_trig && !o_fired && cnt_r == '0));

  // Sequence mode, checked against a count kept apart from the sequencer:
  // the clocks since the last stage-A event taken since ARM. The
  // configuration is steady while capturing (the registers lock it).
  localparam int unsigned AGE_MAX = 32'hFFFF_FFFF;
  logic        a_seen_r;
  int unsigned a_age_r;
  logic        a_in_window;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_arm) begin
      a_seen_r <= 1'b0;
      a_age_r  <= 0;
    end else if (i_cfg.seq_en && (a_cyc_evt || a_trip_evt)) begin
      a_seen_r <= 1'b1;
      a_age_r  <= 1;
    end else if (a_age_r != AGE_MAX) begin
      a_age_r <= a_age_r + 1;
    end
  end
  assign a_in_window = a_seen_r && (i_cfg.window == '0 || a_age_r <= 32'(i_cfg.window));

  // A record that is a stage-A event is never counted as a stage-B event.
  a_seq_a_not_b :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cfg.seq_en |-> (!(a_cyc_evt && cyc_evt) && !(a_trip_evt && trip_evt)));
  // With sequence mode off every stage-B event is counted and nothing expires.
  a_seq_off :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_cfg.seq_en |-> (cyc_evt == b_cyc_evt && trip_evt == b_trip_evt && !seq_expired));
  // A stage-A event with the stage taking events in every clock since (the
  // window closes in any clock the stage takes no events).
  logic a_live_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !take) begin
      a_live_r <= 1'b0;
    end else if (i_cfg.seq_en && (a_cyc_evt || a_trip_evt)) begin
      a_live_r <= 1'b1;
    end
  end
  // A cycle or trip record fires only if a stage-A event came after the last
  // ARM, at most WINDOW clocks before it (any time with WINDOW 0), with the
  // stage taking events since; a trip record may also follow a stage-A cycle
  // record of its own clock.
  a_seq_cyc_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_cfg.seq_en && cyc_fire) |-> (a_live_r && a_in_window));
  a_seq_trip_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_cfg.seq_en && trip_fire) |-> ((a_live_r && a_in_window) || a_cyc_evt));
  // The firing record is a stage-B event.
  a_seq_cyc_is_b :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cyc_fire |-> b_cyc_evt);
  a_seq_trip_is_b :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) trip_fire |-> b_trip_evt);
  // In sequence mode a firing record saw the window open in its clock.
  a_seq_cyc_armed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_cfg.seq_en && cyc_fire) |-> o_seq_armed);
  a_seq_trip_armed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_cfg.seq_en && trip_fire) |-> (o_seq_armed || a_cyc_evt));
  // SEQ_ARMED exactly while the window is open, with the stage taking events.
  a_seq_armed_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_seq_armed == (i_cfg.seq_en && take && a_live_r && a_in_window));
  // o_fired holds from the o_trig pulse until ARM.
  a_fired_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_arm |=> (o_fired == ($past(
      o_fired
  ) || o_trig)));
`endif

endmodule
