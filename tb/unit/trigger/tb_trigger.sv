// Unit bench of rt_trigger and rt_trig_match: a clock-by-clock reference model
// of the trigger from doc/spec.rst (Trigger, Record sources, Pipeline and
// latencies), directed cases, random streams on a fixed seed, and random
// compares of a stand-alone comparator set. +test=match|directed|random.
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
      .o_fired    (out_fired)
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
  function automatic logic model_cycle_hit(match_cfg_t mcfg, rec_t rec);
    logic addr_ok;
    logic data_ok;
    logic kind_ok;
    addr_ok = (rec.addr & mcfg.amask) == (mcfg.aval & mcfg.amask);
    data_ok = (rec.data & mcfg.dmask) == (mcfg.dval & mcfg.dmask);
    kind_ok = (rec.kind == KIND_READ && mcfg.kind_rd) || (rec.kind == KIND_WRITE && mcfg.kind_wr);
    return addr_ok && data_ok && kind_ok;
  endfunction

  function automatic logic model_viol_hit(match_cfg_t mcfg, rec_t rec);
    return (rec.viol & mcfg.vmask) != '0;
  endfunction

  // Model state: events counted since ARM, fired, the trip alignment pipe.
  int unsigned                  model_count;
  logic                         model_fired;
  logic        [TRIP_ALIGN-1:0] model_trip_pipe;
  // Expected registered outputs for the next clock.
  logic        [     SRC_N-1:0] exp_valid;
  rec_t        [     SRC_N-1:0] exp_rec;
  logic                         exp_trig;
  logic                         exp_fired;
  logic                         model_known;

  // Statistics of what the stimulus reached.
  int unsigned                  cov_fire_cycle;
  int unsigned                  cov_fire_trip;
  int unsigned                  cov_fire_force;
  int unsigned                  cov_force_dropped;
  int unsigned                  cov_same_clock;
  int unsigned                  cov_same_clock_trip_fires;
  int unsigned                  cov_same_clock_cycle_fires;
  int unsigned                  cov_n0_events;

  // One clock of the model, from the inputs of the current clock.
  function automatic void model_step();
    logic cap;
    logic trip_stage;
    logic cyc_in;
    logic trip_in;
    logic cyc_event;
    logic trip_event;
    logic cyc_fire;
    logic trip_fire;
    logic force_fire;
    int unsigned count_n;
    if (!rst_n) begin
      model_count = 0;
      model_fired = 1'b0;
      model_trip_pipe = '0;
      exp_valid = '0;
      exp_trig = 1'b0;
      exp_fired = 1'b0;
      model_known = 1'b1;
      return;
    end
    cap = capturing && !arm;
    trip_stage = model_trip_pipe[TRIP_ALIGN-1];
    cyc_in = cyc_valid && cap;
    trip_in = trip_stage && cap;
    cyc_event = cyc_in && ((cfg.src_cycle && model_cycle_hit(cfg.match, cyc_rec)) ||
                           (cfg.src_viol && model_viol_hit(cfg.match, cyc_rec)));
    trip_event = trip_in && cfg.src_trip;
    count_n = cfg.count;
    // The cycle is counted first when both arrive in one clock.
    cyc_fire = cyc_event && !model_fired && count_n != 0 && model_count + 1 == count_n;
    trip_fire = trip_event && !model_fired && count_n != 0 && !cyc_fire &&
        model_count + (cyc_event ? 1 : 0) + 1 == count_n;
    force_fire = force_cmd && cap && !model_fired && !cyc_fire && !trip_fire;

    if (force_cmd && cap && !force_fire) cov_force_dropped++;
    if (cyc_fire) cov_fire_cycle++;
    if (trip_fire) cov_fire_trip++;
    if (force_fire) cov_fire_force++;
    if (cyc_event && trip_event && !model_fired) begin
      cov_same_clock++;
      if (trip_fire) cov_same_clock_trip_fires++;
      if (cyc_fire) cov_same_clock_cycle_fires++;
    end
    if (count_n == 0 && (cyc_event || trip_event)) cov_n0_events++;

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
    end else if (!model_fired) begin
      if (exp_trig) model_fired = 1'b1;
      else model_count = model_count + (cyc_event ? 1 : 0) + (trip_event ? 1 : 0);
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

  task automatic random_streams(int unsigned episodes);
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
      idle_inputs();
      arm = 1'b1;
      // The ARM clock itself may carry anything; it must all be ignored.
      cyc_valid = $urandom_range(0, 3) == 0;
      cyc_rec = random_cycle(cfg);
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
        cyc_rec   = random_cycle(cfg);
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
    if (!$value$plusargs("test=%s", test_name)) test_name = "directed";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("episodes=%d", episodes)) episodes = 200;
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
      "random": random_streams(episodes);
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
