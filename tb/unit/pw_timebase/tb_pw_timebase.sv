// Unit bench of pw_timebase against the specification (Time base): both
// counter modes, prescaler, start and stop, CNT and sync loads (in tick
// clocks too, and above the period), the repetition counter and the update
// event, with the active PSC and PERIOD loaded from random shadows at the
// unit's own load edges, as the register file does; every output each clock.
module tb_pw_timebase #(
    parameter int unsigned CNT_W = 16
);
  /* verilator lint_off BLKSEQ */
  localparam int unsigned HALF = 10;
  localparam int unsigned CNT_MAX = (1 << CNT_W) - 1;

  logic             clk;
  logic             rst_n;
  logic             run;
  logic             mode_ud;
  logic [      1:0] upd_sel;
  logic             sync_en;
  logic             sync_in;
  logic [CNT_W-1:0] phase;
  logic             phase_dir;
  logic             cnt_wr;
  logic [CNT_W-1:0] cnt_wdata;
  logic             cnt_wdir;
  logic [      7:0] psc;
  logic [CNT_W-1:0] period;
  logic [CNT_W-1:0] period_sh;
  logic [      7:0] psc_sh;
  logic [      7:0] rep;
  logic [CNT_W-1:0] cnt;
  logic             dir;
  logic [      7:0] rep_cnt;
  logic             upd_event;
  logic             load;
  logic             sync_zero;
  logic             sync_peak;

  initial clk = 1'b0;
  always #(HALF) clk = ~clk;

  pw_timebase #(
      .CNT_W(CNT_W)
  ) dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_run        (run),
      .i_mode_updown(mode_ud),
      .i_upd_sel    (pw_pkg::pw_upd_e'(upd_sel)),
      .i_sync_en    (sync_en),
      .i_sync_in    (sync_in),
      .i_phase      (phase),
      .i_phase_dir  (phase_dir),
      .i_cnt_wr     (cnt_wr),
      .i_cnt_wdata  (cnt_wdata),
      .i_cnt_wdir   (cnt_wdir),
      .i_psc        (psc),
      .i_period     (period),
      .i_period_sh  (period_sh),
      .i_rep        (rep),
      .o_cnt        (cnt),
      .o_dir        (dir),
      .o_rep_cnt    (rep_cnt),
      .o_upd_event  (upd_event),
      .o_load       (load),
      .o_sync_zero  (sync_zero),
      .o_sync_peak  (sync_peak)
  );

  // Model state of this clock.
  bit              known;
  int unsigned     m_cnt;
  bit              m_dir;
  int unsigned     m_psc_cnt;
  int unsigned     m_rep_cnt;
  bit              m_zero;
  bit              m_peak;
  bit              load_due;
  longint unsigned clk_no;
  longint unsigned n_checks;
  int unsigned     n_fail;
  longint unsigned n_upd       [2];
  longint unsigned n_sync_tick;
  longint unsigned n_zero;
  longint unsigned n_peak;

  function automatic void fail(string what);
    n_fail++;
    $error("clock %0d: %s", clk_no, what);
    if (n_fail >= 20) begin
      $display("TEST FAILED: pw_timebase, stopped after %0d mismatches", n_fail);
      $finish;
    end
  endfunction

  always @(negedge clk) begin
    bit tick;
    bit sync_load;
    bit zero_step;
    bit peak_step;
    bit candidate;
    bit upd;
    int unsigned p_next;
    clk_no++;
    if (known && rst_n) begin
      n_checks++;
      if (cnt !== CNT_W'(m_cnt) || dir !== m_dir || rep_cnt !== 8'(m_rep_cnt) ||
          sync_zero !== m_zero || sync_peak !== m_peak)
        fail($sformatf(
             "cnt %0d dir %b rep_cnt %0d zero %b peak %b, expected %0d %b %0d %b %b",
             cnt,
             dir,
             rep_cnt,
             sync_zero,
             sync_peak,
             m_cnt,
             m_dir,
             m_rep_cnt,
             m_zero,
             m_peak
             ));
    end
    if (!rst_n) begin
      known = 1'b1;
      m_cnt = 0;
      m_dir = 1'b0;
      m_psc_cnt = 0;
      m_rep_cnt = 0;
      m_zero = 1'b0;
      m_peak = 1'b0;
      load_due = 1'b0;
    end else if (known) begin
      tick = run && (m_psc_cnt == psc);
      sync_load = sync_en && sync_in;
      zero_step = 1'b0;
      peak_step = 1'b0;
      if (tick && !sync_load) begin
        if (!mode_ud) begin
          zero_step = (m_cnt >= period);
          peak_step = !zero_step && (m_cnt + 1 == period);
        end else begin
          peak_step = !m_dir && (m_cnt + 1 >= period);
          zero_step = m_dir && (m_cnt <= 1);
        end
      end
      if (!mode_ud) candidate = zero_step;
      else
        candidate = (upd_sel == 0 && zero_step) || (upd_sel == 1 && peak_step) ||
            (upd_sel == 2 && (zero_step || peak_step));
      upd = candidate && (m_rep_cnt == 0);
      n_checks++;
      if (upd_event !== upd || load !== (upd || !run))
        fail($sformatf("upd_event %b load %b, expected %b %b", upd_event, load, upd, upd || !run));
      if (upd) n_upd[mode_ud]++;
      load_due = upd || !run;
      if (tick && sync_load) n_sync_tick++;
      p_next = upd ? period_sh : period;
      if (tick && !sync_load) begin
        if (!mode_ud) begin
          m_dir = 1'b0;
          if (zero_step) m_cnt = 0;
          else if (peak_step) m_cnt = period;
          else m_cnt = m_cnt + 1;
        end else if (peak_step) begin
          m_cnt = p_next;
          m_dir = 1'b1;
        end else if (zero_step) begin
          m_cnt = 0;
          m_dir = 1'b0;
        end else if (!m_dir) begin
          m_cnt = m_cnt + 1;
        end else begin
          m_cnt = m_cnt - 1;
        end
      end
      if (sync_load) begin
        m_cnt = phase;
        m_dir = phase_dir;
      end
      if (cnt_wr) begin
        m_cnt = cnt_wdata;
        m_dir = cnt_wdir;
      end
      if (!run) m_rep_cnt = rep;
      else if (candidate) m_rep_cnt = (m_rep_cnt == 0) ? rep : m_rep_cnt - 1;
      m_psc_cnt = (!run || sync_load || tick) ? 0 : m_psc_cnt + 1;
      m_zero = zero_step;
      m_peak = peak_step;
      if (zero_step) n_zero++;
      if (peak_step) n_peak++;
    end
  end

  function automatic int unsigned pick_period();
    case ($urandom_range(
        9
    ))
      0: return 1;
      1: return CNT_MAX;
      2, 3, 4: return $urandom_range(6, 2);
      default: return $urandom_range((CNT_MAX < 60) ? CNT_MAX : 60, 1);
    endcase
  endfunction

  initial begin
    longint unsigned clocks = 200000;
    int unsigned seed = 1;
    void'($value$plusargs("clocks=%d", clocks));
    if ($value$plusargs("seed=%d", seed)) process::self().srandom(seed);
    known = 1'b0;
    load_due = 1'b0;
    clk_no = 0;
    n_checks = 0;
    n_fail = 0;
    n_upd = '{0, 0};
    n_sync_tick = 0;
    n_zero = 0;
    n_peak = 0;
    rst_n = 1'b0;
    run = 1'b0;
    mode_ud = 1'b0;
    upd_sel = 2'd0;
    sync_en = 1'b0;
    sync_in = 1'b0;
    phase = '0;
    phase_dir = 1'b0;
    cnt_wr = 1'b0;
    cnt_wdata = '0;
    cnt_wdir = 1'b0;
    psc = '0;
    psc_sh = '0;
    period = CNT_W'(CNT_MAX);
    period_sh = CNT_W'(CNT_MAX);
    rep = '0;
    repeat (2) @(posedge clk);
    #1 rst_n = 1'b1;
    for (longint unsigned k = 0; k < clocks; k++) begin
      @(posedge clk);
      #1;
      // The register file's active copies: loaded from the shadows at the
      // edge after a clock with load (the model's, checked against o_load).
      if (load_due) begin
        psc = psc_sh;
        period = period_sh;
      end
      // Mode and update select change only while stopped (as CFG does).
      if (!run && $urandom_range(7) == 0) begin
        mode_ud = $urandom_range(1);
        upd_sel = 2'($urandom_range(2));
        sync_en = $urandom_range(1);
      end
      if ($urandom_range(run ? 3000 : 20) == 0) run = !run;
      cnt_wr = !run && ($urandom_range(9) == 0);
      cnt_wdata = CNT_W'(($urandom_range(3) == 0) ? $urandom : $urandom_range(period + 3));
      cnt_wdir = $urandom_range(1);
      sync_in = ($urandom_range(150) == 0);
      if ($urandom_range(100) == 0) begin
        phase = CNT_W'($urandom_range(period + 2));
        phase_dir = $urandom_range(1);
      end
      if ($urandom_range(200) == 0) period_sh = CNT_W'(pick_period());
      if ($urandom_range(300) == 0) psc_sh = 8'(($urandom_range(9) == 0) ? 255 : $urandom_range(3));
      if ($urandom_range(300) == 0) rep = 8'($urandom_range(3));
      rst_n = ($urandom_range(30000) != 0);
    end
    @(posedge clk);
    $display(
        "update events up %0d, up-down %0d; zero steps %0d, peak steps %0d; sync loads in a tick %0d",
        n_upd[0], n_upd[1], n_zero, n_peak, n_sync_tick);
    if (n_upd[0] == 0 || n_upd[1] == 0 || n_sync_tick == 0) fail("a case never occurred");
    if (n_checks == 0) fail("no checks ran");
    if (n_fail == 0) $display("TEST PASSED: pw_timebase, %0d checks", n_checks);
    else $display("TEST FAILED: pw_timebase, %0d mismatch(es)", n_fail);
    $finish;
  end

  initial begin
    repeat (5_000_000) @(posedge clk);
    $fatal(1, "watchdog: no end after 5000000 clocks");
  end

endmodule
