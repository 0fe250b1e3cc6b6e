// Unit bench of rt_trigger and rt_trig_match: a clock-by-clock reference model
// of the trigger from doc/spec.rst (Trigger, Sequence mode, Record sources,
// Pipeline and latencies), directed cases, random streams on fixed seeds, and
// compares of a stand-alone comparator set, byte lanes included.
// +test=match|lanes|directed|random|seq|seq_random|seq_off.
module tb_trigger
  import rt_pkg::*;
#(
    parameter int unsigned DATA_W = 16,
    parameter int unsigned ADDR_W = 4
);

  localparam int unsigned LANES = DATA_W / 8;
  localparam int unsigned WATCHDOG_CLOCKS = 400_000;
  // A trip event stands where a cycle closed in the same sample stands: two
  // clocks behind the front end (decoder and checker stages).
  localparam int unsigned TRIP_ALIGN = 2;
  localparam int unsigned HALF_PERIOD = 10;
  localparam int unsigned N_MAX = 255;

  localparam logic [ADDR_W_MAX-1:0] ADDR_ONES = ADDR_W_MAX'((2 ** ADDR_W) - 1);
  localparam logic [DATA_W_MAX-1:0] DATA_ONES = DATA_W_MAX'((64'd1 << DATA_W) - 1);
  localparam logic [LANES_MAX-1:0] LANE_ONES = LANES_MAX'((2 ** LANES) - 1);
  localparam viol_t VIOL_ONES = '1;

  // ---------------------------------------------------------------- DUT
  logic                  clk;
  logic                  rst_n;
  logic                  arm;
  logic                  capturing;
  trig_cfg_t             cfg;
  logic                  cyc_valid;
  rec_t                  cyc_rec;
  logic                  trip_evt;
  logic                  force_cmd;
  logic      [SRC_N-1:0] out_valid;
  rec_t      [SRC_N-1:0] out_rec;
  logic                  out_trig;
  logic                  out_fired;
  logic                  out_seq_armed;

  rt_trigger #(
      .DATA_W(DATA_W),
      .ADDR_W(ADDR_W)
  ) u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_arm      (arm),
      .i_capturing(capturing),
      .i_cfg      (cfg),
      .i_cyc_valid(cyc_valid),
      .i_cyc_rec  (cyc_rec),
      .i_trip_evt (trip_evt),
      .i_force    (force_cmd),
      .o_valid    (out_valid),
      .o_rec      (out_rec),
      .o_trig     (out_trig),
      .o_fired    (out_fired),
      .o_seq_armed(out_seq_armed)
  );

  // A second comparator set on its own, for the exhaustive and random compares.
  match_cfg_t match_cfg;
  rec_t       match_rec;
  logic       match_cycle_hit;
  logic       match_viol_hit;

  rt_trig_match #(
      .DATA_W(DATA_W),
      .ADDR_W(ADDR_W)
  ) u_match (
      .i_cfg      (match_cfg),
      .i_rec      (match_rec),
      .o_cycle_hit(match_cycle_hit),
      .o_viol_hit (match_viol_hit)
  );

  initial clk = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;

  longint unsigned watchdog_clocks;
  initial watchdog_clocks = 0;
  always @(posedge clk) begin
    watchdog_clocks <= watchdog_clocks + 1;
    if (watchdog_clocks > WATCHDOG_CLOCKS) $fatal(1, "watchdog: %0d clocks", WATCHDOG_CLOCKS);
  end

  // ---------------------------------------------------------------- checks
  int unsigned     checks;
  int unsigned     errors;
  longint unsigned clock_num;  // clock whose outputs were checked last

  function automatic void fail(string what);
    errors++;
    $error("clock %0d: %s", clock_num, what);
  endfunction

  function automatic void check_bit(string what, logic actual, logic expected);
    checks++;
    if (actual !== expected) fail($sformatf("%s: expected %0b, got %0b", what, expected, actual));
  endfunction

  // ---------------------------------------------------------------- reference model
  // Data compare by byte lane: a lane with no mask bit passes; a lane with
  // mask bits passes only if the cycle carried it and its masked bits equal
  // the value.
  function automatic logic model_data_ok(match_cfg_t mcfg, rec_t rec);
    logic [7:0] lane_mask;
    /*verilator unroll_disable*/
    for (int lane = 0; lane < LANES; lane++) begin
      lane_mask = mcfg.dmask[8*lane+:8];
      if (lane_mask != '0) begin
        if (!rec.be[lane]) return 1'b0;
        if ((rec.data[8*lane+:8] & lane_mask) != (mcfg.dval[8*lane+:8] & lane_mask)) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic logic model_cycle_hit(match_cfg_t mcfg, rec_t rec);
    logic addr_ok;
    logic data_ok;
    logic kind_ok;
    addr_ok = (rec.addr & mcfg.amask) == (mcfg.aval & mcfg.amask);
    data_ok = model_data_ok(mcfg, rec);
    kind_ok = (rec.kind == KIND_READ && mcfg.kind_rd) || (rec.kind == KIND_WRITE && mcfg.kind_wr);
    return addr_ok && data_ok && kind_ok;
  endfunction

  function automatic logic model_viol_hit(match_cfg_t mcfg, rec_t rec);
    return (rec.viol & mcfg.vmask) != '0;
  endfunction

  // Model state: events counted since ARM, fired, the trip alignment pipe,
  // and the sequencer: the window is open since an A event in clock
  // model_t_a.
  int unsigned                      model_count;
  logic                             model_fired;
  logic            [TRIP_ALIGN-1:0] model_trip_pipe;
  logic                             model_armed;
  longint unsigned                  model_t_a;
  // Expected registered outputs for the next clock.
  logic            [     SRC_N-1:0] exp_valid;
  rec_t            [     SRC_N-1:0] exp_rec;
  logic                             exp_trig;
  logic                             exp_fired;
  logic                             model_known;
  // o_seq_armed just before the rising edge that ends the clock: the value
  // of the clock whose inputs that edge takes, combinational or registered.
  logic                             seq_armed_sample;
  logic                             armed_log                  [longint unsigned];
  // +trace_from= / +trace_to=: print the model's view of those clocks.
  longint unsigned                  trace_from;
  longint unsigned                  trace_to;

  // Statistics of what the stimulus reached.
  int unsigned                      cov_fire_cycle;
  int unsigned                      cov_fire_trip;
  int unsigned                      cov_fire_force;
  int unsigned                      cov_force_dropped;
  int unsigned                      cov_same_clock;
  int unsigned                      cov_same_clock_trip_fires;
  int unsigned                      cov_same_clock_cycle_fires;
  int unsigned                      cov_n0_events;
  // Sequence mode.
  int unsigned                      cov_seq_fire;
  int unsigned                      cov_seq_expiry;
  int unsigned                      cov_seq_expiry_rearm;
  int unsigned                      cov_seq_restart;
  int unsigned                      cov_seq_b_unarmed;
  int unsigned                      cov_seq_ab_record;
  int unsigned                      cov_seq_edge;
  int unsigned                      cov_seq_a_cyc_b_trip;
  int unsigned                      cov_seq_b_cyc_a_trip;
  int unsigned                      cov_seq_force_armed;
  int unsigned                      cov_seq_close_armed;

  function automatic logic stage_a_cycle_event(trig_cfg_t tcfg, rec_t rec);
    return (tcfg.stage_a.src_cycle && model_cycle_hit(tcfg.stage_a.match, rec)) ||
        (tcfg.stage_a.src_viol && model_viol_hit(tcfg.stage_a.match, rec));
  endfunction

  function automatic logic stage_b_cycle_event(trig_cfg_t tcfg, rec_t rec);
    return (tcfg.src_cycle && model_cycle_hit(tcfg.match, rec)) ||
        (tcfg.src_viol && model_viol_hit(tcfg.match, rec));
  endfunction

  // One clock of the model, from the inputs of the current clock.
  function automatic void model_step();
    longint unsigned now;
    logic cap;
    logic taking;
    logic trip_stage;
    logic cyc_in;
    logic trip_in;
    logic cyc_a;
    logic cyc_b;
    logic trip_a;
    logic trip_b;
    logic cyc_counted;
    logic trip_counted;
    logic cyc_fire;
    logic trip_fire;
    logic force_fire;
    logic armed_now;
    int unsigned count_n;
    if (!rst_n) begin
      model_count = 0;
      model_fired = 1'b0;
      model_trip_pipe = '0;
      model_armed = 1'b0;
      exp_valid = '0;
      exp_trig = 1'b0;
      exp_fired = 1'b0;
      model_known = 1'b1;
      return;
    end
    now = clock_num;
    cap = capturing && !arm;
    // The stage takes events while capturing, outside the ARM clock and
    // before the trigger has fired; otherwise the sequencer waits for A.
    taking = cap && !model_fired;
    if (!taking) begin
      if (model_armed && model_known) cov_seq_close_armed++;
      model_armed = 1'b0;
    end else if (model_armed && cfg.window != 0 && now > model_t_a + cfg.window) begin
      // Expiry, before this clock's records are taken: the count is cleared.
      model_armed = 1'b0;
      model_count = 0;
      cov_seq_expiry++;
    end
    armed_now = cfg.seq_en && model_armed;
    if (now >= trace_from && now <= trace_to) begin
      $display(
          "trace %0d: rst %0b arm %0b cap %0b fired %0b cyc %0b trip_stage %0b force %0b seq %0b W %0d N %0d armed %0b t_a %0d count %0d o_seq_armed %0b",
          now, rst_n, arm, capturing, model_fired, cyc_valid, model_trip_pipe[TRIP_ALIGN-1],
          force_cmd, cfg.seq_en, cfg.window, cfg.count, armed_now, model_t_a, model_count,
          seq_armed_sample);
    end
    if (model_known) begin
      check_bit("o_seq_armed", seq_armed_sample, armed_now);
      armed_log[now] = seq_armed_sample;
    end

    trip_stage = model_trip_pipe[TRIP_ALIGN-1];
    cyc_in = cyc_valid && cap;
    trip_in = trip_stage && cap;
    cyc_b = cyc_in && stage_b_cycle_event(cfg, cyc_rec);
    trip_b = trip_in && cfg.src_trip;
    cyc_a = cyc_in && cfg.seq_en && stage_a_cycle_event(cfg, cyc_rec);
    trip_a = trip_in && cfg.seq_en && cfg.stage_a.src_trip;
    count_n = cfg.count;
    cyc_counted = 1'b0;
    trip_counted = 1'b0;
    cyc_fire = 1'b0;
    trip_fire = 1'b0;
    if (taking) begin
      // Records of one clock in order: the cycle, then the trip. An A event
      // arms (or re-arms) and is never counted as a B event.
      if (cyc_a) begin
        if (model_armed) cov_seq_restart++;
        if (cyc_b) cov_seq_ab_record++;
        if (!model_armed && cfg.window != 0 && model_count == 0 && now == model_t_a + cfg.window + 1)
          cov_seq_expiry_rearm++;
        model_armed = 1'b1;
        model_t_a   = now;
      end else begin
        cyc_counted = cyc_b && (!cfg.seq_en || model_armed);
        if (cyc_b && cfg.seq_en && !model_armed) cov_seq_b_unarmed++;
        if (cyc_counted && cfg.seq_en && cfg.window != 0 && now == model_t_a + cfg.window)
          cov_seq_edge++;
      end
      cyc_fire = cyc_counted && count_n != 0 && model_count + 1 == count_n;
      if (cyc_counted) model_count++;
      // After a firing cycle the trip is not taken; what it would do to the
      // count and the window is cleared with the fired state.
      if (trip_a) begin
        if (model_armed && !cyc_fire) cov_seq_restart++;
        if (trip_b && !cyc_fire) cov_seq_ab_record++;
        if (cyc_counted && !cyc_fire) cov_seq_b_cyc_a_trip++;
        model_armed = 1'b1;
        model_t_a   = now;
      end else begin
        trip_counted = trip_b && (!cfg.seq_en || model_armed);
        if (trip_b && cfg.seq_en && !model_armed && !cyc_fire) cov_seq_b_unarmed++;
        if (trip_counted && cyc_a) cov_seq_a_cyc_b_trip++;
      end
      trip_fire = trip_counted && !cyc_fire && count_n != 0 && model_count + 1 == count_n;
      if (trip_counted) model_count++;
    end
    force_fire = force_cmd && cap && !model_fired && !cyc_fire && !trip_fire;

    if (force_cmd && cap && !force_fire) cov_force_dropped++;
    if (cyc_fire) cov_fire_cycle++;
    if (trip_fire) cov_fire_trip++;
    if (force_fire) cov_fire_force++;
    if (force_fire && armed_now) cov_seq_force_armed++;
    if ((cyc_fire || trip_fire) && cfg.seq_en) cov_seq_fire++;
    if (cyc_counted && trip_counted) begin
      cov_same_clock++;
      if (trip_fire) cov_same_clock_trip_fires++;
      if (cyc_fire) cov_same_clock_cycle_fires++;
    end
    if (count_n == 0 && (cyc_counted || trip_counted)) cov_n0_events++;

    exp_valid[SRC_CYCLE] = cyc_in;
    exp_valid[SRC_TRIP] = trip_in;
    exp_valid[SRC_FORCE] = force_fire;
    exp_rec[SRC_CYCLE] = cyc_rec;
    exp_rec[SRC_CYCLE].mark = cyc_fire;
    exp_rec[SRC_TRIP] = '0;
    exp_rec[SRC_TRIP].kind = KIND_TRIP;
    exp_rec[SRC_TRIP].mark = trip_fire;
    exp_rec[SRC_FORCE] = '0;
    exp_rec[SRC_FORCE].kind = KIND_FORCE;
    exp_rec[SRC_FORCE].mark = 1'b1;
    exp_trig = cyc_fire || trip_fire || force_fire;

    if (arm) begin
      model_count = 0;
      model_fired = 1'b0;
      model_armed = 1'b0;
    end else if (!model_fired && exp_trig) begin
      model_fired = 1'b1;
    end
    exp_fired = model_fired;
    model_trip_pipe = {model_trip_pipe[TRIP_ALIGN-2:0], trip_evt};
  endfunction

  // Trigger pulses seen at the outputs: clock and the source of the marked record.
  typedef struct {
    longint unsigned clock;
    int src;
  } trig_seen_t;
  trig_seen_t trig_log[$];

  function automatic string rec_str(rec_t rec);
    return $sformatf(
        "kind %0d mark %0b be %0h addr %0h data %0h viol %0h",
        rec.kind,
        rec.mark,
        rec.be,
        rec.addr,
        rec.data,
        rec.viol
    );
  endfunction

  function automatic void check_outputs();
    int marked_src;
    if (!model_known) return;
    check_bit("o_trig", out_trig, exp_trig);
    check_bit("o_fired", out_fired, exp_fired);
    /*verilator unroll_disable*/
    for (int src = 0; src < SRC_N; src++) begin
      check_bit($sformatf("o_valid[%0d]", src), out_valid[src], exp_valid[src]);
      if (exp_valid[src] && out_valid[src] === 1'b1) begin
        // delta is the stamper's field; the trigger's own fields are compared.
        checks++;
        if (out_rec[src].kind !== exp_rec[src].kind || out_rec[src].mark !== exp_rec[src].mark ||
            out_rec[src].be !== exp_rec[src].be || out_rec[src].addr !== exp_rec[src].addr ||
            out_rec[src].data !== exp_rec[src].data || out_rec[src].viol !== exp_rec[src].viol) begin
          fail($sformatf(
               "o_rec[%0d]: expected %s, got %s", src, rec_str(exp_rec[src]), rec_str(out_rec[src])
               ));
        end
      end
    end
    if (out_trig === 1'b1) begin
      marked_src = -1;
      /*verilator unroll_disable*/
      for (int src = 0; src < SRC_N; src++) begin
        if (out_valid[src] === 1'b1 && out_rec[src].mark === 1'b1) marked_src = src;
      end
      trig_log.push_back('{clock: clock_num, src: marked_src});
    end
  endfunction

  // The model takes the inputs at each rising edge; the outputs registered at
  // that edge are checked at the falling edge. Stimulus changes inputs just
  // after the falling edge, so each value is held over exactly one rising edge.
  always @(negedge clk) begin
    #(HALF_PERIOD - 1);
    seq_armed_sample = out_seq_armed;
  end

  always @(posedge clk) begin
    model_step();
    clock_num <= clock_num + 1;
  end

  always @(negedge clk) check_outputs();

  task automatic tick();
    @(negedge clk);
    #1;
  endtask

  // ---------------------------------------------------------------- stimulus tasks
  function automatic rec_t make_cycle(rec_kind_e kind, int unsigned addr, int unsigned data,
                                      int unsigned viol);
    rec_t rec;
    rec = '0;
    rec.kind = kind;
    rec.be = (kind == KIND_READ) ? LANE_ONES : (kind == KIND_WRITE) ? LANE_ONES : '0;
    rec.addr = ADDR_W_MAX'(addr) & ADDR_ONES;
    rec.data = DATA_W_MAX'(data) & DATA_ONES;
    rec.viol = viol_t'(viol);
    return rec;
  endfunction

  function automatic trig_cfg_t make_cfg(logic src_cycle, logic src_viol, logic src_trip,
                                         logic kind_rd, logic kind_wr, int unsigned count_n,
                                         int unsigned aval, int unsigned amask, int unsigned dval,
                                         int unsigned dmask, int unsigned vmask);
    trig_cfg_t tcfg;
    tcfg = '0;
    tcfg.src_cycle = src_cycle;
    tcfg.src_viol = src_viol;
    tcfg.src_trip = src_trip;
    tcfg.count = 8'(count_n);
    tcfg.match.kind_rd = kind_rd;
    tcfg.match.kind_wr = kind_wr;
    tcfg.match.aval = ADDR_W_MAX'(aval) & ADDR_ONES;
    tcfg.match.amask = ADDR_W_MAX'(amask) & ADDR_ONES;
    tcfg.match.dval = DATA_W_MAX'(dval) & DATA_ONES;
    tcfg.match.dmask = DATA_W_MAX'(dmask) & DATA_ONES;
    tcfg.match.vmask = viol_t'(vmask);
    return tcfg;
  endfunction

  task automatic idle_inputs();
    arm = 1'b0;
    cyc_valid = 1'b0;
    trip_evt = 1'b0;
    force_cmd = 1'b0;
  endtask

  task automatic idle(int unsigned clocks);
    idle_inputs();
    /*verilator unroll_disable*/
    repeat (clocks) tick();
  endtask

  task automatic do_reset(int unsigned clocks);
    idle_inputs();
    rst_n = 1'b0;
    /*verilator unroll_disable*/
    repeat (clocks) tick();
    rst_n = 1'b1;
  endtask

  // ARM pulse with a new configuration, then capturing from the next clock on
  // (as the capture control enters PRE at the end of the ARM clock).
  task automatic arm_with(trig_cfg_t tcfg);
    idle_inputs();
    cfg = tcfg;
    arm = 1'b1;
    tick();
    arm = 1'b0;
    capturing = 1'b1;
  endtask

  // One cycle record in this clock, then a free clock (closes are two apart).
  // Returns the clock in which the record is presented.
  task automatic send_cycle(rec_t rec, output longint unsigned presented);
    idle_inputs();
    cyc_valid = 1'b1;
    cyc_rec   = rec;
    presented = clock_num;
    tick();
    cyc_valid = 1'b0;
    tick();
  endtask

  task automatic send_trip(output longint unsigned presented);
    idle_inputs();
    trip_evt  = 1'b1;
    presented = clock_num;
    tick();
    trip_evt = 1'b0;
    tick();
  endtask

  task automatic send_force(output longint unsigned presented);
    idle_inputs();
    force_cmd = 1'b1;
    presented = clock_num;
    tick();
    force_cmd = 1'b0;
  endtask

  // Hand-computed expectations, independent of the model.
  function automatic void expect_trigs(string name, int count_exp, longint unsigned clock_exp,
                                       int src_exp);
    checks++;
    if (trig_log.size() != count_exp) begin
      fail($sformatf("%s: %0d o_trig pulse(s), expected %0d", name, trig_log.size(), count_exp));
    end else if (count_exp == 1 && (trig_log[0].clock != clock_exp || trig_log[0].src != src_exp)) begin
      fail($sformatf(
           "%s: o_trig at clock %0d with source %0d marked, expected clock %0d source %0d",
           name,
           trig_log[0].clock,
           trig_log[0].src,
           clock_exp,
           src_exp
           ));
    end
    trig_log.delete();
  endfunction

  // ---------------------------------------------------------------- directed cases
  task automatic directed();
    longint unsigned t_first;
    longint unsigned t_second;
    longint unsigned t_third;
    longint unsigned t_unused;
    rec_t rec_rd;
    rec_t rec_wr;
    if (ADDR_W < 4 || DATA_W < 16) $fatal(1, "directed cases need ADDR_W >= 4 and DATA_W >= 16");

    // Reset state: nothing valid, not fired.
    do_reset(3);
    capturing = 1'b0;
    idle(2);
    check_bit("after reset: o_fired", out_fired, 1'b0);
    check_bit("after reset: o_trig", out_trig, 1'b0);

    // CYCLE source, address value/mask: 0x3 misses, 0x5 and 0xD (bit 3 masked off) hit.
    arm_with(make_cfg(1, 0, 0, 1, 1, 1, 'h5, 'h7, 0, 0, 0));
    trig_log.delete();
    send_cycle(make_cycle(KIND_READ, 'h3, 'h1111, 0), t_unused);
    send_cycle(make_cycle(KIND_READ, 'hD, 'h2222, 0), t_first);
    send_cycle(make_cycle(KIND_READ, 'h5, 'h3333, 0), t_unused);
    expect_trigs("address match", 1, t_first + 1, SRC_CYCLE);
    check_bit("address match: o_fired holds", out_fired, 1'b1);

    // Data value/mask: compare bits 7:4 only.
    arm_with(make_cfg(1, 0, 0, 1, 1, 1, 0, 0, 'h0050, 'h00F0, 0));
    send_cycle(make_cycle(KIND_WRITE, 'h1, 'h1234, 0), t_unused);
    send_cycle(make_cycle(KIND_WRITE, 'h1, 'hAB5C, 0), t_first);
    expect_trigs("data match", 1, t_first + 1, SRC_CYCLE);

    // Kind select.
    rec_rd = make_cycle(KIND_READ, 'h2, 'h0, 0);
    rec_wr = make_cycle(KIND_WRITE, 'h2, 'h0, 0);
    arm_with(make_cfg(1, 0, 0, 1, 0, 1, 0, 0, 0, 0, 0));
    send_cycle(rec_wr, t_unused);
    send_cycle(make_cycle(KIND_CS_ONLY, 'h2, 'h0, 0), t_unused);
    send_cycle(rec_rd, t_first);
    expect_trigs("kind read only", 1, t_first + 1, SRC_CYCLE);
    arm_with(make_cfg(1, 0, 0, 0, 1, 1, 0, 0, 0, 0, 0));
    send_cycle(rec_rd, t_unused);
    send_cycle(make_cycle(KIND_CS_ONLY, 'h2, 'h0, 0), t_unused);
    send_cycle(rec_wr, t_first);
    expect_trigs("kind write only", 1, t_first + 1, SRC_CYCLE);
    arm_with(make_cfg(1, 0, 0, 1, 1, 1, 0, 0, 0, 0, 0));
    send_cycle(make_cycle(KIND_CS_ONLY, 'h2, 'h0, 0), t_unused);
    send_cycle(make_cycle(KIND_CS_ONLY, 'h2, 'h0, 'h1FF), t_unused);
    expect_trigs("CS_ONLY never a cycle hit", 0, 0, 0);
    arm_with(make_cfg(1, 0, 0, 0, 0, 1, 0, 0, 0, 0, 0));
    send_cycle(rec_rd, t_unused);
    send_cycle(rec_wr, t_unused);
    expect_trigs("no kind enabled", 0, 0, 0);

    // VIOLATION source with a mask; a cycle hit alone does not fire it.
    arm_with(make_cfg(0, 1, 0, 1, 1, 1, 0, 0, 0, 0, 'h010));
    send_cycle(make_cycle(KIND_READ, 'h0, 'h0, 'h000), t_unused);
    send_cycle(make_cycle(KIND_READ, 'h0, 'h0, 'h004), t_unused);
    send_cycle(make_cycle(KIND_CS_ONLY, 'h0, 'h0, 'h014), t_first);
    expect_trigs("violation mask", 1, t_first + 1, SRC_CYCLE);

    // TRIP source alone: cycles are not events, the trip fires three clocks later.
    arm_with(make_cfg(0, 0, 1, 1, 1, 1, 0, 0, 0, 0, 'h1FF));
    send_cycle(make_cycle(KIND_READ, 'h0, 'h0, 'h1FF), t_unused);
    send_trip(t_first);
    idle(3);
    expect_trigs("trip source", 1, t_first + TRIP_ALIGN + 1, SRC_TRIP);

    // Trip alignment: a trip at clock j leaves with a cycle presented at j+2.
    arm_with(make_cfg(0, 0, 0, 1, 1, 0, 0, 0, 0, 0, 0));
    idle_inputs();
    trip_evt = 1'b1;
    t_first  = clock_num;
    tick();
    trip_evt = 1'b0;
    tick();
    cyc_valid = 1'b1;
    cyc_rec   = make_cycle(KIND_WRITE, 'h9, 'hBEEF, 0);
    tick();
    cyc_valid = 1'b0;
    check_bit("alignment: trip record with the cycle record", out_valid[SRC_TRIP], 1'b1);
    check_bit("alignment: cycle record", out_valid[SRC_CYCLE], 1'b1);
    idle(2);

    // All sources, N = 3: cycle event, trip event, cycle event.
    arm_with(make_cfg(1, 1, 1, 1, 1, 3, 'h4, 'hF, 0, 0, 'h001));
    send_cycle(make_cycle(KIND_READ, 'h4, 'h0, 0), t_unused);
    send_trip(t_unused);
    idle(2);
    send_cycle(make_cycle(KIND_READ, 'h5, 'h0, 'h001), t_first);
    expect_trigs("all sources, N = 3", 1, t_first + 1, SRC_CYCLE);

    // N = 2.
    arm_with(make_cfg(1, 0, 0, 1, 1, 2, 0, 0, 0, 0, 0));
    send_cycle(rec_rd, t_unused);
    send_cycle(rec_rd, t_first);
    send_cycle(rec_rd, t_unused);
    expect_trigs("N = 2", 1, t_first + 1, SRC_CYCLE);

    // N = 255: nothing at 254 events, fires on the 255th.
    arm_with(make_cfg(1, 0, 0, 1, 1, N_MAX, 0, 0, 0, 0, 0));
    /*verilator unroll_disable*/
    repeat (N_MAX - 1) send_cycle(rec_wr, t_unused);
    expect_trigs("N = 255, 254 events", 0, 0, 0);
    send_cycle(rec_wr, t_first);
    send_cycle(rec_wr, t_unused);
    expect_trigs("N = 255", 1, t_first + 1, SRC_CYCLE);

    // N = 0: 300 events never fire, FORCE does, once.
    arm_with(make_cfg(1, 1, 1, 1, 1, 0, 0, 0, 0, 0, 'h1FF));
    /*verilator unroll_disable*/
    repeat (300) send_cycle(make_cycle(KIND_READ, 'h1, 'h1, 'h1), t_unused);
    send_trip(t_unused);
    idle(3);
    expect_trigs("N = 0, events", 0, 0, 0);
    send_force(t_first);
    idle(1);
    expect_trigs("N = 0, FORCE", 1, t_first + 1, SRC_FORCE);
    send_force(t_unused);
    idle(1);
    expect_trigs("FORCE after firing is dropped", 0, 0, 0);

    // Same clock, N = 2 with none counted: the trip is the second event and fires.
    arm_with(make_cfg(1, 0, 1, 1, 1, 2, 0, 0, 0, 0, 0));
    trip_evt = 1'b1;
    tick();
    trip_evt = 1'b0;
    tick();
    cyc_valid = 1'b1;
    cyc_rec   = rec_rd;
    t_first   = clock_num;
    tick();
    cyc_valid = 1'b0;
    idle(2);
    expect_trigs("same clock, N-2 counted: trip fires", 1, t_first + 1, SRC_TRIP);

    // Same clock, N = 2 with one counted: the cycle fires, the trip record is unmarked.
    arm_with(make_cfg(1, 0, 1, 1, 1, 2, 0, 0, 0, 0, 0));
    send_cycle(rec_rd, t_unused);
    trip_evt = 1'b1;
    tick();
    trip_evt = 1'b0;
    tick();
    cyc_valid = 1'b1;
    cyc_rec   = rec_rd;
    t_first   = clock_num;
    tick();
    cyc_valid = 1'b0;
    check_bit("same clock, N-1: trip record present", out_valid[SRC_TRIP], 1'b1);
    check_bit("same clock, N-1: trip record unmarked", out_rec[SRC_TRIP].mark, 1'b0);
    idle(2);
    expect_trigs("same clock, N-1 counted: cycle fires", 1, t_first + 1, SRC_CYCLE);

    // Same clock, N = 1, the cycle is no event: the trip fires.
    arm_with(make_cfg(1, 0, 1, 1, 1, 1, 'h3, 'hF, 0, 0, 0));
    trip_evt = 1'b1;
    tick();
    trip_evt = 1'b0;
    tick();
    cyc_valid = 1'b1;
    cyc_rec   = make_cycle(KIND_READ, 'h2, 'h0, 0);
    t_first   = clock_num;
    tick();
    cyc_valid = 1'b0;
    idle(2);
    expect_trigs("same clock, cycle no event: trip fires", 1, t_first + 1, SRC_TRIP);

    // FORCE in the clock a cycle record fires is dropped.
    arm_with(make_cfg(1, 0, 0, 1, 1, 1, 0, 0, 0, 0, 0));
    cyc_valid = 1'b1;
    cyc_rec   = rec_rd;
    force_cmd = 1'b1;
    t_first   = clock_num;
    tick();
    idle(2);
    check_bit("FORCE with a firing cycle: no FORCE record later", out_valid[SRC_FORCE], 1'b0);
    expect_trigs("FORCE with a firing cycle", 1, t_first + 1, SRC_CYCLE);

    // FORCE in the clock a trip fires is dropped.
    arm_with(make_cfg(0, 0, 1, 1, 1, 1, 0, 0, 0, 0, 0));
    trip_evt = 1'b1;
    tick();
    trip_evt = 1'b0;
    tick();
    force_cmd = 1'b1;
    t_first   = clock_num;
    tick();
    idle(2);
    expect_trigs("FORCE with a firing trip", 1, t_first + 1, SRC_TRIP);

    // FORCE while not capturing is ignored and does not fire later.
    arm_with(make_cfg(0, 0, 0, 1, 1, 1, 0, 0, 0, 0, 0));
    capturing = 1'b0;
    send_force(t_unused);
    idle(3);
    expect_trigs("FORCE not capturing", 0, 0, 0);
    capturing = 1'b1;
    idle(3);
    expect_trigs("FORCE not capturing, later", 0, 0, 0);
    // FORCE in the ARM clock is ignored.
    cfg = make_cfg(0, 0, 0, 1, 1, 1, 0, 0, 0, 0, 0);
    arm = 1'b1;
    force_cmd = 1'b1;
    tick();
    idle(3);
    expect_trigs("FORCE in the ARM clock", 0, 0, 0);
    send_force(t_first);
    idle(1);
    expect_trigs("FORCE before firing", 1, t_first + 1, SRC_FORCE);

    // Not counting while not capturing: N = 2, a cycle and a trip event
    // reach the stage outside capture.
    arm_with(make_cfg(1, 0, 1, 1, 1, 2, 0, 0, 0, 0, 0));
    capturing = 1'b0;
    send_cycle(rec_rd, t_unused);
    send_trip(t_unused);
    idle(1);
    capturing = 1'b1;
    idle(2);
    send_cycle(rec_rd, t_unused);
    expect_trigs("no count outside capture", 0, 0, 0);
    send_cycle(rec_rd, t_first);
    expect_trigs("no count outside capture, second", 1, t_first + 1, SRC_CYCLE);
    // A trip that reaches the stage in a non-capturing clock gives no record.
    send_trip(t_unused);
    capturing = 1'b0;
    idle(1);
    check_bit("trip at the stage outside capture", out_valid[SRC_TRIP], 1'b0);
    idle(2);
    capturing = 1'b1;

    // Re-arm: o_fired clears in the clock after ARM; the count restarts.
    checks++;
    if (out_fired !== 1'b1) fail("re-arm: o_fired should still be high before ARM");
    arm_with(make_cfg(1, 0, 0, 1, 1, 2, 0, 0, 0, 0, 0));
    check_bit("re-arm: o_fired cleared", out_fired, 1'b0);
    send_cycle(rec_rd, t_unused);
    arm_with(make_cfg(1, 0, 0, 1, 1, 2, 0, 0, 0, 0, 0));
    send_cycle(rec_rd, t_first);
    send_cycle(rec_rd, t_second);
    expect_trigs("re-arm mid-count", 1, t_second + 1, SRC_CYCLE);
    // ARM in the firing clock's neighbourhood: a record in the ARM clock is dropped.
    cfg = make_cfg(1, 0, 0, 1, 1, 1, 0, 0, 0, 0, 0);
    arm = 1'b1;
    cyc_valid = 1'b1;
    cyc_rec = rec_rd;
    tick();
    idle_inputs();
    check_bit("record in the ARM clock dropped", out_valid[SRC_CYCLE], 1'b0);
    idle(1);
    expect_trigs("record in the ARM clock", 0, 0, 0);

    // Reset in the middle of a count clears it.
    arm_with(make_cfg(1, 0, 0, 1, 1, 2, 0, 0, 0, 0, 0));
    send_cycle(rec_rd, t_unused);
    do_reset(2);
    check_bit("reset: o_fired", out_fired, 1'b0);
    send_cycle(rec_rd, t_first);
    expect_trigs("reset cleared the count", 0, 0, 0);
    send_cycle(rec_rd, t_third);
    expect_trigs("after reset", 1, t_third + 1, SRC_CYCLE);
    // Reset clears fired and the trip pipe.
    trip_evt = 1'b1;
    tick();
    trip_evt = 1'b0;
    do_reset(1);
    idle(3);
    check_bit("reset: o_fired after fire", out_fired, 1'b0);
    idle(2);
  endtask

  // ---------------------------------------------------------------- random streams
  function automatic rec_t random_cycle(trig_cfg_t tcfg);
    rec_t rec;
    int unsigned pick;
    rec = '0;
    pick = $urandom_range(0, 9);
    rec.kind = (pick < 4) ? KIND_READ : (pick < 8) ? KIND_WRITE : KIND_CS_ONLY;
    if (rec.kind == KIND_READ) rec.be = LANE_ONES;
    else if (rec.kind == KIND_WRITE) rec.be = LANES_MAX'($urandom_range(1, (2 ** LANES) - 1));
    rec.addr = ADDR_W_MAX'($urandom()) & ADDR_ONES;
    rec.data = DATA_W_MAX'($urandom()) & DATA_ONES;
    // Often take the compared bits from the configuration, so hits are common.
    if ($urandom_range(0, 1) == 1) begin
      rec.addr = (tcfg.match.aval & tcfg.match.amask) | (rec.addr & ~tcfg.match.amask);
    end
    if ($urandom_range(0, 1) == 1) begin
      rec.data = (tcfg.match.dval & tcfg.match.dmask) | (rec.data & ~tcfg.match.dmask);
    end
    rec.viol = ($urandom_range(0, 2) == 0) ? viol_t'($urandom()) : '0;
    return rec;
  endfunction

  function automatic int unsigned random_mask(int unsigned width);
    case ($urandom_range(
        0, 4
    ))
      0: return 0;
      1: return 32'hFFFF_FFFF;
      2: return 32'h1 << $urandom_range(0, width - 1);
      default: return $urandom();
    endcase
  endfunction

  function automatic trig_cfg_t random_cfg();
    int unsigned count_n;
    case ($urandom_range(
        0, 9
    ))
      0: count_n = 0;
      1: count_n = N_MAX;
      2, 3: count_n = 1;
      4, 5: count_n = 2;
      default: count_n = $urandom_range(1, 12);
    endcase
    return make_cfg(
        $urandom_range(
            0, 1
        ),
        $urandom_range(
            0, 1
        ),
        $urandom_range(
            0, 1
        ),
        $urandom_range(
            0, 1
        ),
        $urandom_range(
            0, 1
        ),
        count_n,
        $urandom(),
        random_mask(
            ADDR_W
        ),
        $urandom(),
        random_mask(
            DATA_W
        ),
        random_mask(
            VIOL_W)
    );
  endfunction

  // stage_a_random: sequence mode stays off while stage A and the window take
  // random settings and records are drawn to hit either stage; the model is
  // release 1's, so any effect of stage A fails.
  task automatic random_streams(int unsigned episodes, logic stage_a_random);
    logic last_cyc;
    logic last_trip;
    logic trip_before_last;
    logic last_force;
    int unsigned length;
    do_reset(3);
    capturing = 1'b0;
    idle(2);
    /*verilator unroll_disable*/
    for (int unsigned episode = 0; episode < episodes; episode++) begin
      // The configuration only changes with an ARM, as the registers refuse
      // trigger writes while capturing.
      cfg = random_cfg();
      if (stage_a_random) begin
        cfg.stage_a = random_stage();
        cfg.window  = random_window();
      end
      idle_inputs();
      arm = 1'b1;
      // The ARM clock itself may carry anything; it must all be ignored.
      cyc_valid = $urandom_range(0, 3) == 0;
      cyc_rec = stage_a_random ? random_seq_cycle(cfg) : random_cycle(cfg);
      force_cmd = $urandom_range(0, 3) == 0;
      trip_evt = $urandom_range(0, 3) == 0;
      tick();
      last_cyc = cyc_valid;
      last_trip = trip_evt;
      trip_before_last = 1'b0;
      last_force = force_cmd;
      arm = 1'b0;
      capturing = 1'b1;
      length = $urandom_range(20, 400);
      /*verilator unroll_disable*/
      for (int unsigned clk_i = 0; clk_i < length; clk_i++) begin
        // Cycle records and trip events are each at least two clocks apart.
        // A trip two clocks back reaches the stage now: favour a cycle record
        // in the same clock, for the same-clock ordering rule.
        cyc_valid = !last_cyc && ($urandom_range(0, trip_before_last ? 7 : 2) != 0);
        cyc_rec   = stage_a_random ? random_seq_cycle(cfg) : random_cycle(cfg);
        trip_evt  = !last_trip && ($urandom_range(0, 5) == 0);
        force_cmd = !last_force && ($urandom_range(0, 60) == 0);
        if ($urandom_range(0, 80) == 0) capturing = !capturing;
        if ($urandom_range(0, 2000) == 0) begin
          rst_n = 1'b0;
          tick();
          rst_n = 1'b1;
        end else begin
          tick();
        end
        last_cyc = cyc_valid;
        trip_before_last = last_trip;
        last_trip = trip_evt;
        last_force = force_cmd;
      end
      // Between captures: not capturing, trips may still be in flight.
      capturing = $urandom_range(0, 3) == 0;
      cyc_valid = 1'b0;
      trip_evt  = 1'b0;
      force_cmd = 1'b0;
      /*verilator unroll_disable*/
      repeat ($urandom_range(0, 4)) tick();
    end
    $display("random: fires cycle %0d trip %0d force %0d, FORCE dropped %0d, same-clock %0d",
             cov_fire_cycle, cov_fire_trip, cov_fire_force, cov_force_dropped, cov_same_clock);
    $display("random: same-clock trip fires %0d, cycle fires %0d, N = 0 events %0d",
             cov_same_clock_trip_fires, cov_same_clock_cycle_fires, cov_n0_events);
    checks++;
    if (cov_fire_cycle == 0 || cov_fire_trip == 0 || cov_fire_force == 0 ||
        cov_force_dropped == 0 || cov_same_clock_trip_fires == 0 ||
        cov_same_clock_cycle_fires == 0 || cov_n0_events == 0) begin
      fail("random: a firing case was never reached; the stimulus is too weak");
    end
  endtask

  // ---------------------------------------------------------------- sequence mode: helpers
  function automatic stage_cfg_t make_stage(logic src_cycle, logic src_viol, logic src_trip,
                                            logic kind_rd, logic kind_wr, int unsigned aval,
                                            int unsigned amask, int unsigned dval,
                                            int unsigned dmask, int unsigned vmask);
    trig_cfg_t  tcfg;
    stage_cfg_t stage;
    tcfg = make_cfg(src_cycle, src_viol, src_trip, kind_rd, kind_wr, 0, aval, amask, dval, dmask,
                    vmask);
    stage.src_cycle = tcfg.src_cycle;
    stage.src_viol = tcfg.src_viol;
    stage.src_trip = tcfg.src_trip;
    stage.match = tcfg.match;
    return stage;
  endfunction

  function automatic trig_cfg_t with_seq(trig_cfg_t tcfg, stage_cfg_t stage, int unsigned window);
    trig_cfg_t scfg;
    scfg = tcfg;
    scfg.seq_en = 1'b1;
    scfg.window = 16'(window);
    scfg.stage_a = stage;
    return scfg;
  endfunction

  function automatic stage_cfg_t random_stage();
    trig_cfg_t  tcfg;
    stage_cfg_t stage;
    tcfg = random_cfg();
    stage.src_cycle = tcfg.src_cycle;
    stage.src_viol = tcfg.src_viol;
    stage.src_trip = tcfg.src_trip;
    stage.match = tcfg.match;
    return stage;
  endfunction

  function automatic logic [15:0] random_window();
    case ($urandom_range(
        0, 19
    ))
      0, 1: return 16'd0;
      2, 3: return 16'd1;
      4: return 16'd2;
      5: return 16'hFFFF;
      6, 7, 8: return 16'($urandom_range(13, 60));
      9: return 16'($urandom_range(61, 300));
      default: return 16'($urandom_range(3, 12));
    endcase
  endfunction

  // A cycle record drawn towards the compare bits of stage A or stage B; a
  // write often carries the lanes that the chosen data mask compares.
  function automatic rec_t random_seq_cycle(trig_cfg_t tcfg);
    rec_t rec;
    match_cfg_t target;
    logic [LANES_MAX-1:0] masked_lanes;
    int unsigned pick;
    target = ($urandom_range(0, 1) == 1) ? tcfg.stage_a.match : tcfg.match;
    rec = '0;
    pick = $urandom_range(0, 9);
    rec.kind = (pick < 4) ? KIND_READ : (pick < 8) ? KIND_WRITE : KIND_CS_ONLY;
    if (rec.kind == KIND_READ) rec.be = LANE_ONES;
    else if (rec.kind == KIND_WRITE) rec.be = LANES_MAX'($urandom_range(1, (2 ** LANES) - 1));
    masked_lanes = '0;
    /*verilator unroll_disable*/
    for (int lane = 0; lane < LANES; lane++) masked_lanes[lane] = target.dmask[8*lane+:8] != '0;
    if (rec.kind == KIND_WRITE && $urandom_range(0, 1) == 1) rec.be = rec.be | masked_lanes;
    rec.addr = ADDR_W_MAX'($urandom()) & ADDR_ONES;
    rec.data = DATA_W_MAX'($urandom()) & DATA_ONES;
    if ($urandom_range(0, 3) != 0) begin
      rec.addr = (target.aval & target.amask) | (rec.addr & ~target.amask);
    end
    if ($urandom_range(0, 3) != 0) begin
      rec.data = (target.dval & target.dmask) | (rec.data & ~target.dmask);
    end
    rec.viol = ($urandom_range(0, 2) == 0) ? viol_t'($urandom()) : '0;
    return rec;
  endfunction

  // ---------------------------------------------------------------- sequence mode: directed
  typedef enum int {
    EV_CYCLE,
    EV_TRIP,
    EV_FORCE,
    EV_STOP
  } ev_kind_e;

  typedef struct {
    int offset;
    ev_kind_e what;
    rec_t rec;
  } ev_t;

  ev_t script[$];
  longint unsigned script_base;
  longint unsigned script_arm_clock;
  int script_length;

  // Offsets are trigger-stage clocks from script_base: a cycle record at
  // offset o is presented in that clock; a trip at offset o reaches the stage
  // then (its event is TRIP_ALIGN clocks earlier); STOP drops capturing from
  // that clock on.
  function automatic void ev_cycle(int offset, rec_t rec);
    script.push_back('{offset: offset, what: EV_CYCLE, rec: rec});
  endfunction

  function automatic void ev_trip(int offset);
    script.push_back('{offset: offset, what: EV_TRIP, rec: '0});
  endfunction

  function automatic void ev_force(int offset);
    script.push_back('{offset: offset, what: EV_FORCE, rec: '0});
  endfunction

  function automatic void ev_stop(int offset);
    script.push_back('{offset: offset, what: EV_STOP, rec: '0});
  endfunction

  // ARM with the configuration, then play the script up to offset length.
  // Offset 0 is TRIP_ALIGN clocks after the first capturing clock, so that
  // every trip of the script enters the alignment delay while capturing.
  task automatic play(trig_cfg_t tcfg, int length);
    script_arm_clock = clock_num;
    arm_with(tcfg);
    trig_log.delete();
    script_base   = clock_num + TRIP_ALIGN;
    script_length = length;
    /*verilator unroll_disable*/
    for (int pos = -int'(TRIP_ALIGN); pos <= length; pos++) begin
      idle_inputs();
      foreach (script[idx]) begin
        if (script[idx].offset == pos && script[idx].what == EV_CYCLE) begin
          cyc_valid = 1'b1;
          cyc_rec   = script[idx].rec;
        end
        if (script[idx].offset == pos + int'(TRIP_ALIGN) && script[idx].what == EV_TRIP) begin
          trip_evt = 1'b1;
        end
        if (script[idx].offset == pos && script[idx].what == EV_FORCE) force_cmd = 1'b1;
        if (script[idx].offset == pos && script[idx].what == EV_STOP) capturing = 1'b0;
      end
      tick();
    end
    idle_inputs();
    tick();
    script.delete();
  endtask

  // Hand-computed expectations of a played script: the firing offset (-1:
  // none) and source, and the offsets where o_seq_armed is 1, as inclusive
  // ranges {from, to, from, to, ...}.
  task automatic expect_seq(string name, int fire_at, int src, int armed_ranges[$]);
    logic expected;
    longint unsigned clock;
    expect_trigs(name, (fire_at < 0) ? 0 : 1, script_base + longint'(fire_at) + 1, src);
    /*verilator unroll_disable*/
    for (int pos = -int'(TRIP_ALIGN); pos <= script_length; pos++) begin
      expected = 1'b0;
      /*verilator unroll_disable*/
      for (int idx = 0; idx + 1 < armed_ranges.size(); idx += 2) begin
        if (pos >= armed_ranges[idx] && pos <= armed_ranges[idx+1]) expected = 1'b1;
      end
      clock = script_base + longint'(pos);
      checks++;
      if (!armed_log.exists(clock)) fail($sformatf("%s: no o_seq_armed sample at %0d", name, pos));
      else if (armed_log[clock] !== expected) begin
        fail(
            $sformatf(
            "%s: o_seq_armed %0b at offset %0d, expected %0b", name, armed_log[clock], pos, expected
            ));
      end
    end
  endtask

  task automatic seq_directed();
    rec_t rec_a;
    rec_t rec_b;
    rec_t rec_n;
    rec_t rec_ab;
    rec_t rec_wr;
    rec_t rec_viol;
    trig_cfg_t cfg_b1;
    trig_cfg_t cfg_b2;
    trig_cfg_t cfg_b3;
    stage_cfg_t stage_a;
    int no_ranges[$];
    if (ADDR_W < 4 || DATA_W < 16) $fatal(1, "sequence cases need ADDR_W >= 4 and DATA_W >= 16");
    do_reset(3);
    capturing = 1'b0;
    idle(2);
    // Stage A: a cycle at address 1; stage B: a cycle at address 2; N from TRIG_CTRL.
    rec_a   = make_cycle(KIND_READ, 'h1, 'h0011, 0);
    rec_b   = make_cycle(KIND_READ, 'h2, 'h0022, 0);
    rec_n   = make_cycle(KIND_READ, 'h3, 'h0033, 0);
    stage_a = make_stage(1, 0, 0, 1, 1, 'h1, 'hF, 0, 0, 0);
    cfg_b1  = make_cfg(1, 0, 0, 1, 1, 1, 'h2, 'hF, 0, 0, 0);
    cfg_b2  = make_cfg(1, 0, 0, 1, 1, 2, 'h2, 'hF, 0, 0, 0);
    cfg_b3  = make_cfg(1, 0, 0, 1, 1, 3, 'h2, 'hF, 0, 0, 0);

    // A then B inside the window.
    ev_cycle(0, rec_a);
    ev_cycle(2, rec_n);
    ev_cycle(5, rec_b);
    play(with_seq(cfg_b1, stage_a, 10), 12);
    expect_seq("A then B inside the window", 5, SRC_CYCLE, '{1, 5});
    // B exactly WINDOW clocks after A counts.
    ev_cycle(0, rec_a);
    ev_cycle(10, rec_b);
    play(with_seq(cfg_b1, stage_a, 10), 14);
    expect_seq("B at the window edge", 10, SRC_CYCLE, '{1, 10});
    // One clock later it does not; a new A arms again.
    ev_cycle(0, rec_a);
    ev_cycle(11, rec_b);
    ev_cycle(13, rec_b);
    ev_cycle(15, rec_a);
    ev_cycle(17, rec_b);
    play(with_seq(cfg_b1, stage_a, 10), 20);
    expect_seq("B one clock past the window", 17, SRC_CYCLE, '{1, 10, 16, 17});
    // WINDOW 1: B in the clock after A only.
    ev_cycle(0, rec_a);
    ev_cycle(2, rec_b);
    ev_cycle(4, rec_a);
    ev_cycle(5, rec_b);
    play(with_seq(cfg_b1, stage_a, 1), 8);
    expect_seq("WINDOW 1", 5, SRC_CYCLE, '{1, 1, 5, 5});
    // B before any A is not counted.
    ev_cycle(0, rec_b);
    ev_cycle(2, rec_b);
    ev_cycle(4, rec_a);
    ev_cycle(6, rec_b);
    play(with_seq(cfg_b1, stage_a, 10), 9);
    expect_seq("B before any A", 6, SRC_CYCLE, '{5, 6});
    // A repeated: the window restarts from the new A, the count is kept.
    ev_cycle(0, rec_a);
    ev_cycle(2, rec_b);
    ev_cycle(6, rec_a);
    ev_cycle(12, rec_b);
    play(with_seq(cfg_b2, stage_a, 6), 15);
    expect_seq("A repeated: restart, count kept", 12, SRC_CYCLE, '{1, 12});
    // N = 3 inside one window.
    ev_cycle(0, rec_a);
    ev_cycle(2, rec_b);
    ev_cycle(4, rec_b);
    ev_cycle(6, rec_b);
    play(with_seq(cfg_b3, stage_a, 20), 9);
    expect_seq("N = 3 in one window", 6, SRC_CYCLE, '{1, 6});
    // N = 2 across an expiry: the count is cleared, two more B are needed.
    ev_cycle(0, rec_a);
    ev_cycle(2, rec_b);
    ev_cycle(8, rec_a);
    ev_cycle(10, rec_b);
    ev_cycle(12, rec_b);
    play(with_seq(cfg_b2, stage_a, 5), 15);
    expect_seq("N = 2 across an expiry", 12, SRC_CYCLE, '{1, 5, 9, 12});
    // An A in the expiry clock re-arms, after the count was cleared.
    ev_cycle(0, rec_a);
    ev_cycle(2, rec_b);
    ev_cycle(5, rec_a);
    ev_cycle(7, rec_b);
    ev_cycle(9, rec_b);
    play(with_seq(cfg_b2, stage_a, 4), 12);
    expect_seq("A in the expiry clock", 9, SRC_CYCLE, '{1, 4, 6, 9});
    // WINDOW 0: no limit.
    ev_cycle(0, rec_a);
    ev_cycle(300, rec_b);
    play(with_seq(cfg_b1, stage_a, 0), 303);
    expect_seq("WINDOW 0, B 300 clocks later", 300, SRC_CYCLE, '{1, 300});
    ev_cycle(0, rec_a);
    ev_cycle(100, rec_b);
    ev_cycle(4000, rec_b);
    play(with_seq(cfg_b2, stage_a, 0), 4002);
    expect_seq("WINDOW 0, N = 2", 4000, SRC_CYCLE, '{1, 4000});
    // The largest window.
    ev_cycle(0, rec_a);
    ev_cycle(65535, rec_b);
    play(with_seq(cfg_b1, stage_a, 16'hFFFF), 65537);
    expect_seq("WINDOW 0xFFFF at the edge", 65535, SRC_CYCLE, '{1, 65535});

    // A trip as A, a write as B.
    rec_wr = make_cycle(KIND_WRITE, 'h7, 'h1234, 0);
    ev_trip(0);
    ev_cycle(2, rec_b);
    ev_cycle(4, rec_wr);
    play(with_seq(
         make_cfg(1, 0, 0, 0, 1, 1, 0, 0, 0, 0, 0), make_stage(0, 0, 1, 1, 1, 0, 0, 0, 0, 0), 10),
         6);
    expect_seq("trip as A, write as B", 4, SRC_CYCLE, '{1, 4});
    // A violation as A: only the masked bits arm.
    rec_viol = make_cycle(KIND_CS_ONLY, 'h0, 'h0, 'h010);
    ev_cycle(0, make_cycle(KIND_READ, 'h1, 'h0, 'h004));
    ev_cycle(2, rec_b);
    ev_cycle(4, rec_viol);
    ev_cycle(7, rec_b);
    play(with_seq(cfg_b1, make_stage(0, 1, 0, 1, 1, 'h1, 'hF, 0, 0, 'h010), 10), 9);
    expect_seq("violation as A", 7, SRC_CYCLE, '{5, 7});
    // A record that is both A and B only arms, each time.
    rec_ab = make_cycle(KIND_READ, 'h3, 'h0, 0);
    ev_cycle(0, rec_ab);
    ev_cycle(2, rec_ab);
    ev_cycle(4, make_cycle(KIND_READ, 'h2, 'h0, 0));
    play(with_seq(
         make_cfg(
             1, 0, 0, 1, 1, 1, 'h2, 'h2, 0, 0, 0
         ),
         make_stage(
             1, 0, 0, 1, 1, 'h1, 'h1, 0, 0, 0
         ),
         10
         ), 6);
    expect_seq("record both A and B", 4, SRC_CYCLE, '{1, 4});
    // A trip that is both A and B only arms; a B cycle then fires.
    ev_trip(0);
    ev_trip(2);
    ev_cycle(4, rec_b);
    play(with_seq(
         make_cfg(1, 0, 1, 1, 1, 1, 'h2, 'hF, 0, 0, 0), make_stage(0, 0, 1, 1, 1, 0, 0, 0, 0, 0), 10
         ), 6);
    expect_seq("trip both A and B", 4, SRC_CYCLE, '{1, 4});
    // An A cycle and a B trip in the same clock: the trip is later and counts.
    ev_cycle(0, rec_a);
    ev_trip(0);
    play(with_seq(make_cfg(0, 0, 1, 1, 1, 1, 0, 0, 0, 0, 0), stage_a, 10), 3);
    expect_seq("A cycle and B trip in one clock", 0, SRC_TRIP, no_ranges);
    // The same with N = 2 and a B trip two clocks later.
    ev_cycle(0, rec_a);
    ev_trip(0);
    ev_trip(2);
    play(with_seq(make_cfg(0, 0, 1, 1, 1, 2, 0, 0, 0, 0, 0), stage_a, 10), 4);
    expect_seq("A cycle and B trip in one clock, N = 2", 2, SRC_TRIP, '{1, 2});
    // A B cycle and an A trip in the same clock, not armed before: the cycle
    // is not counted, the trip arms.
    ev_cycle(0, rec_b);
    ev_trip(0);
    ev_cycle(2, rec_b);
    play(with_seq(cfg_b1, make_stage(0, 0, 1, 1, 1, 0, 0, 0, 0, 0), 10), 4);
    expect_seq("B cycle and A trip in one clock", 2, SRC_CYCLE, '{1, 2});
    // Armed before: the cycle counts, then the trip restarts the window.
    ev_cycle(0, rec_a);
    ev_cycle(2, rec_b);
    ev_trip(2);
    ev_cycle(6, rec_b);
    play(with_seq(cfg_b2, make_stage(1, 0, 1, 1, 1, 'h1, 'hF, 0, 0, 0), 4), 8);
    expect_seq("B cycle and A trip in one clock, armed", 6, SRC_CYCLE, '{1, 6});

    // FORCE in sequence mode fires, armed or not.
    ev_force(1);
    ev_cycle(3, rec_a);
    ev_cycle(5, rec_b);
    play(with_seq(cfg_b1, stage_a, 10), 7);
    expect_seq("FORCE, not armed", 1, SRC_FORCE, no_ranges);
    ev_cycle(0, rec_a);
    ev_force(3);
    ev_cycle(5, rec_b);
    play(with_seq(cfg_b1, stage_a, 10), 7);
    expect_seq("FORCE while armed", 3, SRC_FORCE, '{1, 3});
    ev_cycle(0, rec_a);
    ev_cycle(2, rec_b);
    ev_force(2);
    play(with_seq(cfg_b1, stage_a, 10), 4);
    expect_seq("FORCE with a firing B", 2, SRC_CYCLE, '{1, 2});
    // N = 0: B events never fire, the window still opens.
    ev_cycle(0, rec_a);
    ev_cycle(2, rec_b);
    ev_cycle(4, rec_b);
    ev_force(6);
    play(with_seq(make_cfg(1, 0, 0, 1, 1, 0, 'h2, 'hF, 0, 0, 0), stage_a, 10), 8);
    expect_seq("N = 0", 6, SRC_FORCE, '{1, 6});

    // The window closes when capture stops, and in the ARM clock.
    ev_cycle(0, rec_a);
    ev_stop(3);
    ev_cycle(4, rec_b);
    play(with_seq(cfg_b1, stage_a, 0), 6);
    expect_seq("capture stopped while armed", -1, 0, '{1, 2});
    ev_cycle(0, rec_a);
    play(with_seq(cfg_b1, stage_a, 0), 3);
    expect_seq("armed before a new ARM", -1, 0, '{1, 3});
    ev_cycle(0, rec_b);
    play(with_seq(cfg_b1, stage_a, 0), 2);
    checks++;
    if (!armed_log.exists(script_arm_clock) || armed_log[script_arm_clock] !== 1'b0) begin
      fail("o_seq_armed in the ARM clock of a capture that was armed");
    end
    expect_seq("a new ARM closes the window", -1, 0, no_ranges);

    // Sequence mode off: stage A is not looked at.
    ev_cycle(0, rec_a);
    ev_cycle(2, rec_b);
    cfg_b1.stage_a = stage_a;
    cfg_b1.window  = 16'd5;
    play(cfg_b1, 4);
    expect_seq("SEQ_EN 0", 2, SRC_CYCLE, no_ranges);
    // Byte lanes in stage A: a lane-0 write never matches a lane-1 mask,
    // whatever the pins show; the lane-1 write arms.
    ev_cycle(0,
             '{
                 kind: KIND_WRITE,
                 mark: 1'b0,
                 be: 4'b0001,
                 addr: 16'h0,
                 data: 32'h0000_A5A5,
                 viol: '0,
                 delta: '0
             });
    ev_cycle(2, rec_b);
    ev_cycle(4,
             '{
                 kind: KIND_WRITE,
                 mark: 1'b0,
                 be: 4'b0010,
                 addr: 16'h0,
                 data: 32'h0000_A500,
                 viol: '0,
                 delta: '0
             });
    ev_cycle(6, rec_b);
    play(with_seq(
         make_cfg(
             1, 0, 0, 1, 0, 1, 'h2, 'hF, 0, 0, 0
         ),
         make_stage(
             1, 0, 0, 0, 1, 0, 0, 'hA500, 'hFF00, 0
         ),
         10
         ), 8);
    expect_seq("stage A byte lanes", 6, SRC_CYCLE, '{5, 6});
  endtask

  // ---------------------------------------------------------------- sequence mode: random
  task automatic seq_random(int unsigned episodes);
    logic last_cyc;
    logic last_trip;
    logic trip_before_last;
    logic last_force;
    int unsigned length;
    int unsigned stop_at;
    int unsigned quiet;
    do_reset(3);
    capturing = 1'b0;
    idle(2);
    quiet = 2;
    /*verilator unroll_disable*/
    for (int unsigned episode = 0; episode < episodes; episode++) begin
      // The trigger registers are locked while capturing: a new setting can
      // show only after two clocks without capturing (the request clock and
      // the ACK clock of its write); an ARM sooner keeps the last one.
      if (quiet >= 2) begin
        cfg = random_cfg();
        cfg.stage_a = random_stage();
        cfg.seq_en = $urandom_range(0, 5) != 0;
        cfg.window = random_window();
      end
      idle_inputs();
      arm = 1'b1;
      cyc_valid = $urandom_range(0, 3) == 0;
      cyc_rec = random_seq_cycle(cfg);
      force_cmd = $urandom_range(0, 3) == 0;
      trip_evt = $urandom_range(0, 3) == 0;
      tick();
      last_cyc = cyc_valid;
      last_trip = trip_evt;
      trip_before_last = 1'b0;
      last_force = force_cmd;
      arm = 1'b0;
      capturing = 1'b1;
      length = $urandom_range(20, 400);
      // Capture ends at most once (STOP or DONE); it restarts only with an ARM.
      stop_at = ($urandom_range(0, 3) == 0) ? $urandom_range(0, length) : length + 1;
      /*verilator unroll_disable*/
      for (int unsigned clk_i = 0; clk_i < length; clk_i++) begin
        cyc_valid = !last_cyc && ($urandom_range(0, trip_before_last ? 7 : 2) != 0);
        cyc_rec   = random_seq_cycle(cfg);
        trip_evt  = !last_trip && ($urandom_range(0, 4) == 0);
        force_cmd = !last_force && ($urandom_range(0, 120) == 0);
        if (clk_i == stop_at) capturing = 1'b0;
        if ($urandom_range(0, 3000) == 0) begin
          // Reset returns capture to IDLE: no capturing until the next ARM.
          rst_n = 1'b0;
          capturing = 1'b0;
          tick();
          rst_n = 1'b1;
        end else begin
          tick();
        end
        quiet = capturing ? 0 : quiet + 1;
        last_cyc = cyc_valid;
        trip_before_last = last_trip;
        last_trip = trip_evt;
        last_force = force_cmd;
      end
      // The next ARM comes while still capturing (the window may be open) or
      // after the capture ended; capturing never resumes without an ARM.
      if (capturing) capturing = $urandom_range(0, 2) == 0;
      cyc_valid = 1'b0;
      trip_evt  = 1'b0;
      force_cmd = 1'b0;
      /*verilator unroll_disable*/
      repeat ($urandom_range(
          0, 4
      )) begin
        tick();
        quiet = capturing ? 0 : quiet + 1;
      end
    end
    $display(
        "seq_random: fires %0d (cycle %0d trip %0d force %0d), expiries %0d, A in the expiry clock %0d",
        cov_seq_fire, cov_fire_cycle, cov_fire_trip, cov_fire_force, cov_seq_expiry,
        cov_seq_expiry_rearm);
    $display("seq_random: restarts %0d, B not armed %0d, A and B records %0d, B at the edge %0d",
             cov_seq_restart, cov_seq_b_unarmed, cov_seq_ab_record, cov_seq_edge);
    $display(
        "seq_random: A cycle + B trip %0d, B cycle + A trip %0d, FORCE armed %0d, closed armed %0d",
        cov_seq_a_cyc_b_trip, cov_seq_b_cyc_a_trip, cov_seq_force_armed, cov_seq_close_armed);
    checks++;
    if (cov_seq_fire == 0 || cov_seq_expiry == 0 || cov_seq_restart == 0 ||
        cov_seq_b_unarmed == 0 || cov_seq_ab_record == 0 || cov_seq_edge == 0 ||
        cov_seq_a_cyc_b_trip == 0 || cov_seq_b_cyc_a_trip == 0 || cov_seq_force_armed == 0 ||
        cov_seq_close_armed == 0 || cov_fire_trip == 0 || cov_fire_force == 0) begin
      fail("seq_random: a sequence case was never reached; the stimulus is too weak");
    end
  endtask

  // ---------------------------------------------------------------- byte lanes
  // The data compare as the spec's lane table reads, bit by bit: every mask
  // bit must sit on a carried lane and equal the value.
  function automatic logic table_data_ok(logic [LANES_MAX-1:0] be, logic [DATA_W_MAX-1:0] data,
                                         logic [DATA_W_MAX-1:0] dval, logic [DATA_W_MAX-1:0] dmask);
    /*verilator unroll_disable*/
    for (int bit_i = 0; bit_i < DATA_W; bit_i++) begin
      if (dmask[bit_i] && (!be[bit_i/8] || data[bit_i] != dval[bit_i])) return 1'b0;
    end
    return 1'b1;
  endfunction

  int unsigned lane_hits;
  int unsigned lane_misses;

  // One case by construction: each lane's mask class (0 no bit, 1 some bits,
  // 2 all eight) from pattern in base 3; differ_lane (-1: none) gets one masked
  // bit flipped; idle lanes show random data or the compared value.
  task automatic lane_case(string what, rec_kind_e kind, logic [LANES_MAX-1:0] be,
                           int unsigned pattern, int differ_lane, logic idle_shows_value);
    logic expected;
    logic [7:0] lane_mask;
    logic [7:0] lane_val;
    logic [7:0] lane_data;
    int unsigned code;
    int unsigned cls;
    match_cfg = '0;
    match_cfg.kind_rd = 1'b1;
    match_cfg.kind_wr = 1'b1;
    match_rec = '0;
    match_rec.kind = kind;
    match_rec.be = be;
    match_rec.addr = ADDR_W_MAX'($urandom()) & ADDR_ONES;
    expected = 1'b1;
    code = pattern;
    /*verilator unroll_disable*/
    for (int lane = 0; lane < LANES; lane++) begin
      cls = code % 3;
      code = code / 3;
      lane_mask = (cls == 0) ? 8'h00 : (cls == 2) ? 8'hFF : 8'($urandom_range(1, 254));
      lane_val = 8'($urandom());
      match_cfg.dmask[8*lane+:8] = lane_mask;
      match_cfg.dval[8*lane+:8] = lane_val;
      if (be[lane] || idle_shows_value)
        lane_data = (lane_val & lane_mask) | (8'($urandom()) & ~lane_mask);
      else lane_data = 8'($urandom());
      if (lane == differ_lane) lane_data = lane_data ^ (lane_mask & (~lane_mask + 8'd1));
      match_rec.data[8*lane+:8] = lane_data;
      if (cls != 0 && (!be[lane] || lane == differ_lane)) expected = 1'b0;
    end
    match_compare(what);
    check_bit($sformatf(
              "%s: be %0h dmask %0h dval %0h data %0h",
              what,
              be,
              match_cfg.dmask,
              match_cfg.dval,
              match_rec.data
              ), match_cycle_hit, expected);
    if (expected) lane_hits++;
    else lane_misses++;
  endtask

  task automatic lanes_tests(int unsigned vectors);
    int unsigned patterns;
    int unsigned code;
    logic expected;
    logic [DATA_W_MAX-1:0] low_bit;
    longint unsigned t_hit;
    longint unsigned t_unused;
    rec_t rec;
    lane_hits   = 0;
    lane_misses = 0;
    do_reset(2);
    patterns = 3 ** LANES;
    // Writes of every lane set, every mask class per lane, equal or one lane
    // differing, idle lanes random or showing the compared value.
    /*verilator unroll_disable*/
    for (int be_code = 1; be_code < (2 ** LANES); be_code++) begin
      /*verilator unroll_disable*/
      for (int unsigned pattern = 0; pattern < patterns; pattern++) begin
        /*verilator unroll_disable*/
        for (int differ = -1; differ < int'(LANES); differ++) begin
          code = pattern;
          if (differ >= 0) begin
            code = pattern / (3 ** differ);
            if (code % 3 == 0 || be_code[differ] == 1'b0) continue;
          end
          lane_case("write lanes", KIND_WRITE, LANES_MAX'(be_code), pattern, differ, 1'b0);
          lane_case("write lanes, idle lanes show the value", KIND_WRITE, LANES_MAX'(be_code),
                    pattern, differ, 1'b1);
        end
      end
    end
    // Reads carry every lane.
    /*verilator unroll_disable*/
    for (int unsigned pattern = 0; pattern < patterns; pattern++) begin
      /*verilator unroll_disable*/
      for (int differ = -1; differ < int'(LANES); differ++) begin
        if (differ >= 0 && (pattern / (3 ** differ)) % 3 == 0) continue;
        lane_case("read lanes", KIND_READ, LANE_ONES, pattern, differ, 1'b0);
      end
    end
    // Reads with every mask at DATA_W 8 and 16 (random masks at 32): the
    // masked bits equal, then the lowest masked bit flipped.
    /*verilator unroll_disable*/
    for (
        longint unsigned mask_i = 0;
        mask_i < ((DATA_W <= 16) ? (64'd1 << DATA_W) : 64'(vectors));
        mask_i++
    ) begin
      match_cfg = '0;
      match_cfg.kind_rd = 1'b1;
      match_cfg.dmask = (DATA_W <= 16) ? DATA_W_MAX'(mask_i) : DATA_W_MAX'($urandom()) & DATA_ONES;
      match_cfg.dval = DATA_W_MAX'($urandom()) & DATA_ONES;
      match_rec = '0;
      match_rec.kind = KIND_READ;
      match_rec.be = LANE_ONES;
      match_rec.data = ((match_cfg.dval & match_cfg.dmask) |
                        (DATA_W_MAX'($urandom()) & ~match_cfg.dmask)) & DATA_ONES;
      match_compare("read, every mask");
      check_bit($sformatf("read, mask %0h equal", match_cfg.dmask), match_cycle_hit, 1'b1);
      if (match_cfg.dmask != '0) begin
        low_bit = match_cfg.dmask & (~match_cfg.dmask + 1'b1);
        match_rec.data = match_rec.data ^ low_bit;
        match_compare("read, every mask, one bit differs");
        check_bit($sformatf("read, mask %0h one bit differs", match_cfg.dmask), match_cycle_hit,
                  1'b0);
      end
    end
    // Random writes and reads against the bitwise table.
    /*verilator unroll_disable*/
    for (int unsigned vec = 0; vec < vectors; vec++) begin
      match_cfg = '0;
      match_cfg.kind_rd = 1'b1;
      match_cfg.kind_wr = 1'b1;
      match_cfg.dmask = DATA_W_MAX'(random_mask(DATA_W)) & DATA_ONES;
      match_cfg.dval = DATA_W_MAX'($urandom()) & DATA_ONES;
      match_rec = '0;
      match_rec.kind = ($urandom_range(0, 3) == 0) ? KIND_READ : KIND_WRITE;
      match_rec.be = (match_rec.kind == KIND_READ) ? LANE_ONES :
          LANES_MAX'($urandom_range(1, (2 ** LANES) - 1));
      match_rec.data = DATA_W_MAX'($urandom()) & DATA_ONES;
      if ($urandom_range(0, 1) == 1) begin
        match_rec.data = (match_cfg.dval & match_cfg.dmask) | (match_rec.data & ~match_cfg.dmask);
      end
      expected = table_data_ok(match_rec.be, match_rec.data, match_cfg.dval, match_cfg.dmask);
      match_compare("random lanes");
      check_bit($sformatf(
                "random lanes: kind %0d be %0h dmask %0h dval %0h data %0h",
                match_rec.kind,
                match_rec.be,
                match_cfg.dmask,
                match_cfg.dval,
                match_rec.data
                ), match_cycle_hit, expected);
      if (expected) lane_hits++;
      else lane_misses++;
    end
    $display("lanes: %0d hits, %0d misses at DATA_W %0d", lane_hits, lane_misses, DATA_W);
    checks++;
    if (lane_hits == 0 || lane_misses == 0) fail("lanes: no hit or no miss");

    // Through rt_trigger, the specification's example (DATA_W 16 and up) or
    // its one-lane form at DATA_W 8.
    capturing = 1'b0;
    idle(2);
    if (LANES == 1) begin
      arm_with(make_cfg(1, 0, 0, 0, 1, 1, 0, 0, 'h5A, 'hFF, 0));
      rec = make_cycle(KIND_WRITE, 'h0, 'h5B, 0);
      send_cycle(rec, t_unused);
      rec.data = 'h5A;
      send_cycle(rec, t_hit);
      idle(1);
      expect_trigs("DATA_W 8 write, one lane", 1, t_hit + 1, SRC_CYCLE);
    end else begin
      // Lane 0 only with dmask 0x00FF compares the low byte.
      arm_with(make_cfg(1, 0, 0, 0, 1, 1, 0, 0, 'h0034, 'h00FF, 0));
      rec = make_cycle(KIND_WRITE, 'h0, 'h1235, 0);
      rec.be = LANES_MAX'(1);
      send_cycle(rec, t_unused);
      rec.data = 'h9934;
      send_cycle(rec, t_hit);
      idle(1);
      expect_trigs("lane 0 write, dmask 0x00FF", 1, t_hit + 1, SRC_CYCLE);
      // With 0xFF00 or 0xFFFF a lane-0 write never matches, whatever the
      // pins show on the high byte; a read compares the bits as sampled.
      arm_with(make_cfg(1, 0, 0, 1, 1, 1, 0, 0, 'h5A00, 'hFF00, 0));
      rec = make_cycle(KIND_WRITE, 'h0, 'h5A00, 0);
      rec.be = LANES_MAX'(1);
      send_cycle(rec, t_unused);
      send_cycle(rec, t_unused);
      idle(1);
      expect_trigs("lane 0 write, dmask 0xFF00", 0, 0, 0);
      rec = make_cycle(KIND_READ, 'h0, 'h5A77, 0);
      send_cycle(rec, t_hit);
      idle(1);
      expect_trigs("read, dmask 0xFF00", 1, t_hit + 1, SRC_CYCLE);
      arm_with(make_cfg(1, 0, 0, 1, 1, 1, 0, 0, 'h5A34, 'hFFFF, 0));
      rec = make_cycle(KIND_WRITE, 'h0, 'h5A34, 0);
      rec.be = LANES_MAX'(1);
      send_cycle(rec, t_unused);
      rec.be = LANES_MAX'(2);
      send_cycle(rec, t_unused);
      idle(1);
      expect_trigs("one-lane writes, dmask 0xFFFF", 0, 0, 0);
      rec.be = LANES_MAX'(3);
      send_cycle(rec, t_hit);
      idle(1);
      expect_trigs("two-lane write, dmask 0xFFFF", 1, t_hit + 1, SRC_CYCLE);
      arm_with(make_cfg(1, 0, 0, 1, 1, 1, 0, 0, 'h5A34, 'hFFFF, 0));
      rec = make_cycle(KIND_READ, 'h0, 'h5A34, 0);
      send_cycle(rec, t_hit);
      idle(1);
      expect_trigs("read, dmask 0xFFFF", 1, t_hit + 1, SRC_CYCLE);
    end
  endtask

  // ---------------------------------------------------------------- comparator set
  int unsigned match_vectors;

  task automatic match_compare(string what);
    logic exp_cycle;
    logic exp_viol;
    #1;
    exp_cycle = model_cycle_hit(match_cfg, match_rec);
    exp_viol  = model_viol_hit(match_cfg, match_rec);
    checks += 2;
    match_vectors++;
    if (match_cycle_hit !== exp_cycle || match_viol_hit !== exp_viol) begin
      fail($sformatf(
           "%s: cycle_hit %0b viol_hit %0b, expected %0b %0b; cfg aval %0h amask %0h dval %0h dmask %0h vmask %0h rd %0b wr %0b; rec %s",
           what,
           match_cycle_hit,
           match_viol_hit,
           exp_cycle,
           exp_viol,
           match_cfg.aval,
           match_cfg.amask,
           match_cfg.dval,
           match_cfg.dmask,
           match_cfg.vmask,
           match_cfg.kind_rd,
           match_cfg.kind_wr,
           rec_str(
               match_rec
           )
           ));
    end
  endtask

  task automatic match_tests(int unsigned vectors);
    logic [ADDR_W_MAX-1:0] bit_a;
    logic [DATA_W_MAX-1:0] bit_d;
    trig_cfg_t tcfg;
    match_vectors = 0;
    // Kind table at every kind code, with all compares open.
    /*verilator unroll_disable*/
    for (int kind_code = 0; kind_code < 8; kind_code++) begin
      /*verilator unroll_disable*/
      for (int enables = 0; enables < 4; enables++) begin
        match_cfg = '0;
        match_cfg.kind_rd = enables[0];
        match_cfg.kind_wr = enables[1];
        match_rec = '0;
        match_rec.kind = rec_kind_e'(kind_code);
        match_compare("kind table");
        checks++;
        if (match_cycle_hit !== ((kind_code == KIND_READ && enables[0]) ||
                                 (kind_code == KIND_WRITE && enables[1]))) begin
          fail($sformatf("kind table: kind %0d enables %0b", kind_code, enables));
        end
      end
    end
    // Every address bit: compared when masked in, ignored when masked out.
    /*verilator unroll_disable*/
    for (int bit_i = 0; bit_i < ADDR_W; bit_i++) begin
      bit_a = ADDR_W_MAX'(1) << bit_i;
      match_cfg = '0;
      match_cfg.kind_rd = 1'b1;
      match_cfg.aval = ADDR_W_MAX'($urandom()) & ADDR_ONES;
      match_cfg.amask = bit_a;
      match_rec = make_cycle(KIND_READ, match_cfg.aval, $urandom(), 0);
      match_compare("address bit, equal");
      check_bit($sformatf("address bit %0d equal", bit_i), match_cycle_hit, 1'b1);
      match_rec.addr = match_cfg.aval ^ bit_a;
      match_compare("address bit, differs");
      check_bit($sformatf("address bit %0d differs", bit_i), match_cycle_hit, 1'b0);
      match_rec.addr = match_cfg.aval ^ (~bit_a & ADDR_ONES);
      match_compare("address bit, others differ");
      check_bit($sformatf("address bit %0d, others differ", bit_i), match_cycle_hit, 1'b1);
      match_cfg.amask = ~bit_a & ADDR_ONES;
      match_rec.addr  = match_cfg.aval ^ bit_a;
      match_compare("address bit masked out");
      check_bit($sformatf("address bit %0d masked out", bit_i), match_cycle_hit, 1'b1);
    end
    /*verilator unroll_disable*/
    for (int bit_i = 0; bit_i < DATA_W; bit_i++) begin
      bit_d = DATA_W_MAX'(1) << bit_i;
      match_cfg = '0;
      match_cfg.kind_wr = 1'b1;
      match_cfg.dval = DATA_W_MAX'($urandom()) & DATA_ONES;
      match_cfg.dmask = bit_d;
      match_rec = make_cycle(KIND_WRITE, $urandom(), match_cfg.dval, 0);
      match_compare("data bit, equal");
      check_bit($sformatf("data bit %0d equal", bit_i), match_cycle_hit, 1'b1);
      match_rec.data = match_cfg.dval ^ bit_d;
      match_compare("data bit, differs");
      check_bit($sformatf("data bit %0d differs", bit_i), match_cycle_hit, 1'b0);
      match_rec.data = match_cfg.dval ^ (~bit_d & DATA_ONES);
      match_compare("data bit, others differ");
      check_bit($sformatf("data bit %0d, others differ", bit_i), match_cycle_hit, 1'b1);
      match_cfg.dmask = ~bit_d & DATA_ONES;
      match_rec.data  = match_cfg.dval ^ bit_d;
      match_compare("data bit masked out");
      check_bit($sformatf("data bit %0d masked out", bit_i), match_cycle_hit, 1'b1);
    end
    // Every violation bit, alone and against all others.
    /*verilator unroll_disable*/
    for (int bit_i = 0; bit_i < VIOL_W; bit_i++) begin
      match_cfg = '0;
      match_cfg.vmask = viol_t'(1) << bit_i;
      match_rec = make_cycle(KIND_CS_ONLY, 0, 0, 1 << bit_i);
      match_compare("violation bit");
      check_bit($sformatf("violation bit %0d", bit_i), match_viol_hit, 1'b1);
      match_rec.viol = ~(viol_t'(1) << bit_i);
      match_compare("violation bit, others");
      check_bit($sformatf("violation bit %0d, others", bit_i), match_viol_hit, 1'b0);
      match_cfg.vmask = '0;
      match_rec.viol  = VIOL_ONES;
      match_compare("violation mask zero");
      check_bit("violation mask zero", match_viol_hit, 1'b0);
    end
    // Exhaustive over a small address space with both kinds, when it is small.
    if (ADDR_W <= 4) begin
      /*verilator unroll_disable*/
      for (int aval = 0; aval < (2 ** ADDR_W); aval++) begin
        /*verilator unroll_disable*/
        for (int amask = 0; amask < (2 ** ADDR_W); amask++) begin
          /*verilator unroll_disable*/
          for (int addr = 0; addr < (2 ** ADDR_W); addr++) begin
            match_cfg = '0;
            match_cfg.kind_rd = 1'b1;
            match_cfg.aval = ADDR_W_MAX'(aval);
            match_cfg.amask = ADDR_W_MAX'(amask);
            match_rec = make_cycle(KIND_READ, addr, 0, 0);
            match_compare("address exhaustive");
          end
        end
      end
    end
    // Random compares, biased towards hits.
    /*verilator unroll_disable*/
    for (int unsigned vec = 0; vec < vectors; vec++) begin
      tcfg = random_cfg();
      match_cfg = tcfg.match;
      match_rec = random_cycle(tcfg);
      if ($urandom_range(0, 7) == 0) match_rec.kind = rec_kind_e'($urandom_range(0, 7));
      match_compare("random");
    end
    $display("match: %0d vectors at DATA_W %0d ADDR_W %0d", match_vectors, DATA_W, ADDR_W);
  endtask

  // ---------------------------------------------------------------- main
  initial begin
    string test_name;
    int unsigned seed;
    int unsigned episodes;
    checks = 0;
    errors = 0;
    clock_num = 0;
    model_known = 1'b0;
    cov_fire_cycle = 0;
    cov_fire_trip = 0;
    cov_fire_force = 0;
    cov_force_dropped = 0;
    cov_same_clock = 0;
    cov_same_clock_trip_fires = 0;
    cov_same_clock_cycle_fires = 0;
    cov_n0_events = 0;
    cov_seq_fire = 0;
    cov_seq_expiry = 0;
    cov_seq_expiry_rearm = 0;
    cov_seq_restart = 0;
    cov_seq_b_unarmed = 0;
    cov_seq_ab_record = 0;
    cov_seq_edge = 0;
    cov_seq_a_cyc_b_trip = 0;
    cov_seq_b_cyc_a_trip = 0;
    cov_seq_force_armed = 0;
    cov_seq_close_armed = 0;
    model_armed = 1'b0;
    model_t_a = 0;
    seq_armed_sample = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "directed";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("episodes=%d", episodes)) episodes = 200;
    if (!$value$plusargs("trace_from=%d", trace_from)) trace_from = '1;
    if (!$value$plusargs("trace_to=%d", trace_to)) trace_to = '1;
    void'($urandom(seed));
    rst_n = 1'b0;
    capturing = 1'b0;
    cfg = make_cfg(1, 0, 0, 1, 1, 1, 0, 0, 0, 0, 0);
    cyc_rec = '0;
    match_cfg = '0;
    match_rec = '0;
    idle_inputs();
    tick();
    $display("tb_trigger: test %s, seed %0d, DATA_W %0d, ADDR_W %0d", test_name, seed, DATA_W,
             ADDR_W);
    case (test_name)
      "match": begin
        do_reset(2);
        match_tests(30000);
      end
      "directed": directed();
      "random": random_streams(episodes, 1'b0);
      "seq_off": random_streams(episodes, 1'b1);
      "lanes": lanes_tests(20000);
      "seq": seq_directed();
      "seq_random": seq_random(episodes);
      default: $fatal(1, "unknown +test=%s", test_name);
    endcase
    idle(2);
    $display("tb_trigger: %0d checks, %0d errors", checks, errors);
    if (errors != 0 || checks == 0) begin
      $display("TEST FAILED");
      $fatal(1, "tb_trigger: %0d errors, %0d checks", errors, checks);
    end
    $display("TEST PASSED: tb_trigger %s %0d checks", test_name, checks);
    $finish;
  end

endmodule
