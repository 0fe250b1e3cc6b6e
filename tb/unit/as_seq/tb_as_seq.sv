// Unit bench of as_seq: triggers, select, prescale, software start, accept and
// overrun, the delay count, frame issue from the table, result tagging (plain
// and pipelined) and the sequence end, against a clock-by-clock model of the
// as_adc_seq specification (Sequence and triggers), with a master stub whose
// ready, receive and result-path timing is random. +test=NAME.
module tb_as_seq #(
    parameter int unsigned SEQ_N = 8
);
  localparam int unsigned HALF = 10;
  localparam int unsigned ERROR_STOP = 30;

  logic clk;
  initial clk = 1'b0;
  always #(HALF) clk = ~clk;

  longint unsigned now;
  initial now = 0;
  always @(posedge clk) now <= now + 1;

  logic                   rst_n;
  logic                   trig_zero;
  logic                   trig_peak;
  logic                   sw_start;
  logic [      1:0]       trig_sel;
  logic [      7:0]       prescale;
  logic                   prescale_clr;
  logic [     15:0]       delay;
  logic [      3:0]       len_m1;
  logic                   pipe;
  logic [SEQ_N-1:0][31:0] tab_cmd;
  logic [SEQ_N-1:0][ 1:0] tab_cs;
  logic                   busy;
  logic                   accept;
  logic                   overrun;
  logic                   seq_end;
  logic                   start;
  logic [      1:0]       start_cs;
  logic [     31:0]       start_cmd;
  logic                   ready;
  logic                   rx_valid;
  logic                   res_valid;
  logic [      3:0]       res_entry;
  logic                   res_busy;

  as_seq #(
      .SEQ_N(SEQ_N)
  ) dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_trig_zero   (trig_zero),
      .i_trig_peak   (trig_peak),
      .i_sw_start    (sw_start),
      .i_trig_sel    (trig_sel),
      .i_prescale    (prescale),
      .i_prescale_clr(prescale_clr),
      .i_delay       (delay),
      .i_len_m1      (len_m1),
      .i_pipe        (pipe),
      .i_tab_cmd     (tab_cmd),
      .i_tab_cs      (tab_cs),
      .o_busy        (busy),
      .o_accept      (accept),
      .o_overrun     (overrun),
      .o_seq_end     (seq_end),
      .o_start       (start),
      .o_start_cs    (start_cs),
      .o_start_cmd   (start_cmd),
      .i_ready       (ready),
      .i_rx_valid    (rx_valid),
      .o_res_valid   (res_valid),
      .o_res_entry   (res_entry),
      .i_res_busy    (res_busy)
  );

  // ---------------------------------------------------------------- master stub
  // After a start: not ready for a random time; the frame's receive word
  // comes a random time after the start (before or after ready returns, as a
  // CPHA 1 frame's may), then the result path is busy for two clocks.
  int unsigned stub_busy;
  int unsigned rx_wait_q [$];
  int unsigned path_busy;
  int unsigned max_frame;
  initial begin
    stub_busy = 0;
    path_busy = 0;
    max_frame = 8;
  end
  always @(posedge clk) begin
    if (!rst_n) begin
      stub_busy = 0;
      rx_wait_q.delete();
      path_busy = 0;
    end else begin
      // The stub reacts to this clock's start (sampled before the edge).
      if (start) begin
        stub_busy = 1 + $urandom_range(max_frame);
        rx_wait_q.push_back(stub_busy + $urandom_range(3));
      end else if (stub_busy > 0) stub_busy--;
      if (path_busy > 0) path_busy--;
      if (rx_valid && res_valid) path_busy = 2;
      foreach (rx_wait_q[i]) if (rx_wait_q[i] > 0) rx_wait_q[i]--;
    end
  end
  always @(negedge clk) begin
    ready    <= (stub_busy == 0);
    rx_valid <= rst_n && (rx_wait_q.size() > 0) && (rx_wait_q[0] == 0);
    res_busy <= (path_busy > 0);
  end
  // The receive word of the oldest frame leaves the queue with its pulse.
  always @(posedge clk) if (rst_n && rx_valid && rx_wait_q.size() > 0) void'(rx_wait_q.pop_front());

  // ---------------------------------------------------------------- model
  typedef enum int {
    S_IDLE,
    S_DELAY,
    S_RUN
  } st_e;
  st_e             m_state;
  int unsigned     m_dcount;
  int unsigned     m_issued;
  int unsigned     m_received;
  int unsigned     m_pcount;
  bit              m_zero_r;
  bit              m_peak_r;
  bit              m_sw_r;
  bit              m_valid;
  int unsigned     n_checks;
  longint unsigned n_clock_checks;
  int unsigned     n_fail;
  string           test_name;
  longint unsigned n_accept;
  longint unsigned n_overrun;
  longint unsigned n_end;
  longint unsigned n_frames;

  function automatic void fail(string what);
    n_fail++;
    $error("%s", what);
    if (n_fail >= ERROR_STOP) begin
      $display("TEST FAILED: %s, stopped after %0d mismatches", test_name, n_fail);
      $finish;
    end
  endfunction

  function automatic void chk(bit ok, string what);
    n_checks++;
    if (!ok) fail(what);
  endfunction

  // Every clock, before the edge: the unit's outputs of this clock against the
  // model, then the model takes the edge.
  always @(posedge clk) begin
    if (m_valid && rst_n) begin
      bit          hw_event;
      bit          fire;
      bit          trigger;
      bit          e_accept;
      bit          e_overrun;
      bit          e_start;
      bit          e_end;
      bit          e_res_valid;
      int unsigned e_entry;
      int unsigned frames;
      int unsigned entry;
      hw_event = (m_zero_r && trig_sel[0]) || (m_peak_r && trig_sel[1]);
      fire = hw_event && (m_pcount == int'(prescale));
      trigger = fire || m_sw_r;
      e_accept = trigger && (m_state == S_IDLE);
      e_overrun = trigger && (m_state != S_IDLE);
      frames = int'(len_m1) + 1 + (pipe ? 1 : 0);
      e_start = 1'b0;
      e_end = 1'b0;
      if (m_state == S_DELAY && m_dcount == 0) e_start = 1'b1;
      if (m_state == S_RUN && ready && m_issued < frames) e_start = 1'b1;
      if (m_state == S_RUN && ready && m_issued == frames && m_received == frames && !res_busy &&
          !rx_valid)
        e_end = 1'b1;
      e_res_valid = rx_valid && (m_state == S_RUN) && !(pipe && m_received == 0);
      e_entry = pipe ? ((m_received > 0) ? m_received - 1 : 0) : m_received;
      entry = (m_issued > int'(len_m1)) ? int'(len_m1) : m_issued;
      n_clock_checks++;
      if (busy !== (m_state != S_IDLE) || accept !== e_accept || overrun !== e_overrun ||
          start !== e_start || seq_end !== e_end || res_valid !== e_res_valid ||
          (e_start && (start_cs !== tab_cs[entry] || start_cmd !== tab_cmd[entry])) ||
          (e_res_valid && int'(res_entry) != e_entry)) begin
        fail($sformatf(
             "clock %0d: busy %b accept %b overrun %b start %b (cs %0d cmd %h) end %b res %b/%0d; expected %b %b %b %b (cs %0d cmd %h) %b %b/%0d (state %0d count %0d issued %0d received %0d)",
             now,
             busy,
             accept,
             overrun,
             start,
             start_cs,
             start_cmd,
             seq_end,
             res_valid,
             res_entry,
             m_state != S_IDLE,
             e_accept,
             e_overrun,
             e_start,
             tab_cs[entry],
             tab_cmd[entry],
             e_end,
             e_res_valid,
             e_entry,
             m_state,
             m_dcount,
             m_issued,
             m_received
             ));
      end
      if (e_accept) n_accept++;
      if (e_overrun) n_overrun++;
      if (e_end) n_end++;
      if (e_start) n_frames++;
      // The edge.
      if (prescale_clr) m_pcount = 0;
      else if (fire) m_pcount = 0;
      else if (hw_event) m_pcount = (m_pcount + 1) % 256;
      if (rx_valid && m_state == S_RUN) m_received++;
      case (m_state)
        S_IDLE: begin
          if (e_accept) begin
            m_state = S_DELAY;
            m_dcount = int'(delay);
            m_issued = 0;
            m_received = 0;
          end
        end
        S_DELAY: begin
          if (m_dcount == 0) begin
            m_state  = S_RUN;
            m_issued = 1;
          end else m_dcount--;
        end
        default: begin
          if (e_start) m_issued++;
          if (e_end) m_state = S_IDLE;
        end
      endcase
      m_zero_r = trig_zero;
      m_peak_r = trig_peak;
      m_sw_r   = sw_start;
    end else if (!rst_n) begin
      m_valid = 1'b1;
      m_state = S_IDLE;
      m_pcount = 0;
      m_zero_r = 1'b0;
      m_peak_r = 1'b0;
      m_sw_r = 1'b0;
      m_dcount = 0;
      m_issued = 0;
      m_received = 0;
    end
  end

  // ---------------------------------------------------------------- stimulus
  // Inputs change 2 time units after the edge.
  task automatic clocks(input int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  task automatic configure();
    @(posedge clk);
    #2;
    // Configuration changes only while idle, as the register lock keeps it.
    while (busy) begin
      @(posedge clk);
      #2;
    end
    trig_sel = 2'($urandom);
    prescale = ($urandom_range(2) == 0) ? 8'($urandom_range(3)) : 8'd0;
    prescale_clr = 1'b1;
    delay = ($urandom_range(5) == 0) ? 16'($urandom_range(300)) : 16'($urandom_range(6));
    len_m1 = 4'($urandom_range(SEQ_N - 1));
    pipe = 1'($urandom);
    for (int k = 0; k < int'(SEQ_N); k++) begin
      tab_cmd[k] = $urandom;
      tab_cs[k]  = 2'($urandom);
    end
    max_frame = $urandom_range(12);
    @(posedge clk);
    #2 prescale_clr = 1'b0;
  endtask

  // Random triggers on all three sources, with the configuration held.
  task automatic run_random(input int unsigned clocks_n, input int unsigned density);
    for (int i = 0; i < int'(clocks_n); i++) begin
      @(posedge clk);
      #2;
      trig_zero = ($urandom_range(density) == 0);
      trig_peak = ($urandom_range(density) == 0);
      sw_start = ($urandom_range(density * 2) == 0);
      // A CTRL write now and then: the prescale count clears.
      prescale_clr = ($urandom_range(200) == 0);
    end
    @(posedge clk);
    #2;
    trig_zero = 1'b0;
    trig_peak = 1'b0;
    sw_start = 1'b0;
    prescale_clr = 1'b0;
  endtask

  task automatic t_random();
    int unsigned rounds = 60;
    void'($value$plusargs("rounds=%d", rounds));
    for (int r = 0; r < int'(rounds); r++) begin
      configure();
      if ($urandom_range(6) == 0) begin
        fork
          run_random(400 + $urandom_range(400), 2 + $urandom_range(30));
          begin
            clocks($urandom_range(500));
            #2 rst_n = 1'b0;
            clocks(1 + $urandom_range(2));
            #2 rst_n = 1'b1;
          end
        join
      end else begin
        run_random(400 + $urandom_range(800), 2 + $urandom_range(60));
      end
      // Let the sequence end.
      clocks(400 + 20 * SEQ_N);
    end
  endtask

  // ---------------------------------------------------------------- run
  initial begin
    longint unsigned limit_clocks = 3_000_000;
    void'($value$plusargs("max_clocks=%d", limit_clocks));
    repeat (limit_clocks) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d clocks", limit_clocks);
  end

  initial begin
    int unsigned seed = 1;
    n_checks = 0;
    n_clock_checks = 0;
    n_fail = 0;
    n_accept = 0;
    n_overrun = 0;
    n_end = 0;
    n_frames = 0;
    m_valid = 1'b0;
    test_name = "random";
    void'($value$plusargs("test=%s", test_name));
    if ($value$plusargs("seed=%d", seed)) process::self().srandom(seed);
    rst_n = 1'b0;
    trig_zero = 1'b0;
    trig_peak = 1'b0;
    sw_start = 1'b0;
    trig_sel = '0;
    prescale = '0;
    prescale_clr = 1'b0;
    delay = '0;
    len_m1 = '0;
    pipe = 1'b0;
    tab_cmd = '0;
    tab_cs = '0;
    clocks(3);
    #2 rst_n = 1'b1;
    if (test_name == "random") t_random();
    else fail($sformatf("unknown test %s", test_name));
    clocks(10);
    $display("checks: %0d clocks, %0d accepted, %0d overruns, %0d frames, %0d sequence ends",
             n_clock_checks, n_accept, n_overrun, n_frames, n_end);
    chk(n_accept > 20 && n_overrun > 20 && n_end > 20, "too few sequences or overruns");
    if (n_fail == 0) $display("TEST PASSED: %s, %0d checks", test_name, n_checks + n_clock_checks);
    else $display("TEST FAILED: %s, %0d mismatch(es)", test_name, n_fail);
    $finish;
  end

endmodule
