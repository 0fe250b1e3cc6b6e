// Unit bench of rt_rec_fifo against a queue model (doc/spec.rst, Record FIFO):
// order, level, flush, reset and simultaneous push and pop, under random
// bursts up to the depth (+mode=burst) or under the worst-case legal load of
// the record sources with the capture control draining it (+mode=legal).
module tb_rec_fifo
  import rt_pkg::*;
();

  localparam int unsigned ERROR_LIMIT = 20;
  localparam int unsigned REC_BITS = $bits(rec_t);
  // Occupancy bound under the worst-case load (Record FIFO section).
  localparam int unsigned LEGAL_LEVEL_MAX = 3;
  // Clocks without records before a marker: the real marker needs
  // 2^TS_W - 1 of them; three are enough to drain the FIFO.
  localparam int unsigned MARKER_QUIET_MIN = 3;

  logic              clk;
  logic              rst_n;
  logic              flush;
  logic [SLOT_N-1:0] push;
  rec_t [SLOT_N-1:0] push_rec;
  logic              out_valid;
  rec_t              out_rec;
  logic              pop;
  logic [       2:0] level;

  rt_rec_fifo u_dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_flush(flush),
      .i_push (push),
      .i_rec  (push_rec),
      .o_valid(out_valid),
      .o_rec  (out_rec),
      .i_pop  (pop),
      .o_level(level)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned clk_count = 0;
  int unsigned watchdog_limit = 2_000_000;
  always @(posedge clk) begin
    clk_count <= clk_count + 1;
    if (clk_count > watchdog_limit) $fatal(1, "watchdog: %0d clocks", clk_count);
  end

  int unsigned n_checks = 0;
  int unsigned n_errors = 0;

  // A case the test must reach was not reached: the run fails.
  function automatic void coverage_hole(string what);
    n_errors++;
    $error("coverage: %s", what);
  endfunction

  function automatic void check_bits(string what, logic [REC_BITS-1:0] actual,
                                     logic [REC_BITS-1:0] expected);
    n_checks++;
    if (actual !== expected) begin
      n_errors++;
      $error("clock %0d: %s: expected %h, actual %h", clk_count, what, expected, actual);
      if (n_errors >= ERROR_LIMIT) $fatal(1, "too many mismatches");
    end
  endfunction

  // ------------------------------------------------------------ model
  rec_t model_q[$];
  bit checks_on = 1'b0;
  bit legal_mode = 1'b0;
  int unsigned max_level_legal = 0;

  int unsigned cov_level[5];
  int unsigned cov_four_pushes = 0;
  int unsigned cov_push_pop = 0;
  int unsigned cov_gapped_slots = 0;
  int unsigned cov_flush_nonempty = 0;
  int unsigned cov_flush_pop = 0;
  int unsigned cov_reset_nonempty = 0;
  int unsigned cov_markers = 0;
  int unsigned cov_forces = 0;
  int unsigned cov_cycle_pairs = 0;

  task automatic check_clock();
    if (!checks_on) return;
    check_bits("o_valid", REC_BITS'(out_valid), REC_BITS'(model_q.size() != 0));
    check_bits("o_level", REC_BITS'(level), REC_BITS'(model_q.size()));
    if (model_q.size() != 0 && out_valid) check_bits("o_rec (head)", out_rec, model_q[0]);
    if (legal_mode) begin
      if (32'(level) > max_level_legal) max_level_legal = 32'(level);
      n_checks++;
      if (level > 3'(LEGAL_LEVEL_MAX)) begin
        n_errors++;
        $error("clock %0d: level %0d above the worst-case bound %0d", clk_count, level,
               LEGAL_LEVEL_MAX);
      end
    end
  endtask

  task automatic model_update();
    if (!rst_n) begin
      if (checks_on && model_q.size() != 0) cov_reset_nonempty++;
      model_q.delete();
      checks_on = 1'b1;
    end else if (flush) begin
      if (model_q.size() != 0) cov_flush_nonempty++;
      if (pop) cov_flush_pop++;
      model_q.delete();
    end else begin
      if (pop && push != '0) cov_push_pop++;
      if (pop) void'(model_q.pop_front());
      for (int slot = 0; slot < SLOT_N; slot++) if (push[slot]) model_q.push_back(push_rec[slot]);
      if (model_q.size() > REC_FIFO_DEPTH) $fatal(1, "bench: model over the depth");
      cov_level[model_q.size()]++;
      if (push == '1) cov_four_pushes++;
      if (push == 4'b0101 || push == 4'b1010 || push == 4'b1001) cov_gapped_slots++;
    end
  endtask

  task automatic run_clock();
    @(negedge clk);
    check_clock();
    @(posedge clk);
    model_update();
    #1;
  endtask

  function automatic rec_t random_rec();
    logic [REC_BITS-1:0] bits;
    for (int word = 0; word < (REC_BITS + 31) / 32; word++) bits[word*32+:32] = $urandom;
    return rec_t'(bits);
  endfunction

  task automatic drive_quiet();
    flush = 1'b0;
    push  = '0;
    pop   = 1'b0;
    for (int slot = 0; slot < SLOT_N; slot++) push_rec[slot] = random_rec();
  endtask

  task automatic do_reset(int unsigned clocks);
    rst_n = 1'b0;
    for (int unsigned idx = 0; idx < clocks; idx++) begin
      drive_quiet();
      pop  = 1'b0;
      push = SLOT_N'($urandom);
      run_clock();
    end
    rst_n = 1'b1;
  endtask

  // A flush (the ARM clock): never with a push, as the stamper drops its
  // inputs then; the capture control pops whenever a record is there.
  task automatic do_flush();
    drive_quiet();
    flush = 1'b1;
    pop   = out_valid && ($urandom_range(1) == 1);
    run_clock();
  endtask

  // ------------------------------------------------------------ burst mode
  task automatic burst_clock(int unsigned pop_pct, int unsigned push_pct);
    int unsigned room;
    logic [SLOT_N-1:0] want;
    drive_quiet();
    pop  = (model_q.size() != 0) && ($urandom_range(99) < pop_pct);
    room = REC_FIFO_DEPTH - model_q.size();
    want = '0;
    if ($urandom_range(99) < push_pct) begin
      // Any slot pattern that fits; often a burst that fills the FIFO.
      if ($urandom_range(3) == 0) begin
        for (int slot = 0; slot < SLOT_N; slot++) want[slot] = (slot < int'(room));
      end else begin
        want = SLOT_N'($urandom);
        while ($countones(want) > room) want = SLOT_N'($urandom);
      end
    end
    push = want;
    run_clock();
  endtask

  task automatic run_burst(int unsigned n_phases);
    int unsigned pop_pct;
    int unsigned push_pct;
    int unsigned phase_len;
    for (int unsigned phase = 0; phase < n_phases; phase++) begin
      case ($urandom_range(
          3
      ))
        0: pop_pct = 100;
        1: pop_pct = 50;
        2: pop_pct = 15;
        default: pop_pct = 0;
      endcase
      push_pct  = $urandom_range(100, 10);
      phase_len = $urandom_range(60, 5);
      for (int unsigned idx = 0; idx < phase_len; idx++) burst_clock(pop_pct, push_pct);
      case ($urandom_range(
          5
      ))
        0: do_flush();
        1: do_reset($urandom_range(2, 1));
        default: ;
      endcase
    end
    // Directed: four pushes into an empty FIFO, then push and pop at every level.
    do_flush();
    drive_quiet();
    push = '1;
    run_clock();
    for (int unsigned fill = 0; fill < REC_FIFO_DEPTH; fill++) begin
      drive_quiet();
      pop  = 1'b1;
      push = 4'b0100;
      run_clock();
    end
    while (model_q.size() != 0) begin
      drive_quiet();
      pop = 1'b1;
      run_clock();
    end
  endtask

  // ------------------------------------------------------------ legal mode
  // Sources obey the worst-case load: in any L consecutive clocks at most
  // floor(L/2) + 1 cycle records and ceil(L/2) trip records, one FORCE per
  // capture (between flushes), a marker only alone and after quiet clocks;
  // the FIFO is drained every clock. The windows start at the last flush:
  // records before it are gone.
  bit cycle_hist[$];
  int unsigned since_trip;
  int unsigned since_record;
  bit force_used;

  function automatic bit cycle_allowed();
    int count = 1;
    for (int len = 1; len <= cycle_hist.size() + 1; len++) begin
      if (len > 1) count += int'(cycle_hist[cycle_hist.size()-(len-1)]);
      if (count > len / 2 + 1) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Push what is wanted and legal this clock.
  task automatic legal_clock(logic [SLOT_N-1:0] want);
    drive_quiet();
    pop = out_valid;
    if (want[SRC_CYCLE] && cycle_allowed()) push[SRC_CYCLE] = 1'b1;
    if (want[SRC_TRIP] && since_trip >= 2) push[SRC_TRIP] = 1'b1;
    if (want[SRC_FORCE] && !force_used) push[SRC_FORCE] = 1'b1;
    if (want[SLOT_TS_WRAP] && push == '0 && since_record >= MARKER_QUIET_MIN)
      push[SLOT_TS_WRAP] = 1'b1;
    cycle_hist.push_back(push[SRC_CYCLE]);
    since_trip   = push[SRC_TRIP] ? 1 : since_trip + 1;
    since_record = (push != '0) ? 1 : since_record + 1;
    if (push[SRC_FORCE]) begin
      force_used = 1'b1;
      cov_forces++;
    end
    if (push[SRC_CYCLE] && cycle_hist.size() >= 2 && cycle_hist[cycle_hist.size()-2])
      cov_cycle_pairs++;
    if (push[SLOT_TS_WRAP]) cov_markers++;
    run_clock();
  endtask

  task automatic legal_random_clock(int unsigned cycle_pct, int unsigned trip_pct,
                                    int unsigned force_pct, int unsigned marker_pct);
    logic [SLOT_N-1:0] want;
    want[SRC_CYCLE] = $urandom_range(99) < cycle_pct;
    want[SRC_TRIP] = $urandom_range(99) < trip_pct;
    want[SRC_FORCE] = $urandom_range(999) < force_pct;
    want[SLOT_TS_WRAP] = $urandom_range(99) < marker_pct;
    legal_clock(want);
  endtask

  task automatic legal_restart();
    cycle_hist.delete();
    since_trip   = 2;
    since_record = 0;
    force_used   = 1'b0;
  endtask

  task automatic run_legal(int unsigned n_captures);
    int unsigned cycle_pct;
    int unsigned trip_pct;
    int unsigned force_pct;
    int unsigned marker_pct;
    int unsigned capture_len;
    legal_mode = 1'b1;
    do_flush();
    legal_restart();
    // Directed worst case: all three sources in one clock, a second cycle
    // record in the next clock, then trip and cycle records in turn.
    legal_clock(4'b0111);
    legal_clock(4'b0001);
    for (int unsigned idx = 0; idx < 40; idx++) legal_clock((idx % 2 == 0) ? 4'b0010 : 4'b0001);
    for (int unsigned capture = 0; capture < n_captures; capture++) begin
      cycle_pct = $urandom_range(100, 30);
      trip_pct = $urandom_range(100, 0);
      force_pct = $urandom_range(100, 5);
      marker_pct = $urandom_range(60, 0);
      capture_len = $urandom_range(200, 10);
      for (int unsigned idx = 0; idx < capture_len; idx++)
      legal_random_clock(cycle_pct, trip_pct, force_pct, marker_pct);
      if ($urandom_range(19) == 0) do_reset(1);
      else do_flush();
      legal_restart();
    end
    legal_mode = 1'b0;
  endtask

  int unsigned seed;
  string mode;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("mode=%s", mode)) mode = "burst";
    process::self().srandom(seed);
    rst_n = 1'b0;
    drive_quiet();
    @(posedge clk);
    #1;
    do_reset(2);
    if (mode == "legal") begin
      run_legal(400);
      $display("legal load: highest level %0d, %0d markers, %0d forces, %0d cycle pairs",
               max_level_legal, cov_markers, cov_forces, cov_cycle_pairs);
      if (max_level_legal != LEGAL_LEVEL_MAX)
        coverage_hole(
            $sformatf(
            "the worst-case level %0d was not reached (%0d)", LEGAL_LEVEL_MAX, max_level_legal));
      if (cov_markers == 0 || cov_forces == 0) coverage_hole("no marker or no FORCE");
      if (cov_cycle_pairs == 0) coverage_hole("no cycle records in consecutive clocks");
    end else if (mode == "burst") begin
      run_burst(600);
      for (int lvl = 0; lvl <= REC_FIFO_DEPTH; lvl++)
      if (cov_level[lvl] == 0) coverage_hole($sformatf("level %0d never reached", lvl));
      if (cov_four_pushes == 0) coverage_hole("no clock with four pushes");
      if (cov_gapped_slots == 0) coverage_hole("no push with a gap between slots");
      if (cov_reset_nonempty == 0) coverage_hole("no reset of a non-empty FIFO");
    end else begin
      $fatal(1, "unknown +mode=%s", mode);
    end
    if (cov_push_pop == 0) coverage_hole("no push and pop in one clock");
    if (cov_flush_nonempty == 0) coverage_hole("no flush of a non-empty FIFO");
    if (cov_flush_pop == 0) coverage_hole("no flush with a pop");
    if (n_checks == 0) $fatal(1, "no checks ran");
    if (n_errors == 0) $display("TEST PASSED: rec_fifo %s, %0d checks", mode, n_checks);
    else $display("TEST FAILED: %0d mismatches", n_errors);
    $finish;
  end

endmodule
