// Unit bench of rt_capture_ctrl with rt_flop_ram, wired as in the top level:
// random record streams against a pointer model and a queue model of the
// records since ARM (doc/spec.rst, Capture control, Records); status, events,
// buffer writes and the readout of every held record, field by field.
// +post=1 draws the post-trigger stop count (POST_COUNT) for every capture;
// without it the stop count stays disabled, as in release 1.
module tb_capture
  import rt_pkg::*;
#(
    parameter int unsigned DATA_W = 16,
    parameter int unsigned ADDR_W = 4,
    parameter int unsigned DEPTH  = 64,
    parameter int unsigned TS_W   = 16
) ();

  localparam int unsigned LANES = DATA_W / 8;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned REC_W = 13 + LANES + ADDR_W + DATA_W + TS_W;
  localparam int unsigned REC_BITS = $bits(rec_t);
  localparam int unsigned ERROR_LIMIT = 20;
  localparam int NO_MARK = -1;

  logic                   clk;
  logic                   rst_n;
  logic                   arm;
  logic                   stop;
  logic       [PTR_W-1:0] pre_depth;
  post_cfg_t              post_cfg;
  logic                   fifo_valid;
  rec_t                   fifo_rec;
  logic                   fifo_pop;
  logic                   ram_we;
  logic       [PTR_W-1:0] ram_waddr;
  logic       [REC_W-1:0] ram_wdata;
  logic       [PTR_W-1:0] ram_raddr;
  logic       [REC_W-1:0] ram_rdata;
  logic       [PTR_W-1:0] rd_index;
  rec_t                   rd_rec;
  cap_state_e             state;
  logic                   capturing;
  logic                   triggered;
  logic       [  PTR_W:0] held;
  logic       [PTR_W-1:0] trig_index;
  logic                   evt_trig;
  logic                   evt_done;

  rt_capture_ctrl #(
      .DATA_W(DATA_W),
      .ADDR_W(ADDR_W),
      .DEPTH (DEPTH),
      .TS_W  (TS_W)
  ) u_capture_ctrl (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_arm       (arm),
      .i_stop      (stop),
      .i_pre_depth (pre_depth),
      .i_post_cfg  (post_cfg),
      .i_fifo_valid(fifo_valid),
      .i_fifo_rec  (fifo_rec),
      .o_fifo_pop  (fifo_pop),
      .o_ram_we    (ram_we),
      .o_ram_waddr (ram_waddr),
      .o_ram_wdata (ram_wdata),
      .o_ram_raddr (ram_raddr),
      .i_ram_rdata (ram_rdata),
      .i_rd_index  (rd_index),
      .o_rd_rec    (rd_rec),
      .o_state     (state),
      .o_capturing (capturing),
      .o_triggered (triggered),
      .o_held      (held),
      .o_trig_index(trig_index),
      .o_evt_trig  (evt_trig),
      .o_evt_done  (evt_done)
  );

  rt_flop_ram #(
      .WIDTH(REC_W),
      .DEPTH(DEPTH)
  ) u_flop_ram (
      .i_clk  (clk),
      .i_we   (ram_we),
      .i_waddr(ram_waddr),
      .i_wdata(ram_wdata),
      .i_raddr(ram_raddr),
      .o_rdata(ram_rdata)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned clk_count = 0;
  int unsigned watchdog_limit = 10_000_000;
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

  function automatic bit is_capturing(cap_state_e cap_state);
    return cap_state == CAP_PRE || cap_state == CAP_POST;
  endfunction

  function automatic int min_int(int left, int right);
    return (left < right) ? left : right;
  endfunction

  // ------------------------------------------------------------ models
  // Pointer model: the slots the spec defines.
  cap_state_e m_state = CAP_IDLE;
  int m_wr_ptr = 0;
  int m_written = 0;
  int m_start_ptr = 0;
  int m_held = 0;
  int m_post_left = 0;
  int m_trig_index = 0;
  int m_pre_depth = 0;
  // POST_COUNT of this capture, and the post count set at the trigger.
  bit m_post_en = 1'b0;
  int m_post_count = 0;
  int m_post_total = 0;
  bit m_triggered = 1'b0;
  bit m_evt_trig = 1'b0;
  bit m_evt_done = 1'b0;
  rec_t m_ram[DEPTH];
  // Queue model: the records written since ARM, and what the readout holds.
  rec_t hist_q[$];
  rec_t exp_q[$];
  bit checks_on = 1'b0;

  // Coverage of the cases under test; each must be seen.
  int unsigned cov_arm_from[5];
  int unsigned cov_stop_pre = 0;
  int unsigned cov_stop_pre_wrapped = 0;
  int unsigned cov_stop_post = 0;
  int unsigned cov_stop_ignored = 0;
  int unsigned cov_done = 0;
  int unsigned cov_done_direct = 0;
  int unsigned cov_trig_pre0 = 0;
  int unsigned cov_trig_first = 0;
  int unsigned cov_trig_short_history = 0;
  int unsigned cov_trig_full_history = 0;
  int unsigned cov_reset_pre = 0;
  int unsigned cov_reset_post = 0;
  int unsigned cov_dropped_mark = 0;
  int unsigned cov_readouts = 0;
  int unsigned cov_full_buffer = 0;
  // Post-trigger stop count: enabled with COUNT 0, 1, between 1 and the room
  // left, above it, each with full [1] and short [0] pre-trigger history.
  int unsigned cov_post_zero[2];
  int unsigned cov_post_one[2];
  int unsigned cov_post_mid[2];
  int unsigned cov_post_above[2];
  int unsigned cov_post_disabled = 0;
  int unsigned cov_post_done = 0;
  int unsigned cov_post_stop = 0;
  int unsigned cov_post_arm = 0;

  function automatic int model_held();
    case (m_state)
      CAP_IDLE: return 0;
      CAP_PRE:  return m_written;
      default:  return m_held;
    endcase
  endfunction

  function automatic void classify_post(int count, int room, bit full_history);
    if (count == 0) cov_post_zero[full_history]++;
    else if (count > room) cov_post_above[full_history]++;
    else if (count == 1) cov_post_one[full_history]++;
    else if (count < room) cov_post_mid[full_history]++;
  endfunction

  // The last count records of the history, oldest first.
  function automatic void tail_of_history(int count, ref rec_t dest_q[$]);
    dest_q.delete();
    for (int idx = hist_q.size() - count; idx < hist_q.size(); idx++) dest_q.push_back(hist_q[idx]);
  endfunction

  task automatic check_clock();
    bit exp_we;
    int slot;
    if (!checks_on) return;
    // Status, registered.
    check_bits("o_state", REC_BITS'(state), REC_BITS'(m_state));
    check_bits("o_capturing", REC_BITS'(capturing), REC_BITS'(is_capturing(m_state)));
    check_bits("o_triggered", REC_BITS'(triggered), REC_BITS'(m_triggered));
    check_bits("o_held", REC_BITS'(held), REC_BITS'(model_held()));
    if (m_triggered) check_bits("o_trig_index", REC_BITS'(trig_index), REC_BITS'(m_trig_index));
    check_bits("o_evt_trig", REC_BITS'(evt_trig), REC_BITS'(m_evt_trig));
    check_bits("o_evt_done", REC_BITS'(evt_done), REC_BITS'(m_evt_done));
    if (m_state == CAP_DONE && m_triggered)
      check_bits("records after the trigger at DONE", REC_BITS'(held - trig_index - 1),
                 REC_BITS'(m_post_total));
    if (!rst_n) return;
    // FIFO drain and buffer write, combinational.
    check_bits("o_fifo_pop", REC_BITS'(fifo_pop), REC_BITS'(fifo_valid));
    exp_we = is_capturing(m_state) && !arm && !stop && fifo_valid;
    check_bits("o_ram_we", REC_BITS'(ram_we), REC_BITS'(exp_we));
    if (exp_we) check_bits("o_ram_waddr", REC_BITS'(ram_waddr), REC_BITS'(m_wr_ptr));
    // Readout of a held record.
    if ((m_state == CAP_DONE || m_state == CAP_STOPPED) && int'(rd_index) < m_held) begin
      slot = (m_start_ptr + int'(rd_index)) % DEPTH;
      if (m_ram[slot] !== exp_q[rd_index])
        $fatal(1, "bench: pointer and queue models disagree at index %0d", rd_index);
      check_bits($sformatf("o_ram_raddr for index %0d", rd_index), REC_BITS'(ram_raddr),
                 REC_BITS'(slot));
      check_bits($sformatf("o_rd_rec for index %0d", rd_index), rd_rec, exp_q[rd_index]);
      cov_readouts++;
    end
  endtask

  task automatic model_update();
    int pre_held;
    m_evt_trig = 1'b0;
    m_evt_done = 1'b0;
    if (!rst_n) begin
      if (checks_on && m_state == CAP_PRE) cov_reset_pre++;
      if (checks_on && m_state == CAP_POST) cov_reset_post++;
      m_state = CAP_IDLE;
      m_triggered = 1'b0;
      m_held = 0;
      checks_on = 1'b1;
    end else if (arm) begin
      cov_arm_from[m_state]++;
      if (m_state == CAP_POST && m_post_en) cov_post_arm++;
      m_post_en = post_cfg.en;
      m_post_count = int'(post_cfg.count);
      m_state = CAP_PRE;
      m_wr_ptr = 0;
      m_written = 0;
      m_triggered = 1'b0;
      m_pre_depth = int'(pre_depth);
      hist_q.delete();
      exp_q.delete();
    end else if (stop && is_capturing(m_state)) begin
      if (fifo_valid && fifo_rec.mark) cov_dropped_mark++;
      if (m_state == CAP_PRE) begin
        m_held = m_written;
        m_start_ptr = (m_wr_ptr - m_held + DEPTH) % DEPTH;
        tail_of_history(m_held, exp_q);
        cov_stop_pre++;
        if (hist_q.size() == DEPTH && m_wr_ptr != 0) cov_stop_pre_wrapped++;
      end else begin
        cov_stop_post++;
        if (m_post_en && m_post_left > 0) cov_post_stop++;
      end
      m_state = CAP_STOPPED;
    end else if (is_capturing(m_state) && fifo_valid) begin
      if (m_pre_depth != int'(pre_depth)) $fatal(1, "bench: PRE_DEPTH changed while capturing");
      if (m_post_en != post_cfg.en || m_post_count != int'(post_cfg.count))
        $fatal(1, "bench: POST_COUNT changed while capturing");
      m_ram[m_wr_ptr] = fifo_rec;
      if (m_state == CAP_PRE) begin
        if (fifo_rec.mark) begin
          pre_held = min_int(m_written, m_pre_depth);
          m_start_ptr = (m_wr_ptr - pre_held + DEPTH) % DEPTH;
          m_trig_index = pre_held;
          m_held = pre_held + 1;
          // The room left, or with POST_COUNT.ENABLE the smaller of COUNT and it.
          m_post_left = DEPTH - 1 - m_pre_depth;
          if (m_post_en) begin
            classify_post(m_post_count, m_post_left, m_written >= m_pre_depth);
            m_post_left = min_int(m_post_count, m_post_left);
          end else if (post_cfg.count != 0) begin
            cov_post_disabled++;
          end
          m_post_total = m_post_left;
          tail_of_history(pre_held, exp_q);
          exp_q.push_back(fifo_rec);
          m_triggered = 1'b1;
          m_evt_trig  = 1'b1;
          if (m_pre_depth == 0) cov_trig_pre0++;
          if (m_written == 0) cov_trig_first++;
          if (m_written < m_pre_depth) cov_trig_short_history++;
          if (m_written >= m_pre_depth && m_pre_depth > 0) cov_trig_full_history++;
          if (m_post_left == 0) begin
            m_state = CAP_DONE;
            m_evt_done = 1'b1;
            cov_done_direct++;
            cov_done++;
          end else begin
            m_state = CAP_POST;
          end
        end
        hist_q.push_back(fifo_rec);
        if (hist_q.size() > DEPTH) void'(hist_q.pop_front());
      end else begin
        exp_q.push_back(fifo_rec);
        m_held++;
        m_post_left--;
        if (m_post_left == 0) begin
          m_state = CAP_DONE;
          m_evt_done = 1'b1;
          cov_done++;
          if (m_post_en) cov_post_done++;
        end
      end
      m_wr_ptr  = (m_wr_ptr + 1) % DEPTH;
      m_written = min_int(m_written + 1, DEPTH);
    end else if (stop) begin
      cov_stop_ignored++;
    end
    if (m_held > DEPTH) $fatal(1, "bench: model holds more than DEPTH");
    if (m_state != CAP_IDLE && m_state != CAP_PRE && exp_q.size() != m_held)
      $fatal(1, "bench: queue model size %0d, held %0d", exp_q.size(), m_held);
  endtask

  task automatic run_clock();
    @(negedge clk);
    check_clock();
    @(posedge clk);
    model_update();
    #1;
  endtask

  // ------------------------------------------------------------ stimulus
  // Every field is filled at its build width, often with all ones, so that
  // the pack and unpack are checked bit by bit; upper bits stay zero as the
  // record sources leave them.
  function automatic rec_t random_rec(bit mark);
    rec_t rec;
    bit   all_ones;
    rec = '0;
    all_ones = ($urandom_range(7) == 0);
    rec.kind = rec_kind_e'($urandom_range(KIND_CS_ONLY));
    rec.mark = mark;
    for (int bit_idx = 0; bit_idx < LANES; bit_idx++) rec.be[bit_idx] = all_ones | $urandom;
    for (int bit_idx = 0; bit_idx < ADDR_W; bit_idx++) rec.addr[bit_idx] = all_ones | $urandom;
    for (int bit_idx = 0; bit_idx < DATA_W; bit_idx++) rec.data[bit_idx] = all_ones | $urandom;
    for (int bit_idx = 0; bit_idx < VIOL_W; bit_idx++) rec.viol[bit_idx] = all_ones | $urandom;
    for (int bit_idx = 0; bit_idx < TS_W; bit_idx++) rec.delta[bit_idx] = all_ones | $urandom;
    return rec;
  endfunction

  // Stream state of one arm: records offered since ARM and the one to mark.
  int offered = 0;
  int mark_at = NO_MARK;
  int unsigned rate_pct = 50;

  task automatic drive(bit with_arm, bit with_stop, bit allow_mark);
    arm = with_arm;
    stop = with_stop;
    fifo_valid = ($urandom_range(99) < rate_pct);
    fifo_rec = random_rec(1'b0);
    if (fifo_valid && !with_arm) begin
      if (allow_mark && offered == mark_at) fifo_rec.mark = 1'b1;
      offered++;
    end
    rd_index = PTR_W'($urandom);
  endtask

  task automatic clocks_after_end(int unsigned count);
    for (int unsigned idx = 0; idx < count; idx++) begin
      drive(1'b0, $urandom_range(7) == 0, 1'b0);
      run_clock();
    end
  endtask

  // Read every held record, one index a clock, while records keep arriving
  // (and are dropped) and STOP is sometimes pulsed (ignored).
  task automatic read_all();
    if (m_held == DEPTH) cov_full_buffer++;
    for (int idx = 0; idx < m_held; idx++) begin
      drive(1'b0, $urandom_range(15) == 0, 1'b0);
      rd_index = PTR_W'(idx);
      run_clock();
    end
  endtask

  task automatic do_reset(int unsigned clocks);
    rst_n = 1'b0;
    for (int unsigned idx = 0; idx < clocks; idx++) begin
      drive(1'b0, 1'b0, 1'b0);
      run_clock();
    end
    rst_n = 1'b1;
  endtask

  typedef enum int {
    END_NATURAL,
    END_STOP,
    END_REARM,
    END_RESET
  } end_e;

  function automatic int pick_pre_depth();
    int unsigned pick = $urandom_range(99);
    if (pick < 15) return 0;
    if (pick < 30) return DEPTH - 1;
    return $urandom_range(DEPTH - 1);
  endfunction

  bit post_mode = 1'b0;

  // POST_COUNT for a capture with PRE_DEPTH pre: mostly enabled, COUNT 0, 1,
  // between 1 and the room left, at it, above it or anything; disabled with a
  // random COUNT, which must not matter.
  function automatic post_cfg_t pick_post(int pre);
    post_cfg_t pcfg;
    int room;
    int unsigned pick;
    room = DEPTH - 1 - pre;
    pcfg.en = $urandom_range(4) != 0;
    pick = $urandom_range(99);
    if (pick < 15) pcfg.count = 8'd0;
    else if (pick < 30) pcfg.count = 8'd1;
    else if (pick < 60) pcfg.count = 8'($urandom_range(2, (room > 2) ? room - 1 : 2));
    else if (pick < 65) pcfg.count = 8'(room);
    else if (pick < 85) pcfg.count = 8'($urandom_range(room + 1, 255));
    else pcfg.count = 8'($urandom_range(255));
    return pcfg;
  endfunction

  function automatic int pick_mark_at();
    int unsigned pick = $urandom_range(99);
    if (pick < 8) return NO_MARK;
    if (pick < 20) return 0;
    if (pick < 40) return $urandom_range(m_pre_depth);
    return $urandom_range(3 * DEPTH);
  endfunction

  // One capture from an ARM to its end; returns how it ended.
  task automatic run_arm(output end_e how);
    int unsigned pick;
    int end_at;
    int unsigned limit;
    int unsigned rates[4] = '{100, 90, 50, 20};
    if (!is_capturing(m_state)) begin
      pre_depth = PTR_W'(pick_pre_depth());
      if (post_mode) post_cfg = pick_post(int'(pre_depth));
    end
    rate_pct = rates[$urandom_range(3)];
    offered  = 0;
    drive(1'b1, 1'b0, 1'b0);
    run_clock();
    mark_at = pick_mark_at();
    pick = $urandom_range(99);
    how = (pick < 55) ? END_NATURAL : (pick < 80) ? END_STOP : (pick < 90) ? END_REARM : END_RESET;
    if (how == END_NATURAL && mark_at == NO_MARK) how = END_STOP;
    // The end point, in records offered: before or after the trigger, or
    // in the clock that offers the marked record (STOP wins, it is dropped).
    end_at = $urandom_range(((mark_at == NO_MARK) ? 3 * DEPTH : mark_at) + DEPTH);
    if (mark_at != NO_MARK && $urandom_range(7) == 0) end_at = mark_at;
    limit = 3 * DEPTH + 8 * DEPTH * 100 / rate_pct + 100;
    for (int unsigned clock = 0; clock < limit; clock++) begin
      if (m_state == CAP_DONE) break;
      if (how != END_NATURAL && offered >= end_at) break;
      drive(1'b0, 1'b0, 1'b1);
      run_clock();
    end
    case (how)
      END_STOP: begin
        drive(1'b0, 1'b1, 1'b1);
        run_clock();
      end
      END_RESET: do_reset($urandom_range(3, 1));
      default:   ;
    endcase
    if (how == END_NATURAL && m_state != CAP_DONE) $fatal(1, "bench: capture did not reach DONE");
  endtask

  int unsigned n_arms;
  int unsigned seed;

  initial begin
    end_e how;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("arms=%d", n_arms)) n_arms = 100;
    if (!$value$plusargs("post=%d", post_mode)) post_mode = 1'b0;
    process::self().srandom(seed);
    watchdog_limit = n_arms * (50 * DEPTH + 500) + 1000;
    rst_n = 1'b0;
    drive(1'b0, 1'b0, 1'b0);
    pre_depth = '0;
    post_cfg  = '0;
    @(posedge clk);
    #1;
    do_reset(2);
    // IDLE after reset: records and STOP do nothing.
    clocks_after_end(8);
    for (int unsigned arm_idx = 0; arm_idx < n_arms; arm_idx++) begin
      run_arm(how);
      case (how)
        END_NATURAL, END_STOP: begin
          clocks_after_end($urandom_range(6));
          read_all();
          // Re-arm from DONE or STOPPED, or from IDLE after a reset.
          if ($urandom_range(9) == 0) do_reset(1);
          clocks_after_end($urandom_range(3));
        end
        END_RESET: clocks_after_end($urandom_range(4));
        default:   ;
      endcase
    end
    clocks_after_end(2);
    $display("capture DEPTH %0d DATA_W %0d ADDR_W %0d TS_W %0d: %0d checks, %0d records read",
             DEPTH, DATA_W, ADDR_W, TS_W, n_checks, cov_readouts);
    for (int from = 0; from < 5; from ++)
    if (cov_arm_from[from] == 0) coverage_hole($sformatf("no ARM in state %0d", from));
    if (cov_stop_pre == 0) coverage_hole("no STOP before the trigger");
    if (cov_stop_pre_wrapped == 0) coverage_hole("no STOP before the trigger after a wrap");
    if (cov_stop_post == 0) coverage_hole("no STOP after the trigger");
    if (cov_stop_ignored == 0) coverage_hole("no ignored STOP");
    if (cov_done == 0) coverage_hole("no capture reached DONE");
    if (cov_done_direct == 0) coverage_hole("no DONE straight from PRE");
    if (cov_trig_pre0 == 0) coverage_hole("no trigger with PRE_DEPTH 0");
    if (cov_trig_first == 0) coverage_hole("no trigger on the first record");
    if (cov_trig_short_history == 0) coverage_hole("no trigger with short history");
    if (cov_trig_full_history == 0) coverage_hole("no trigger with full history");
    if (cov_reset_pre == 0 || cov_reset_post == 0) coverage_hole("no reset in PRE or POST");
    if (cov_dropped_mark == 0) coverage_hole("no marked record in a STOP clock");
    if (cov_full_buffer == 0) coverage_hole("no capture ended with DEPTH records held");
    if (cov_readouts == 0) coverage_hole("no record read out");
    if (post_mode) begin
      for (int full = 0; full < 2; full++) begin
        if (cov_post_zero[full] == 0)
          coverage_hole($sformatf("no POST_COUNT 0, full history %0d", full));
        if (cov_post_one[full] == 0)
          coverage_hole($sformatf("no POST_COUNT 1, full history %0d", full));
        if (cov_post_mid[full] == 0)
          coverage_hole($sformatf("no POST_COUNT below the room left, full history %0d", full));
        if (cov_post_above[full] == 0)
          coverage_hole($sformatf("no POST_COUNT above the room left, full history %0d", full));
      end
      if (cov_post_disabled == 0)
        coverage_hole("no trigger with POST_COUNT disabled and COUNT set");
      if (cov_post_done == 0) coverage_hole("no capture ended by the post count");
      if (cov_post_stop == 0) coverage_hole("no STOP before the post count was reached");
      if (cov_post_arm == 0) coverage_hole("no ARM in POST with the post count enabled");
      $display("post: zero %0d/%0d one %0d/%0d mid %0d/%0d above %0d/%0d (short/full history)",
               cov_post_zero[0], cov_post_zero[1], cov_post_one[0], cov_post_one[1],
               cov_post_mid[0], cov_post_mid[1], cov_post_above[0], cov_post_above[1]);
      $display("post: disabled %0d, DONE %0d, STOP in POST %0d, ARM in POST %0d",
               cov_post_disabled, cov_post_done, cov_post_stop, cov_post_arm);
    end
    if (n_checks == 0) $fatal(1, "no checks ran");
    if (n_errors == 0) $display("TEST PASSED: capture DEPTH %0d, %0d checks", DEPTH, n_checks);
    else $display("TEST FAILED: %0d mismatches", n_errors);
    $finish;
  end

endmodule
