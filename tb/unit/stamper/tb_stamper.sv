// Unit bench of rt_stamper: random record streams against a model that keeps
// absolute stamping clocks (doc/spec.rst, Timestamps): deltas, same-clock
// order, TS_WRAP markers, re-arm, capture end and reset.
module tb_stamper
  import rt_pkg::*;
#(
    parameter int unsigned TS_W = 16
) ();

  localparam longint unsigned TS_MAX = (64'd1 << TS_W) - 64'd1;
  localparam int unsigned ERROR_LIMIT = 20;
  localparam int unsigned REC_BITS = $bits(rec_t);

  logic              clk;
  logic              rst_n;
  logic              arm;
  logic              capturing;
  logic [ SRC_N-1:0] in_valid;
  rec_t [ SRC_N-1:0] in_rec;
  logic [SLOT_N-1:0] out_valid;
  rec_t [SLOT_N-1:0] out_rec;

  rt_stamper #(
      .TS_W(TS_W)
  ) u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_arm      (arm),
      .i_capturing(capturing),
      .i_valid    (in_valid),
      .i_rec      (in_rec),
      .o_valid    (out_valid),
      .o_rec      (out_rec)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Cycle watchdog; the bound comes from the run length plusargs.
  longint unsigned clk_count = 0;
  longint unsigned watchdog_limit = 64'd50_000_000;
  always @(posedge clk) begin
    clk_count <= clk_count + 1;
    if (clk_count > watchdog_limit) $fatal(1, "watchdog: %0d clocks", clk_count);
  end

  int unsigned n_checks = 0;
  int unsigned n_errors = 0;
  // Clock number of the model, for messages and the time model.
  longint unsigned model_clk = 0;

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
      $error("clock %0d: %s: expected %h, actual %h", model_clk, what, expected, actual);
      if (n_errors >= ERROR_LIMIT) $fatal(1, "too many mismatches");
    end
  endfunction

  // ------------------------------------------------------------ time model
  // Absolute clock numbers: the arm clock, the last stamping clock (a record
  // or a marker) and the running sum of the deltas the DUT gave since ARM.
  longint unsigned arm_clk = 0;
  longint unsigned last_stamp_clk = 0;
  longint unsigned dut_delta_sum = 0;
  bit model_armed = 1'b0;
  bit checks_on = 1'b0;

  // Coverage of the cases under test; each must be seen.
  int unsigned cov_wrap_clock_record = 0;
  int unsigned cov_markers = 0;
  int unsigned cov_multi_marker_gap = 0;
  int unsigned cov_same_clock = 0;
  int unsigned cov_rearm_capturing = 0;
  int unsigned cov_rearm_with_input = 0;
  int unsigned cov_resets = 0;
  int unsigned cov_long_idle = 0;
  int unsigned cov_record_after_marker = 0;
  int unsigned cov_arm_in_wrap_clock = 0;
  int unsigned cov_subset[8];
  int unsigned markers_in_gap = 0;
  bit last_was_marker = 1'b0;

  function automatic rec_t marker_rec();
    rec_t marker;
    marker = '0;
    marker.kind = KIND_TS_WRAP;
    marker.delta = TS_W_MAX'(TS_MAX);
    return marker;
  endfunction

  // Expected outputs of the current clock from the inputs and the model.
  task automatic expected_outputs(output logic [SLOT_N-1:0] exp_valid,
                                  output rec_t [SLOT_N-1:0] exp_rec, output bit stamps);
    bit first;
    exp_valid = '0;
    exp_rec = '0;
    stamps = 1'b0;
    if (!rst_n || arm) return;
    if (in_valid != '0) begin
      first = 1'b1;
      for (int slot = 0; slot < SRC_N; slot++) begin
        if (in_valid[slot]) begin
          exp_valid[slot] = 1'b1;
          exp_rec[slot] = in_rec[slot];
          exp_rec[slot].delta = first ? TS_W_MAX'(model_clk - last_stamp_clk) : '0;
          first = 1'b0;
        end
      end
      stamps = 1'b1;
    end else if (capturing && model_armed && (model_clk - last_stamp_clk) == TS_MAX) begin
      exp_valid[SLOT_TS_WRAP] = 1'b1;
      exp_rec[SLOT_TS_WRAP] = marker_rec();
      stamps = 1'b1;
    end
  endtask

  task automatic check_clock();
    logic [SLOT_N-1:0] exp_valid;
    rec_t [SLOT_N-1:0] exp_rec;
    bit stamps;
    bit first;
    expected_outputs(exp_valid, exp_rec, stamps);
    if (!checks_on) return;
    if (in_valid != '0 && model_armed && !arm) begin
      if (model_clk - last_stamp_clk > TS_MAX)
        $fatal(1, "bench: a record %0d clocks after the last stamp", model_clk - last_stamp_clk);
    end
    check_bits("o_valid", REC_BITS'(out_valid), REC_BITS'(exp_valid));
    first = 1'b1;
    for (int slot = 0; slot < SLOT_N; slot++) begin
      if (exp_valid[slot] && out_valid[slot]) begin
        check_bits($sformatf("o_rec[%0d]", slot), out_rec[slot], exp_rec[slot]);
        // Deltas since ARM add up to the stamping clock minus the arm clock.
        dut_delta_sum += longint'(out_rec[slot].delta);
        if (first)
          check_bits("sum of deltas since ARM", REC_BITS'(dut_delta_sum),
                     REC_BITS'(model_clk - arm_clk));
        first = 1'b0;
      end
    end
    // Coverage.
    if (exp_valid[SLOT_TS_WRAP]) begin
      cov_markers++;
      markers_in_gap++;
      if (markers_in_gap >= 2) cov_multi_marker_gap++;
    end
    if (in_valid != '0 && !arm && rst_n) begin
      cov_subset[in_valid]++;
      if ($countones(in_valid) > 1) cov_same_clock++;
      if (model_clk - last_stamp_clk == TS_MAX) cov_wrap_clock_record++;
      if (last_was_marker) cov_record_after_marker++;
      markers_in_gap = 0;
    end
    if (stamps) last_was_marker = exp_valid[SLOT_TS_WRAP];
  endtask

  task automatic model_update();
    logic [SLOT_N-1:0] exp_valid;
    rec_t [SLOT_N-1:0] exp_rec;
    bit stamps;
    expected_outputs(exp_valid, exp_rec, stamps);
    if (!rst_n) begin
      model_armed = 1'b0;
      checks_on   = 1'b1;
    end else if (arm) begin
      if (capturing) cov_rearm_capturing++;
      if (capturing && in_valid != '0) cov_rearm_with_input++;
      if (capturing && in_valid == '0 && model_clk - last_stamp_clk == TS_MAX)
        cov_arm_in_wrap_clock++;
      model_armed = 1'b1;
      arm_clk = model_clk;
      last_stamp_clk = model_clk;
      dut_delta_sum = 0;
      markers_in_gap = 0;
      last_was_marker = 1'b0;
    end else if (stamps) begin
      last_stamp_clk = model_clk;
    end
    model_clk++;
  endtask

  // One clock: inputs are already driven; check before the edge, then step.
  task automatic run_clock();
    @(negedge clk);
    check_clock();
    @(posedge clk);
    model_update();
    #1;
  endtask

  function automatic rec_t random_rec();
    rec_t rec;
    logic [REC_BITS-1:0] bits;
    for (int word = 0; word < (REC_BITS + 31) / 32; word++) bits[word*32+:32] = $urandom;
    rec = rec_t'(bits);
    return rec;
  endfunction

  task automatic drive_idle();
    arm = 1'b0;
    in_valid = '0;
    for (int slot = 0; slot < SRC_N; slot++) in_rec[slot] = random_rec();
  endtask

  task automatic drive_record();
    arm = 1'b0;
    in_valid = SRC_N'($urandom_range(7, 1));
    for (int slot = 0; slot < SRC_N; slot++) in_rec[slot] = random_rec();
  endtask

  task automatic idle_clocks(longint unsigned count);
    for (longint unsigned idx = 0; idx < count; idx++) begin
      drive_idle();
      run_clock();
    end
  endtask

  int unsigned long_gaps_left;

  // Clocks from one record clock to the next: mostly short, some long ones
  // around multiples of 2^TS_W - 1 so that records land in, just before and
  // just after wrap clocks.
  function automatic longint unsigned random_gap();
    int unsigned pick = $urandom_range(99);
    longint unsigned multiple;
    int offset;
    if (pick < 40) return 1;
    if (pick < 70) return longint'($urandom_range(6, 2));
    if (pick < 88 || long_gaps_left == 0) return longint'($urandom_range(40, 7));
    long_gaps_left--;
    multiple = longint'($urandom_range(3, 1));
    offset   = $urandom_range(4) - 2;
    return longint'(multiple * TS_MAX) + longint'(offset);
  endfunction

  task automatic do_arm(bit while_capturing, bit with_input);
    arm = 1'b1;
    capturing = while_capturing;
    in_valid = (while_capturing && with_input) ? SRC_N'($urandom_range(7)) : '0;
    for (int slot = 0; slot < SRC_N; slot++) in_rec[slot] = random_rec();
    run_clock();
    capturing = 1'b1;
  endtask

  // A capture: records with random gaps, then one way out.
  typedef enum int {
    END_CAPTURE,
    END_REARM,
    END_RESET
  } end_e;

  task automatic run_capture(int unsigned n_records, output end_e how);
    longint unsigned gap;
    int unsigned pick;
    for (int unsigned rec_idx = 0; rec_idx < n_records; rec_idx++) begin
      gap = random_gap();
      idle_clocks(gap - 1);
      drive_record();
      run_clock();
    end
    pick = $urandom_range(99);
    how  = (pick < 45) ? END_CAPTURE : (pick < 85) ? END_REARM : END_RESET;
  endtask

  task automatic do_reset(int unsigned clocks);
    rst_n = 1'b0;
    capturing = 1'b0;
    for (int unsigned idx = 0; idx < clocks; idx++) begin
      drive_idle();
      run_clock();
    end
    rst_n = 1'b1;
    cov_resets++;
  endtask

  int unsigned n_arms;
  int unsigned seed;

  initial begin
    end_e how;
    longint unsigned idle_len;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("arms=%d", n_arms)) n_arms = 200;
    if (!$value$plusargs("long_gaps=%d", long_gaps_left)) long_gaps_left = 1000;
    process::self().srandom(seed);
    watchdog_limit = longint'(n_arms) * 64'd400 + longint'(long_gaps_left) * 4 * TS_MAX +
        longint'(n_arms) * 3 * TS_MAX + 64'd10_000;
    rst_n = 1'b0;
    arm = 1'b0;
    capturing = 1'b0;
    drive_idle();
    @(posedge clk);
    #1;
    do_reset(3);
    // Not capturing after reset: no markers however long the wait.
    idle_clocks(TS_MAX + 5);
    cov_long_idle++;
    do_arm(1'b0, 1'b0);
    for (int unsigned arm_idx = 0; arm_idx < n_arms; arm_idx++) begin
      run_capture($urandom_range(30, 1), how);
      case (how)
        END_CAPTURE: begin
          // The capture ended (DONE or STOPPED): no records, no markers.
          capturing = 1'b0;
          idle_len = (cov_long_idle < 2 || $urandom_range(9) == 0) ? 2 * TS_MAX + 3 :
              longint'($urandom_range(20, 1));
          if (idle_len > TS_MAX) cov_long_idle++;
          idle_clocks(idle_len);
          do_arm(1'b0, 1'b0);
        end
        END_REARM: begin
          if (cov_arm_in_wrap_clock == 0 || $urandom_range(3) == 0) begin
            // ARM in the clock a marker would be due: ARM wins, no marker.
            idle_clocks(last_stamp_clk + TS_MAX - model_clk);
            do_arm(1'b1, $urandom_range(1) == 1);
          end else begin
            idle_clocks(longint'($urandom_range(3)));
            do_arm(1'b1, 1'b1);
          end
        end
        default: begin
          do_reset($urandom_range(3, 1));
          idle_clocks(longint'($urandom_range(10)));
          do_arm(1'b0, 1'b0);
        end
      endcase
    end
    drive_idle();
    run_clock();
    $display("stamper TS_W %0d: %0d checks, %0d markers, %0d wrap-clock records", TS_W, n_checks,
             cov_markers, cov_wrap_clock_record);
    if (cov_markers == 0) coverage_hole("no TS_WRAP marker");
    if (cov_multi_marker_gap == 0) coverage_hole("no gap with several markers");
    if (cov_wrap_clock_record == 0) coverage_hole("no record in a wrap clock");
    if (cov_record_after_marker == 0) coverage_hole("no record right after a marker");
    if (cov_same_clock == 0) coverage_hole("no clock with several records");
    if (cov_rearm_capturing == 0) coverage_hole("no re-arm while capturing");
    if (cov_rearm_with_input == 0) coverage_hole("no input in a re-arm clock");
    if (cov_arm_in_wrap_clock == 0) coverage_hole("no ARM in a wrap clock");
    if (cov_resets < 2) coverage_hole("no reset mid-stream");
    if (cov_long_idle < 2) coverage_hole("no long wait while not capturing");
    for (int subset = 1; subset < 8; subset++)
    if (cov_subset[subset] == 0) coverage_hole($sformatf("source set %b never seen", subset[2:0]));
    if (n_checks == 0) $fatal(1, "no checks ran");
    if (n_errors == 0) $display("TEST PASSED: stamper TS_W %0d, %0d checks", TS_W, n_checks);
    else $display("TEST FAILED: %0d mismatches", n_errors);
    $finish;
  end

endmodule
