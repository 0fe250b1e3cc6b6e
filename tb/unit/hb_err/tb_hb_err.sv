// Unit bench of hb_err against a clock-by-clock model of doc/hb_bridge.rst,
// Errors and interrupt: sticky causes, the first error's address (an access
// before a bad cycle of the same clock), the saturating bad-cycle count,
// o_irq and the clear. +test=directed or random (+ops=N), or sat.
module tb_hb_err;
  import hb_pkg::*;

  localparam int unsigned HALF = 10;
  localparam int unsigned WATCHDOG_CLOCKS = 2_000_000;
  localparam int unsigned BAD_MAX = 65535;

  logic        clk;
  logic        rst_n;
  logic        end_v;
  logic        end_we;
  logic        end_err;
  logic        end_tmo;
  logic [31:0] end_badr;
  logic        bad;
  logic [31:0] bad_badr;
  logic        clr;
  logic [ 3:0] cause;
  logic [31:0] addr;
  logic [15:0] bad_cycles;
  logic        irq;

  initial clk = 1'b0;
  always #(HALF) clk = ~clk;

  hb_err u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_end       (end_v),
      .i_end_we    (end_we),
      .i_end_err   (end_err),
      .i_end_tmo   (end_tmo),
      .i_end_badr  (end_badr),
      .i_bad       (bad),
      .i_bad_badr  (bad_badr),
      .i_clr       (clr),
      .o_cause     (cause),
      .o_addr      (addr),
      .o_bad_cycles(bad_cycles),
      .o_irq       (irq)
  );

  // Model state: the outputs of this clock.
  bit                     m_valid;
  logic            [ 3:0] m_cause;
  logic            [31:0] m_addr;
  int unsigned            m_bad;
  int unsigned            n_checks;
  int unsigned            n_fail;
  longint unsigned        n_clk;
  int unsigned            cov_same_clock;  // access and bad events in one clock, from clear
  int unsigned            cov_clr_event;  // an event in a clear clock

  always @(negedge clk) begin
    n_clk++;
    if (m_valid) begin
      n_checks++;
      if (cause !== m_cause || addr !== m_addr || 32'(bad_cycles) !== m_bad ||
          irq !== (m_cause != 0)) begin
        n_fail++;
        $error(
            "clock %0d: cause %b addr %h bad %0d irq %b, expected cause %b addr %h bad %0d irq %b",
            n_clk, cause, addr, bad_cycles, irq, m_cause, m_addr, m_bad, m_cause != 0);
      end
    end
    if (!rst_n) begin
      m_valid = 1'b1;
      m_cause = '0;
      m_addr  = '0;
      m_bad   = 0;
    end else if (m_valid) begin
      logic [3:0] ev;
      bit acc_ev;
      logic [31:0] ev_addr;
      ev = '0;
      if (end_v && end_err) ev[end_we?HB_CAUSE_WR_ERR : HB_CAUSE_RD_ERR] = 1'b1;
      if (end_v && end_tmo) ev[HB_CAUSE_TIMEOUT] = 1'b1;
      acc_ev = ev != 0;
      if (bad) ev[HB_CAUSE_BAD_CYCLE] = 1'b1;
      ev_addr = acc_ev ? end_badr : bad_badr;
      if (acc_ev && bad && (clr || m_cause == 0)) cov_same_clock++;
      if (clr && ev != 0) cov_clr_event++;
      if (clr) begin
        m_cause = ev;
        m_addr  = (ev != 0) ? ev_addr : '0;
        m_bad   = bad ? 1 : 0;
      end else begin
        if (m_cause == 0 && ev != 0) m_addr = ev_addr;
        m_cause = m_cause | ev;
        if (bad && m_bad < BAD_MAX) m_bad++;
      end
    end
  end

  task automatic drive_idle();
    end_v = 1'b0;
    end_we = 1'b0;
    end_err = 1'b0;
    end_tmo = 1'b0;
    end_badr = $urandom;
    bad = 1'b0;
    bad_badr = $urandom;
    clr = 1'b0;
  endtask

  // One clock of inputs, changed 2 units after the edge.
  task automatic step(input bit e, input bit we, input int unsigned how, input bit b, input bit c);
    @(posedge clk);
    #2;
    drive_idle();
    end_v   = e;
    end_we  = we;
    end_err = how == 1;
    end_tmo = how == 2;
    bad     = b;
    clr     = c;
  endtask

  task automatic t_directed();
    // Write ERR, then read ERR: the first address stays.
    step(1, 1, 1, 0, 0);
    step(1, 0, 1, 0, 0);
    step(0, 0, 0, 0, 0);
    // Clear, then timeout and bad cycle in one clock: the access's address.
    step(0, 0, 0, 0, 1);
    step(1, 0, 2, 1, 0);
    step(0, 0, 0, 0, 0);
    // Clear in the clock of an event: the event is kept.
    step(1, 1, 1, 0, 1);
    step(0, 0, 0, 0, 0);
    // An ACK (end without error) is no event.
    step(0, 0, 0, 0, 1);
    step(1, 1, 0, 0, 0);
    step(1, 0, 0, 0, 0);
    step(0, 0, 0, 1, 0);
    step(0, 0, 0, 1, 0);
    step(0, 0, 0, 0, 0);
    // Reset clears the status.
    @(posedge clk);
    #2 rst_n = 1'b0;
    @(posedge clk);
    #2 rst_n = 1'b1;
    step(0, 0, 0, 0, 0);
    step(0, 0, 0, 0, 0);
  endtask

  task automatic t_random();
    int unsigned ops = 20000;
    void'($value$plusargs("ops=%d", ops));
    repeat (ops) begin
      int unsigned roll = $urandom_range(99);
      bit e = roll < 40;
      int unsigned how = $urandom_range(2);
      step(e, $urandom_range(1), how, $urandom_range(99) < 15, $urandom_range(99) < 8);
      if ($urandom_range(999) == 0) begin
        @(posedge clk);
        #2 rst_n = 1'b0;
        @(posedge clk);
        #2 rst_n = 1'b1;
      end
    end
  endtask

  // 65,537 bad cycles: the count stops at 65,535; a clear restarts it.
  task automatic t_sat();
    repeat (65537) step(0, 0, 0, 1, 0);
    step(0, 0, 0, 0, 0);
    step(0, 0, 0, 0, 0);
    if (bad_cycles !== 16'hFFFF) begin
      n_fail++;
      $error("bad-cycle count %0d after 65,537 bad cycles, expected 65535", bad_cycles);
    end
    step(0, 0, 0, 1, 1);
    step(0, 0, 0, 0, 0);
  endtask

  initial begin
    repeat (WATCHDOG_CLOCKS) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d clocks", WATCHDOG_CLOCKS);
  end

  initial begin
    string name = "directed";
    int unsigned seed = 1;
    n_checks = 0;
    n_fail = 0;
    n_clk = 0;
    m_valid = 1'b0;
    cov_same_clock = 0;
    cov_clr_event = 0;
    void'($value$plusargs("test=%s", name));
    if ($value$plusargs("seed=%d", seed)) process::self().srandom(seed);
    rst_n = 1'b0;
    drive_idle();
    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;
    case (name)
      "directed": t_directed();
      "random": t_random();
      "sat": t_sat();
      default: begin
        n_fail++;
        $error("unknown test %s", name);
      end
    endcase
    step(0, 0, 0, 0, 0);
    step(0, 0, 0, 0, 0);
    $display("coverage: access and bad cycle in one clock %0d, event in a clear clock %0d",
             cov_same_clock, cov_clr_event);
    if (n_checks == 0) begin
      n_fail++;
      $error("no checks ran");
    end
    if (n_fail == 0) $display("TEST PASSED: %s, %0d checks", name, n_checks);
    else $display("TEST FAILED: %s, %0d mismatch(es)", name, n_fail);
    $finish;
  end

endmodule
