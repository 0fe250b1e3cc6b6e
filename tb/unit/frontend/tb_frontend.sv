// Unit bench of rt_pin_frontend and rt_sync_2ff: the pin register stage,
// active-low inversion, reset values and the trip event timing, checked edge
// by edge against doc/spec.rst (Clock and reset, Pin front end).
// +case=NAME picks one case, +case=all runs them all; +seed=N seeds stimulus.
module tb_frontend #(
    parameter int unsigned DATA_W = 16,
    parameter int unsigned ADDR_W = 4
);
  localparam int unsigned LANES = DATA_W / 8;
  localparam int unsigned CLK_HALF_T = 5;
  localparam int unsigned CLK_T = 2 * CLK_HALF_T;
  // Asynchronous inputs change this far after a rising edge, never on it.
  localparam int unsigned ASYNC_MIN_T = 2;
  localparam int unsigned ASYNC_MAX_T = CLK_T - 1;
  // The monitor checks the registered outputs this long after each edge.
  localparam int unsigned CHECK_DELAY_T = 1;
  localparam int unsigned WATCHDOG_EDGES = 400_000;
  localparam int unsigned RANDOM_EDGES = 20_000;
  // Trip event latency from the first edge that samples the new level.
  localparam int unsigned TRIP_LATENCY = 2;
  localparam int unsigned TRIP_HIST = 4;

  logic                        clk = 1'b0;
  logic                        rst_n = 1'b0;
  logic                        bus_cs_n = 1'b1;
  logic                        bus_rd_n = 1'b1;
  logic        [    LANES-1:0] bus_wr_n = '1;
  logic        [    LANES-1:0] wr_n_rand;
  logic                        bus_rdy_n = 1'b0;
  logic        [   ADDR_W-1:0] bus_addr = '0;
  logic        [   DATA_W-1:0] bus_data = '0;
  logic                        trip = 1'b0;
  logic                        sync_d = 1'b0;

  logic                        fe_cs;
  logic                        fe_rd;
  logic        [    LANES-1:0] fe_wr;
  logic                        fe_wait;
  logic        [   ADDR_W-1:0] fe_addr;
  logic        [   DATA_W-1:0] fe_data;
  logic                        fe_trip_evt;
  logic                        sync_q_low;
  logic                        sync_q_high;

  // Edge history, index 0 the newest edge.
  int unsigned                 edge_n = 0;
  logic        [TRIP_HIST-1:0] rst_hist = '0;
  logic        [TRIP_HIST-1:0] trip_hist = '0;
  logic        [TRIP_HIST-1:0] sync_d_hist = '0;
  // Edges at which the trip event was high, for the per-pulse checks.
  int unsigned                 evt_edges               [$];

  // Per-edge expectations are enabled once the first reset edge has passed.
  bit                          monitor_on = 1'b0;
  // The o_wait reset value is checked only by its own case.
  bit                          check_wait_reset = 1'b0;
  bit                          wait_reset_seen = 1'b0;
  logic                        wait_reset_val;
  int unsigned                 checks = 0;
  int unsigned                 errors = 0;
  int unsigned                 events_total = 0;
  int unsigned                 reset_edges = 0;

  always #(CLK_HALF_T) clk = ~clk;

  rt_pin_frontend #(
      .DATA_W(DATA_W),
      .ADDR_W(ADDR_W)
  ) u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_bus_cs_n (bus_cs_n),
      .i_bus_rd_n (bus_rd_n),
      .i_bus_wr_n (bus_wr_n),
      .i_bus_rdy_n(bus_rdy_n),
      .i_bus_addr (bus_addr),
      .i_bus_data (bus_data),
      .i_trip     (trip),
      .o_cs       (fe_cs),
      .o_rd       (fe_rd),
      .o_wr       (fe_wr),
      .o_wait     (fe_wait),
      .o_addr     (fe_addr),
      .o_data     (fe_data),
      .o_trip_evt (fe_trip_evt)
  );

  rt_sync_2ff #(
      .RESET_VAL(1'b0)
  ) u_sync_low (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_d    (sync_d),
      .o_q    (sync_q_low)
  );

  rt_sync_2ff #(
      .RESET_VAL(1'b1)
  ) u_sync_high (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_d    (sync_d),
      .o_q    (sync_q_high)
  );

  function automatic void check_val(string what, logic [63:0] actual, logic [63:0] expected);
    checks++;
    if (actual !== expected) begin
      errors++;
      $error("%s at edge %0d: expected 0x%0h, got 0x%0h", what, edge_n, expected, actual);
    end
  endfunction

  // Trip event rule: high in clock p+2 for a level first sampled high at edge p,
  // where an edge in reset samples low (two flops and the edge detect reset low).
  function automatic logic trip_event_expected();
    logic seen_now;
    logic seen_before;
    seen_now = rst_hist[2] && trip_hist[2];
    seen_before = rst_hist[3] && trip_hist[3];
    return rst_hist[0] && rst_hist[1] && seen_now && !seen_before;
  endfunction

  // Synchronizer rule: the output is the input of the previous edge, and the
  // reset value on an edge in reset or on the first edge after one.
  function automatic logic sync_expected(logic reset_val);
    if (!rst_hist[0] || !rst_hist[1]) return reset_val;
    return sync_d_hist[1];
  endfunction

  // Monitor: records the inputs at every rising edge and checks the outputs
  // shortly after it.
  initial begin
    forever begin
      logic              cs_n_s;
      logic              rd_n_s;
      logic [ LANES-1:0] wr_n_s;
      logic              rdy_n_s;
      logic [ADDR_W-1:0] addr_s;
      logic [DATA_W-1:0] data_s;
      @(posedge clk);
      edge_n++;
      if (edge_n > WATCHDOG_EDGES) $fatal(1, "watchdog: %0d clock edges", edge_n);
      rst_hist = {rst_hist[TRIP_HIST-2:0], rst_n};
      trip_hist = {trip_hist[TRIP_HIST-2:0], trip};
      sync_d_hist = {sync_d_hist[TRIP_HIST-2:0], sync_d};
      cs_n_s = bus_cs_n;
      rd_n_s = bus_rd_n;
      wr_n_s = bus_wr_n;
      rdy_n_s = bus_rdy_n;
      addr_s = bus_addr;
      data_s = bus_data;
      if (!rst_n) begin
        monitor_on = 1'b1;
        reset_edges++;
      end
      #(CHECK_DELAY_T);
      if (monitor_on) begin
        if (rst_hist[0]) begin
          check_val("o_cs", fe_cs, !cs_n_s);
          check_val("o_rd", fe_rd, !rd_n_s);
          check_val("o_wr", fe_wr, LANES'(~wr_n_s));
          check_val("o_wait", fe_wait, rdy_n_s);
        end else begin
          check_val("o_cs in reset", fe_cs, 1'b0);
          check_val("o_rd in reset", fe_rd, 1'b0);
          check_val("o_wr in reset", fe_wr, '0);
          // The reset value does not follow the pin: one constant in reset.
          if (wait_reset_seen) check_val("o_wait constant in reset", fe_wait, wait_reset_val);
          wait_reset_seen = 1'b1;
          wait_reset_val  = fe_wait;
          // Ready is reset to inactive: not ready, so wait is high.
          if (check_wait_reset) check_val("o_wait in reset (ready inactive)", fe_wait, 1'b1);
        end
        // Address and data are data registers, not reset.
        check_val("o_addr", fe_addr, addr_s);
        check_val("o_data", fe_data, data_s);
        if (edge_n > TRIP_HIST) begin
          check_val("o_trip_evt", fe_trip_evt, trip_event_expected());
          check_val("sync_2ff RESET_VAL 0 o_q", sync_q_low, sync_expected(1'b0));
          check_val("sync_2ff RESET_VAL 1 o_q", sync_q_high, sync_expected(1'b1));
        end
      end
      if (fe_trip_evt === 1'b1) begin
        evt_edges.push_back(edge_n);
        events_total++;
      end
    end
  end

  // Trip events are at least two clocks apart.
  property p_evt_spacing;
    @(posedge clk) disable iff (!rst_n) fe_trip_evt |=> !fe_trip_evt;
  endproperty
  a_evt_spacing :
  assert property (p_evt_spacing);

  // ------------------------------------------------------------ stimulus

  task automatic wait_edges(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  // Holds reset for the given number of edges, changing it at a falling edge.
  task automatic apply_reset(int unsigned edges);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (edges) @(negedge clk);
    rst_n = 1'b1;
  endtask

  function automatic int unsigned async_offset();
    return $urandom_range(ASYNC_MAX_T, ASYNC_MIN_T);
  endfunction

  // Drives i_trip high so that exactly `high` edges sample it high, and returns
  // the first of them.
  task automatic trip_pulse(int unsigned high, output int unsigned first_edge);
    @(posedge clk);
    #(async_offset());
    trip = 1'b1;
    first_edge = edge_n + 1;
    @(posedge clk);
    repeat (high - 1) @(posedge clk);
    #(async_offset());
    trip = 1'b0;
  endtask

  // Drives i_trip low so that exactly `low` edges sample it low.
  task automatic trip_low(int unsigned low);
    repeat (low) @(posedge clk);
  endtask

  // Checks that the events seen at or after `from_edge` are exactly `expected`.
  task automatic expect_events(string what, int unsigned from_edge, int unsigned expected[$]);
    int unsigned seen[$];
    foreach (evt_edges[i]) if (evt_edges[i] >= from_edge) seen.push_back(evt_edges[i]);
    checks++;
    if (seen != expected) begin
      errors++;
      $error("%s: expected trip events at edges %p, got %p", what, expected, seen);
    end
  endtask

  task automatic case_trip_pulse();
    int unsigned first_edge;
    int unsigned widths[$] = '{1, 2, 1, 2, 3, 5, 1, 2};
    foreach (widths[i]) begin
      trip_pulse(widths[i], first_edge);
      trip_low(6);
      expect_events($sformatf("pulse of %0d clocks", widths[i]), first_edge, {
                    first_edge + TRIP_LATENCY});
    end
  endtask

  // Pulses shorter than a clock: one event if the pulse spans an edge, none
  // otherwise, never two.
  task automatic case_trip_glitch();
    int unsigned start_edge;
    int unsigned offset;
    int unsigned width;
    int unsigned none[$];
    repeat (40) begin
      @(posedge clk);
      offset = async_offset();
      do width = $urandom_range(CLK_T - 1, 1); while (offset + width == CLK_T);
      #(offset);
      start_edge = edge_n + 1;
      trip = 1'b1;
      #(width);
      trip = 1'b0;
      trip_low(6);
      if (offset + width > CLK_T)
        expect_events($sformatf("glitch of %0d across an edge", width), start_edge, {
                      start_edge + TRIP_LATENCY});
      else expect_events($sformatf("glitch of %0d between edges", width), start_edge, none);
    end
  endtask

  // Pulses separated by the shortest legal gap: events two clocks apart.
  task automatic case_trip_b2b();
    int unsigned first_edge;
    int unsigned start_edge;
    int unsigned expected[$];
    int unsigned pattern[$] = '{1, 1, 2, 1, 1, 2, 3, 1};
    for (int unsigned high = 1; high <= 2; high++) begin
      for (int unsigned low = 1; low <= 2; low++) begin
        expected   = {};
        start_edge = 0;
        for (int unsigned pulse = 0; pulse < 6; pulse++) begin
          trip_pulse(high, first_edge);
          if (pulse == 0) start_edge = first_edge;
          expected.push_back(first_edge + TRIP_LATENCY);
          trip_low(low);
        end
        trip_low(6);
        expect_events($sformatf("back-to-back %0d high / %0d low", high, low), start_edge,
                      expected);
      end
    end
    expected = {};
    foreach (pattern[i]) begin
      trip_pulse(pattern[i], first_edge);
      if (i == 0) start_edge = first_edge;
      expected.push_back(first_edge + TRIP_LATENCY);
      trip_low(1);
    end
    trip_low(6);
    expect_events("back-to-back mixed widths, one-clock gaps", start_edge, expected);
  endtask

  task automatic case_trip_held();
    int unsigned first_edge;
    int unsigned widths[$] = '{50, 200, 7};
    foreach (widths[i]) begin
      trip_pulse(widths[i], first_edge);
      trip_low(5);
      expect_events($sformatf("held high for %0d clocks", widths[i]), first_edge, {
                    first_edge + TRIP_LATENCY});
    end
  endtask

  // Reset at each point of the synchronizer and edge-detect pipeline.
  task automatic case_trip_reset();
    int unsigned first_edge;
    int unsigned reset_edge;
    int unsigned none[$];
    // A pulse whose event would be at first_edge + 2, with reset at an edge
    // between the pulse and the event: no event at all.
    for (int unsigned delay = 0; delay <= TRIP_LATENCY; delay++) begin
      for (int unsigned width = 1; width <= 2; width++) begin
        fork
          trip_pulse(width, first_edge);
          begin
            // Reset edge = first_edge + delay: assert it just before that edge.
            @(posedge clk);
            repeat (delay) @(posedge clk);
            #(CLK_HALF_T);
            rst_n = 1'b0;
            @(posedge clk);
            #(CLK_HALF_T);
            reset_edge = edge_n;
            rst_n = 1'b1;
          end
        join
        trip_low(6);
        checks++;
        if (reset_edge != first_edge + delay) begin
          errors++;
          $error("bench: reset edge %0d, wanted %0d", reset_edge, first_edge + delay);
        end
        // Reset at the first edge of a two-clock pulse: the second edge is the
        // first one out of reset to sample it high, a rising edge of its own.
        if (delay == 0 && width == 2)
          expect_events("pulse of 2, reset at its first edge", first_edge, {
                        first_edge + 1 + TRIP_LATENCY});
        else
          expect_events($sformatf("pulse of %0d, reset at its edge + %0d", width, delay),
                        first_edge, none);
      end
    end
    // Trip held high across a reset: the synchronizer restarts low, so the
    // level seen at the first edge out of reset is a new rising edge.
    trip_pulse(40, first_edge);
    trip_low(6);
    begin
      int unsigned rise_edge;
      int unsigned release_edge;
      fork
        trip_pulse(30, rise_edge);
        begin
          wait_edges(10);
          @(negedge clk);
          rst_n = 1'b0;
          wait_edges(3);
          @(negedge clk);
          rst_n = 1'b1;
          release_edge = edge_n + 1;
        end
      join
      trip_low(6);
      expect_events("trip held across a reset", rise_edge, {
                    rise_edge + TRIP_LATENCY, release_edge + TRIP_LATENCY});
    end
    // Reset while trip is low, then an ordinary pulse.
    apply_reset(2);
    trip_pulse(1, first_edge);
    trip_low(6);
    expect_events("pulse after a reset", first_edge, {first_edge + TRIP_LATENCY});
  endtask

  // Random asynchronous trip waveform and occasional resets; the monitor
  // checks every edge against the rule.
  task automatic case_trip_random();
    int unsigned events_before = events_total;
    int unsigned rises = 0;
    repeat (RANDOM_EDGES) begin
      @(posedge clk);
      #(async_offset());
      if ($urandom_range(99, 0) < 30) begin
        if (!trip) rises++;
        trip = ~trip;
      end
      if (rst_n && $urandom_range(999, 0) < 3) rst_n = 1'b0;
      else if (!rst_n && $urandom_range(99, 0) < 40) rst_n = 1'b1;
    end
    trip  = 1'b0;
    rst_n = 1'b1;
    trip_low(6);
    checks++;
    if (events_total - events_before < rises / 2) begin
      errors++;
      $error("random trip: only %0d events for %0d rises", events_total - events_before, rises);
    end
    $display("random trip: %0d rises, %0d events", rises, events_total - events_before);
  endtask

  // Random values on every pin each clock, resets in between; the monitor
  // checks every output one clock later, inverted where active low.
  task automatic case_pins();
    repeat (RANDOM_EDGES / 4) begin
      @(negedge clk);
      bus_cs_n = 1'($urandom());
      bus_rd_n = 1'($urandom());
      wr_n_rand = LANES'($urandom());
      bus_wr_n = wr_n_rand;
      bus_rdy_n = 1'($urandom());
      bus_addr = ADDR_W'($urandom());
      bus_data = DATA_W'($urandom());
      sync_d = 1'($urandom());
      if (rst_n && $urandom_range(99, 0) < 4) rst_n = 1'b0;
      else if (!rst_n && $urandom_range(99, 0) < 30) rst_n = 1'b1;
    end
    // Reset with every control pin active: all must read inactive.
    @(negedge clk);
    bus_cs_n = 1'b0;
    bus_rd_n = 1'b0;
    bus_wr_n = '0;
    bus_rdy_n = 1'b0;
    rst_n = 1'b0;
    wait_edges(3);
    @(negedge clk);
    rst_n = 1'b1;
    wait_edges(2);
    @(negedge clk);
    bus_cs_n = 1'b1;
    bus_rd_n = 1'b1;
    bus_wr_n = '1;
    wait_edges(2);
  endtask

  // Ready is reset to inactive: o_wait is high in reset whatever the pin.
  task automatic case_pins_reset_wait();
    check_wait_reset = 1'b1;
    repeat (8) begin
      @(negedge clk);
      rst_n = 1'b0;
      bus_rdy_n = 1'($urandom());
      repeat ($urandom_range(
          3, 1
      )) begin
        @(negedge clk);
        bus_rdy_n = 1'($urandom());
      end
      rst_n = 1'b1;
      wait_edges(3);
    end
    check_wait_reset = 1'b0;
  endtask

  task automatic case_sync();
    repeat (RANDOM_EDGES / 4) begin
      @(negedge clk);
      sync_d = 1'($urandom());
      if (rst_n && $urandom_range(99, 0) < 5) rst_n = 1'b0;
      else if (!rst_n && $urandom_range(99, 0) < 40) rst_n = 1'b1;
    end
    @(negedge clk);
    rst_n = 1'b1;
    wait_edges(3);
  endtask

  task automatic run_case(string name);
    $display("case %s", name);
    apply_reset(3);
    wait_edges(4);
    case (name)
      "trip_pulse": begin
        case_trip_pulse();
        case_trip_glitch();
      end
      "trip_b2b": case_trip_b2b();
      "trip_held": case_trip_held();
      "trip_reset": case_trip_reset();
      "trip_random": case_trip_random();
      "pins": case_pins();
      "pins_reset_wait": case_pins_reset_wait();
      "sync": case_sync();
      default: $fatal(1, "unknown case %s", name);
    endcase
  endtask

  initial begin
    string case_name;
    int seed;
    string all_cases[$] = '{
        "trip_pulse",
        "trip_b2b",
        "trip_held",
        "trip_reset",
        "trip_random",
        "pins",
        "pins_reset_wait",
        "sync"
    };
    if (!$value$plusargs("case=%s", case_name)) case_name = "all";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_frontend: DATA_W %0d ADDR_W %0d case %s seed %0d", DATA_W, ADDR_W, case_name,
             seed);
    if (case_name == "all") foreach (all_cases[i]) run_case(all_cases[i]);
    else run_case(case_name);
    wait_edges(4);
    $display("checks %0d, errors %0d, trip events %0d, reset edges %0d", checks, errors,
             events_total, reset_edges);
    if (checks == 0) $fatal(1, "no checks ran");
    if (reset_edges == 0) $fatal(1, "reset was never applied");
    if (errors != 0) $fatal(1, "%0d mismatches", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
