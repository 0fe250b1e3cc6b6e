// Unit bench of pw_outstage against the specification (Output stage): the
// main enable table, refusal, polarity, the six output flops and o_edge,
// with random kills, enable and polarity writes and generator sides, reset
// in operation; every output checked each clock. +clocks=N.
module tb_pw_outstage;
  /* verilator lint_off BLKSEQ */
  localparam int unsigned HALF = 10;
  localparam int unsigned PHASES = 3;

  logic              clk;
  logic              rst_n;
  logic              kill;
  logic              en_wr;
  logic              en_wdata;
  logic              pol_wr;
  logic [PHASES-1:0] pol_h_in;
  logic [PHASES-1:0] pol_l_in;
  logic [PHASES-1:0] on_h_nxt;
  logic [PHASES-1:0] on_l_nxt;
  logic              en_nxt;
  logic              moe;
  logic              refused;
  logic [PHASES-1:0] pol_h;
  logic [PHASES-1:0] pol_l;
  logic [PHASES-1:0] pwm_h;
  logic [PHASES-1:0] pwm_l;
  logic [PHASES-1:0] edge_pulse;

  initial clk = 1'b0;
  always #(HALF) clk = ~clk;

  pw_outstage dut (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_kill    (kill),
      .i_en_wr   (en_wr),
      .i_en_wdata(en_wdata),
      .i_pol_wr  (pol_wr),
      .i_pol_h   (pol_h_in),
      .i_pol_l   (pol_l_in),
      .i_on_h_nxt(on_h_nxt),
      .i_on_l_nxt(on_l_nxt),
      .o_en_nxt  (en_nxt),
      .o_moe     (moe),
      .o_refused (refused),
      .o_pol_h   (pol_h),
      .o_pol_l   (pol_l),
      .o_pwm_h   (pwm_h),
      .o_pwm_l   (pwm_l),
      .o_edge    (edge_pulse)
  );

  // Model state: the flops of this clock.
  bit                           known;
  bit                           m_moe;
  bit              [PHASES-1:0] m_pol_h;
  bit              [PHASES-1:0] m_pol_l;
  bit              [PHASES-1:0] m_act_h;
  bit              [PHASES-1:0] m_act_l;
  bit              [PHASES-1:0] m_edge;
  bit                           kill_prev;
  longint unsigned              clk_no;
  longint unsigned              n_checks;
  int unsigned                  n_fail;
  longint unsigned              n_kill_clocks;
  longint unsigned              n_kill_viol;
  longint unsigned              n_kill_from_active;
  longint unsigned              n_refused;
  longint unsigned              n_disabled_active;

  function automatic void fail(string what);
    n_fail++;
    $error("clock %0d: %s", clk_no, what);
    if (n_fail >= 20) begin
      $display("TEST FAILED: pw_outstage, stopped after %0d mismatches", n_fail);
      $finish;
    end
  endfunction

  always @(negedge clk) begin
    bit exp_en;
    bit exp_refused;
    bit [PHASES-1:0] pol_h_n;
    bit [PHASES-1:0] pol_l_n;
    bit [PHASES-1:0] act_h_n;
    bit [PHASES-1:0] act_l_n;
    clk_no++;
    if (known) begin
      // The flops of this clock.
      n_checks++;
      if (moe !== m_moe || pol_h !== m_pol_h || pol_l !== m_pol_l ||
          pwm_h !== (m_act_h ^ m_pol_h) || pwm_l !== (m_act_l ^ m_pol_l) || edge_pulse !== m_edge)
        fail($sformatf(
             "moe %b pol %b/%b pwm_h %b pwm_l %b edge %b, expected moe %b pol %b/%b pwm_h %b pwm_l %b edge %b",
             moe,
             pol_h,
             pol_l,
             pwm_h,
             pwm_l,
             edge_pulse,
             m_moe,
             m_pol_h,
             m_pol_l,
             m_act_h ^ m_pol_h,
             m_act_l ^ m_pol_l,
             m_edge
             ));
      // Kill: every output inactive in the clock after i_kill, checked
      // against the polarity flops the unit shows.
      if (kill_prev) begin
        n_kill_clocks++;
        if ((pwm_h ^ pol_h) != 0 || (pwm_l ^ pol_l) != 0) begin
          n_kill_viol++;
          fail("an output active in the clock after i_kill");
        end
      end
      if (!moe && ((pwm_h ^ pol_h) != 0 || (pwm_l ^ pol_l) != 0)) begin
        n_disabled_active++;
        fail("an output active with MOE 0");
      end
    end
    if (!rst_n) begin
      known = 1'b1;
      m_moe = 1'b0;
      m_pol_h = '0;
      m_pol_l = '0;
      m_act_h = '0;
      m_act_l = '0;
      m_edge = '0;
      kill_prev = 1'b0;
    end else if (known) begin
      // The combinational outputs of this clock's inputs.
      exp_en = m_moe;
      if (kill) exp_en = 1'b0;
      else if (en_wr && en_wdata) exp_en = 1'b1;
      if (en_wr && !en_wdata) exp_en = 1'b0;
      exp_refused = en_wr && en_wdata && kill;
      n_checks++;
      if (en_nxt !== exp_en || refused !== exp_refused)
        fail($sformatf("en_nxt %b refused %b, expected %b %b", en_nxt, refused, exp_en, exp_refused
             ));
      if (exp_refused) n_refused++;
      if (kill && ((m_act_h | m_act_l) != 0)) n_kill_from_active++;
      pol_h_n = pol_wr ? pol_h_in : m_pol_h;
      pol_l_n = pol_wr ? pol_l_in : m_pol_l;
      act_h_n = exp_en ? on_h_nxt : '0;
      act_l_n = exp_en ? on_l_nxt : '0;
      m_edge = (act_h_n & ~m_act_h) | (act_l_n & ~m_act_l);
      m_moe = exp_en;
      m_pol_h = pol_h_n;
      m_pol_l = pol_l_n;
      m_act_h = act_h_n;
      m_act_l = act_l_n;
      kill_prev = kill;
    end
  end

  initial begin
    longint unsigned clocks = 200000;
    int unsigned seed = 1;
    void'($value$plusargs("clocks=%d", clocks));
    if ($value$plusargs("seed=%d", seed)) process::self().srandom(seed);
    known = 1'b0;
    clk_no = 0;
    n_checks = 0;
    n_fail = 0;
    n_kill_clocks = 0;
    n_kill_viol = 0;
    n_kill_from_active = 0;
    n_refused = 0;
    n_disabled_active = 0;
    rst_n = 1'b0;
    kill = 1'b0;
    en_wr = 1'b0;
    en_wdata = 1'b0;
    pol_wr = 1'b0;
    pol_h_in = '0;
    pol_l_in = '0;
    on_h_nxt = '0;
    on_l_nxt = '0;
    repeat (2) @(posedge clk);
    #1 rst_n = 1'b1;
    for (longint unsigned k = 0; k < clocks; k++) begin
      @(posedge clk);
      #1;
      // Kills now and then, of one clock or several; enable writes often.
      if (kill) kill = ($urandom_range(3) != 0);
      else kill = ($urandom_range(60) == 0);
      en_wr = ($urandom_range(15) == 0);
      en_wdata = ($urandom_range(3) != 0);
      pol_wr = ($urandom_range(30) == 0);
      pol_h_in = 3'($urandom);
      pol_l_in = 3'($urandom);
      // The generators never ask for both sides of a phase.
      for (int ph = 0; ph < PHASES; ph++) begin
        if ($urandom_range(5) == 0) begin
          case ($urandom_range(
              2
          ))
            0: begin
              on_h_nxt[ph] = 1'b0;
              on_l_nxt[ph] = 1'b0;
            end
            1: begin
              on_h_nxt[ph] = 1'b1;
              on_l_nxt[ph] = 1'b0;
            end
            default: begin
              on_h_nxt[ph] = 1'b0;
              on_l_nxt[ph] = 1'b1;
            end
          endcase
        end
      end
      rst_n = ($urandom_range(10000) != 0);
    end
    @(posedge clk);
    @(posedge clk);
    $display("kills: %0d kill clocks, %0d with an output active before; %0d refused enables",
             n_kill_clocks, n_kill_from_active, n_refused);
    $display(
        "TARGET pw_outstage kill: %0d clock(s) with an output active after i_kill in %0d kill clocks, %0d active with MOE 0 (target 0)",
        n_kill_viol, n_kill_clocks, n_disabled_active);
    if (n_kill_from_active == 0 || n_refused == 0)
      fail("no kill of an active output or no refusal");
    if (n_checks == 0) fail("no checks ran");
    if (n_fail == 0) $display("TEST PASSED: pw_outstage, %0d checks", n_checks);
    else $display("TEST FAILED: pw_outstage, %0d mismatch(es)", n_fail);
    $finish;
  end

  initial begin
    repeat (5_000_000) @(posedge clk);
    $fatal(1, "watchdog: no end after 5000000 clocks");
  end

endmodule
