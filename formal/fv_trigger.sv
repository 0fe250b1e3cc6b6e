// Formal wrapper of rt_trigger (doc/spec.rst, Trigger, Sequence mode): in
// sequence mode a cycle or trip record fires only if a stage-A event came at
// most WINDOW clocks before it (any time with WINDOW 0) and after the last
// ARM, and SEQ_ARMED shows exactly the open window. Stage-A and stage-B events
// are computed here from the comparator rules and the records at the ports.
module fv_trigger
  import rt_pkg::*;
#(
    parameter  int unsigned DATA_W = 16,
    parameter  int unsigned ADDR_W = 4,
    localparam int unsigned LANES  = DATA_W / 8
) (
    input logic      i_clk,
    input logic      i_rst_n,
    input logic      i_arm,
    input logic      i_capturing,
    input trig_cfg_t i_cfg,
    input logic      i_cyc_valid,
    input rec_t      i_cyc_rec,
    input logic      i_trip_evt,
    input logic      i_force
);

  localparam int unsigned BYTE_W = 8;
  localparam int unsigned WIN_W = $bits(i_cfg.window);
  // Clocks since the last stage-A event, one bit wider than the window so
  // that it saturates above every window value.
  localparam int unsigned AGE_W = WIN_W + 1;
  localparam logic [AGE_W-1:0] AGE_MAX = '1;
  localparam logic [AGE_W-1:0] AGE_ONE = AGE_W'(1);
  localparam logic [WIN_W-1:0] WIN_ONE = WIN_W'(1);
  localparam logic [ADDR_W_MAX-1:0] ADDR_USED = ADDR_W_MAX'((64'd1 << ADDR_W) - 64'd1);
  localparam logic [DATA_W_MAX-1:0] DATA_USED = DATA_W_MAX'((64'd1 << DATA_W) - 64'd1);
  localparam logic [LANES_MAX-1:0] BE_USED = LANES_MAX'((1 << LANES) - 1);

  logic [SRC_N-1:0] valid;
  rec_t [SRC_N-1:0] rec;
  logic             trig;
  logic             fired;
  logic             seq_armed;

  rt_trigger #(
      .DATA_W(DATA_W),
      .ADDR_W(ADDR_W)
  ) u_dut (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_arm      (i_arm),
      .i_capturing(i_capturing),
      .i_cfg      (i_cfg),
      .i_cyc_valid(i_cyc_valid),
      .i_cyc_rec  (i_cyc_rec),
      .i_trip_evt (i_trip_evt),
      .i_force    (i_force),
      .o_valid    (valid),
      .o_rec      (rec),
      .o_trig     (trig),
      .o_fired    (fired),
      .o_seq_armed(seq_armed)
  );

  // The record payloads are not looked at beyond the marks.
  logic unused_rec;
  assign unused_rec = ^{rec, i_force};

  // Formal-only initial values: every trace starts with a reset clock, and
  // prev_run_r is i_rst_n of the previous clock.
  logic first_clk_r = 1'b1;
  logic prev_run_r = 1'b0;
  always_ff @(posedge i_clk) begin
    first_clk_r <= 1'b0;
    prev_run_r  <= i_rst_n;
  end

  // The environment. The register file locks the trigger configuration
  // while capturing and in the ARM pulse clock, and capture starts only in
  // the clock after ARM, so the configuration never changes in a clock that
  // follows a capturing clock. Fields above the used widths are zero (rt_pkg:
  // narrower builds leave the upper bits at zero).
  trig_cfg_t prev_cfg_r;
  logic      prev_capturing_r;
  always_ff @(posedge i_clk) begin
    prev_cfg_r       <= i_cfg;
    prev_capturing_r <= i_capturing;
  end

  always_comb begin
    if (first_clk_r) begin
      assume (!i_rst_n);
    end else if (prev_capturing_r) begin
      e_cfg_steady : assume (i_cfg == prev_cfg_r);
    end
    assume ((i_cfg.match.aval & ~ADDR_USED) == '0);
    assume ((i_cfg.match.amask & ~ADDR_USED) == '0);
    assume ((i_cfg.match.dval & ~DATA_USED) == '0);
    assume ((i_cfg.match.dmask & ~DATA_USED) == '0);
    assume ((i_cfg.stage_a.match.aval & ~ADDR_USED) == '0);
    assume ((i_cfg.stage_a.match.amask & ~ADDR_USED) == '0);
    assume ((i_cfg.stage_a.match.dval & ~DATA_USED) == '0);
    assume ((i_cfg.stage_a.match.dmask & ~DATA_USED) == '0);
    assume ((i_cyc_rec.addr & ~ADDR_USED) == '0);
    assume ((i_cyc_rec.data & ~DATA_USED) == '0);
    assume ((i_cyc_rec.be & ~BE_USED) == '0);
  end

  // ------------------------------------------------------------ stage events
  // One comparator set on a cycle record, from the spec's rules: address
  // under its mask, data by byte lane (a masked lane the cycle did not carry
  // fails), kind, and the violation mask.
  function automatic logic spec_cycle_hit(match_cfg_t cfg, rec_t cyc);
    logic addr_ok;
    logic data_ok;
    logic kind_ok;
    logic [BYTE_W-1:0] lane_mask;
    addr_ok = (cyc.addr & cfg.amask) == (cfg.aval & cfg.amask);
    data_ok = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      lane_mask = cfg.dmask[lane*BYTE_W+:BYTE_W];
      if (lane_mask != '0) begin
        if (!cyc.be[lane] ||
            ((cyc.data[lane*BYTE_W+:BYTE_W] & lane_mask) !=
             (cfg.dval[lane*BYTE_W+:BYTE_W] & lane_mask))) begin
          data_ok = 1'b0;
        end
      end
    end
    kind_ok = ((cyc.kind == KIND_READ) && cfg.kind_rd) || ((cyc.kind == KIND_WRITE) && cfg.kind_wr);
    return addr_ok && data_ok && kind_ok;
  endfunction

  function automatic logic spec_viol_hit(match_cfg_t cfg, rec_t cyc);
    return (cyc.viol & cfg.vmask) != '0;
  endfunction

  // The trip event reaches the trigger stage two clocks after it leaves the
  // front end (Pipeline and latencies).
  logic [1:0] trip_dly_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trip_dly_r <= '0;
    end else begin
      trip_dly_r <= {trip_dly_r[0], i_trip_evt};
    end
  end

  // Events are taken while capturing, not in the ARM clock, and before the
  // trigger has fired.
  logic take;
  logic cyc_at_stage;
  logic trip_at_stage;
  logic a_cyc;
  logic a_trip;
  logic b_cyc;
  logic b_trip;
  logic a_evt;
  assign take = i_capturing && !i_arm && !fired;
  assign cyc_at_stage = i_cyc_valid && take;
  assign trip_at_stage = trip_dly_r[1] && take;
  assign a_cyc = cyc_at_stage && ((i_cfg.stage_a.src_cycle && spec_cycle_hit(
      i_cfg.stage_a.match, i_cyc_rec
  )) || (i_cfg.stage_a.src_viol && spec_viol_hit(
      i_cfg.stage_a.match, i_cyc_rec
  )));
  assign a_trip = trip_at_stage && i_cfg.stage_a.src_trip;
  assign b_cyc = cyc_at_stage && ((i_cfg.src_cycle && spec_cycle_hit(
      i_cfg.match, i_cyc_rec
  )) || (i_cfg.src_viol && spec_viol_hit(
      i_cfg.match, i_cyc_rec
  )));
  assign b_trip = trip_at_stage && i_cfg.src_trip;
  assign a_evt = i_cfg.seq_en && (a_cyc || a_trip);

  // fired as the ports show it: o_trig pulses once per arm and o_fired holds
  // from that pulse until ARM.
  logic seen_trig_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_arm) begin
      seen_trig_r <= 1'b0;
    end else if (trig) begin
      seen_trig_r <= 1'b1;
    end
  end

  // ------------------------------------------------------ window, two views
  // The spec's window as a count down from WINDOW, the form the proof of the
  // SEQ_ARMED port against it needs (see formal/trigger.sby).
  logic             m_armed_r;
  logic [WIN_W-1:0] m_left_r;
  logic             m_last_open;
  assign m_last_open = m_armed_r && (i_cfg.window != '0) && (m_left_r == WIN_ONE);
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      m_armed_r <= 1'b0;
      m_left_r  <= '0;
    end else begin
      m_armed_r <= take && i_cfg.seq_en && (a_evt || (m_armed_r && !m_last_open));
      if (a_evt) begin
        m_left_r <= i_cfg.window;
      end else if (m_armed_r && (i_cfg.window != '0)) begin
        m_left_r <= m_left_r - WIN_ONE;
      end
    end
  end

  // The property's view: the clocks since the last stage-A event, whether one
  // came since the last ARM, and whether one came with the stage taking
  // events in every clock since.
  logic [AGE_W-1:0] age_r;
  logic             a_since_arm_r;
  logic             a_live_r;
  logic             prev_take_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      age_r         <= AGE_MAX;
      a_since_arm_r <= 1'b0;
      a_live_r      <= 1'b0;
      prev_take_r   <= 1'b0;
    end else begin
      prev_take_r <= take;
      if (a_evt) begin
        age_r <= AGE_ONE;
      end else if (age_r != AGE_MAX) begin
        age_r <= age_r + AGE_ONE;
      end
      if (i_arm) begin
        a_since_arm_r <= 1'b0;
      end else if (a_evt) begin
        a_since_arm_r <= 1'b1;
      end
      if (!take) begin
        a_live_r <= 1'b0;
      end else if (a_evt) begin
        a_live_r <= 1'b1;
      end
    end
  end

  logic age_in_window;
  logic win_since_arm;
  logic win_live;
  assign age_in_window = (i_cfg.window == '0) || (age_r <= AGE_W'(i_cfg.window));
  assign win_since_arm = a_since_arm_r && age_in_window;
  assign win_live = a_live_r && age_in_window;

  // What a firing record of this clock needs, checked when its mark shows in
  // the next clock.
  logic seq_r;
  logic win_since_arm_r;
  logic win_live_r;
  logic a_cyc_r;
  logic a_trip_r;
  logic b_cyc_r;
  logic b_trip_r;
  logic armed_port_r;
  always_ff @(posedge i_clk) begin
    seq_r           <= i_cfg.seq_en;
    win_since_arm_r <= win_since_arm;
    win_live_r      <= win_live;
    a_cyc_r         <= a_cyc;
    a_trip_r        <= a_trip;
    b_cyc_r         <= b_cyc;
    b_trip_r        <= b_trip;
    armed_port_r    <= seq_armed;
  end

  logic cyc_fired;
  logic trip_fired;
  assign cyc_fired  = prev_run_r && valid[SRC_CYCLE] && rec[SRC_CYCLE].mark;
  assign trip_fired = prev_run_r && valid[SRC_TRIP] && rec[SRC_TRIP].mark;

  // ------------------------------------------------------------ model check
  // SEQ_ARMED against the count-down view, by abc pdr.
  always_comb begin
    if (!first_clk_r) begin
      a_model_armed : assert (seq_armed == (m_armed_r && take));
    end
  end

  // --------------------------------------------------------------- properties
  always_comb begin
    if (!first_clk_r) begin
      // In sequence mode a firing cycle record had a stage-A event at most
      // WINDOW clocks before it, after the last ARM, with the stage taking
      // events in every clock since; a firing trip record also may follow a
      // stage-A cycle record of its own clock.
      if (cyc_fired && seq_r) begin
        a_seq_cyc_since_arm : assert (win_since_arm_r);
        a_seq_cyc_live : assert (win_live_r);
      end
      if (trip_fired && seq_r) begin
        a_seq_trip_since_arm : assert (win_since_arm_r || a_cyc_r);
        a_seq_trip_live : assert (win_live_r || a_cyc_r);
      end
      // The firing record is a stage-B event and not a stage-A event.
      if (cyc_fired) begin
        a_seq_cyc_is_b : assert (b_cyc_r && !(seq_r && a_cyc_r));
      end
      if (trip_fired) begin
        a_seq_trip_is_b : assert (b_trip_r && !(seq_r && a_trip_r));
      end
      // A firing record in sequence mode saw the window open in its clock
      // (the trip one possibly opened by the cycle record before it).
      if (cyc_fired && seq_r) begin
        a_seq_cyc_armed : assert (armed_port_r);
      end
      if (trip_fired && seq_r) begin
        a_seq_trip_armed : assert (armed_port_r || a_cyc_r);
      end
      // STATUS.SEQ_ARMED: 1 from the clock after a stage-A event to WINDOW
      // clocks after it while the stage takes events, else 0.
      a_seq_armed_window : assert (seq_armed == (i_cfg.seq_en && take && win_live));
      // o_fired holds from the o_trig pulse until ARM.
      a_seq_fired_port : assert (fired == (seen_trig_r || trig));
    end
  end

  // Invariants of the two views of the window, for the induction; they read
  // no state of the design.
  logic [AGE_W-1:0] lem_span;
  assign lem_span = AGE_W'(m_left_r) + age_r;
  always_comb begin
    if (!first_clk_r) begin
      if (m_armed_r) begin
        a_lem_armed_live : assert (a_live_r && a_since_arm_r && prev_take_r && i_cfg.seq_en);
      end
      if (m_armed_r && (i_cfg.window != '0)) begin
        // The count down is WINDOW + 1 - the clocks since the stage-A event.
        a_lem_left : assert ((m_left_r != '0) && (m_left_r <= i_cfg.window));
        a_lem_span : assert (lem_span == (AGE_W'(i_cfg.window) + AGE_ONE));
      end
      if (a_live_r) begin
        a_lem_live_take : assert (prev_take_r && a_since_arm_r && (age_r != '0));
        a_lem_live_armed : assert (m_armed_r == (i_cfg.seq_en && age_in_window));
      end
    end
  end

  // Reachability, for the cover task.
  always_comb begin
    if (!first_clk_r && prev_run_r) begin
      c_cyc_fire_at_window :
      cover (cyc_fired && seq_r && (prev_cfg_r.window > 16'd3) &&
             (age_r == AGE_W'(prev_cfg_r.window) + AGE_ONE));
      c_cyc_fire_wide_window : cover (cyc_fired && seq_r && prev_cfg_r.window[WIN_W-1]);
      c_trip_after_a_cyc : cover (trip_fired && seq_r && a_cyc_r && !armed_port_r);
      c_cyc_fire_unlimited : cover (cyc_fired && seq_r && (prev_cfg_r.window == '0) && (age_r > 3));
      c_expired : cover (!seq_armed && take && i_cfg.seq_en && a_live_r && !age_in_window);
      c_rearm : cover (seq_armed && a_evt && (age_r > 1));
      c_fire_off : cover ((cyc_fired || trip_fired) && !seq_r);
    end
  end

endmodule
