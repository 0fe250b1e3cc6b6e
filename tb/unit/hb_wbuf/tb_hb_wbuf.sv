// Unit bench of hb_wbuf against a clock-by-clock model of doc/hb_bridge.rst,
// Request queue: a FIFO of ENTRIES requests in accept order; an offer is
// accepted when the count is below ENTRIES (an entry popped in a clock is free
// from the next one). The producer holds an offer until it is accepted.
// +test=random.
module tb_hb_wbuf #(
    parameter int unsigned ENTRIES = 2
);
  import hb_pkg::*;

  localparam int unsigned HALF = 10;
  localparam int unsigned WATCHDOG_CLOCKS = 1_000_000;

  logic                     clk;
  logic                     rst_n;
  logic                     in_valid;
  hb_req_t                  in_req;
  logic                     in_ready;
  hb_req_t                  head;
  logic    [HB_COUNT_W-1:0] count;
  logic                     next_valid;
  logic                     pop;

  initial clk = 1'b0;
  always #(HALF) clk = ~clk;

  hb_wbuf #(
      .ENTRIES(ENTRIES)
  ) u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_in_valid  (in_valid),
      .i_in_req    (in_req),
      .o_in_ready  (in_ready),
      .o_head      (head),
      .o_count     (count),
      .o_next_valid(next_valid),
      .i_pop       (pop)
  );

  hb_req_t         m_q                                                    [$];
  bit              m_valid;
  int unsigned     n_checks;
  int unsigned     n_fail;
  longint unsigned n_clk;
  int unsigned     n_push;
  int unsigned     n_pop;
  int unsigned     cov_full;
  int unsigned     cov_full_push_pop;  // accepted when full, with a pop
  int unsigned     cov_refused;
  int unsigned     n_ready_fail;
  int unsigned     cov_full_offer_pop;  // an offer while full, with a pop

  function automatic void check(bit ok, string what);
    n_checks++;
    if (!ok) begin
      n_fail++;
      $error("clock %0d: %s", n_clk, what);
    end
  endfunction

  always @(negedge clk) begin
    if ($test$plusargs("trace") && n_clk < 20)
      $display(
          "clk %0d rst_n %b valid %b ready %b pop %b count %0d model %0d",
          n_clk,
          rst_n,
          in_valid,
          in_ready,
          pop,
          count,
          m_q.size()
      );
    n_clk++;
    if (m_valid && rst_n) begin
      bit exp_ready;
      if (pop && m_q.size() >= ENTRIES && in_valid) cov_full_offer_pop++;
      exp_ready = m_q.size() < ENTRIES;
      // The queue holds a request in the next clock: the count after this
      // clock's push and pop is not 0.
      check(
          next_valid === ((m_q.size() - ((pop && m_q.size() > 0) ? 1 : 0) +
                             ((in_valid && exp_ready) ? 1 : 0)) != 0),
          $sformatf(
          "next_valid %b (count %0d, push %b, pop %b)",
          next_valid,
          m_q.size(),
          in_valid && exp_ready,
          pop
          ));
      check(32'(count) == m_q.size(), $sformatf("count %0d, expected %0d", count, m_q.size()));
      // The accept rule: the first few mismatches are shown, all are counted,
      // so the FIFO checks stay visible.
      n_checks++;
      if (in_ready !== exp_ready) begin
        n_ready_fail++;
        n_fail++;
        if (n_ready_fail <= 3)
          $error(
              "clock %0d: in_ready %b, expected %b (count %0d, pop %b)",
              n_clk,
              in_ready,
              exp_ready,
              m_q.size(),
              pop
          );
      end
      if (m_q.size() > 0) begin
        check(head === m_q[0], $sformatf("head %p, expected %p", head, m_q[0]));
      end
    end
    if (!rst_n) begin
      m_valid = 1'b1;
      m_q.delete();
    end else if (m_valid) begin
      bit full;
      bit accept;
      full   = m_q.size() >= ENTRIES;
      // The queue follows what the unit took, so that a refused offer does
      // not hide the FIFO checks after it; the accept rule is checked above.
      accept = in_valid && in_ready;
      if (full) cov_full++;
      if (accept && full) cov_full_push_pop++;
      if (in_valid && !accept) cov_refused++;
      if (pop && m_q.size() > 0) begin
        void'(m_q.pop_front());
        n_pop++;
      end
      if (accept) begin
        m_q.push_back(in_req);
        n_push++;
      end
    end
  end

  function automatic hb_req_t rand_req();
    hb_req_t r;
    r.we   = 1'($urandom);
    r.badr = $urandom;
    r.sel  = 4'($urandom);
    r.dat  = $urandom;
    return r;
  endfunction

  // Random offers (held until accepted) and pops, with bursts of each so the
  // queue runs empty and full; resets now and then.
  task automatic t_random();
    int unsigned ops = 20000;
    int unsigned push_pct = 50;
    int unsigned pop_pct = 50;
    void'($value$plusargs("ops=%d", ops));
    in_valid = 1'b0;
    in_req   = rand_req();
    for (int i = 0; i < int'(ops); i++) begin
      bit accepted;
      if (i % 200 == 0) begin
        push_pct = $urandom_range(10, 90);
        pop_pct  = $urandom_range(10, 90);
      end
      @(posedge clk);
      #2;
      // The offer of the last clock, if it was accepted, is done.
      accepted = !in_valid || in_ready_r;
      if (accepted) begin
        in_valid = $urandom_range(99) < push_pct;
        in_req   = rand_req();
      end
      pop = (m_q.size() > 0) && ($urandom_range(99) < pop_pct);
      if ($urandom_range(2999) == 0) begin
        rst_n = 1'b0;
        @(posedge clk);
        #2 rst_n = 1'b1;
        in_valid = 1'b0;
        pop = 1'b0;
      end
    end
    @(posedge clk);
    #2 in_valid = 1'b0;
    pop = 1'b0;
  endtask

  // in_ready as the edge took it (the offer was accepted at that edge).
  logic in_ready_r;
  always @(posedge clk) in_ready_r <= in_ready;

  initial begin
    repeat (WATCHDOG_CLOCKS) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d clocks", WATCHDOG_CLOCKS);
  end

  initial begin
    string name = "random";
    int unsigned seed = 1;
    n_checks = 0;
    n_fail = 0;
    n_clk = 0;
    n_push = 0;
    n_pop = 0;
    cov_full = 0;
    cov_full_push_pop = 0;
    cov_refused = 0;
    n_ready_fail = 0;
    cov_full_offer_pop = 0;
    m_valid = 1'b0;
    void'($value$plusargs("test=%s", name));
    if ($value$plusargs("seed=%d", seed)) process::self().srandom(seed);
    rst_n = 1'b0;
    in_valid = 1'b0;
    pop = 1'b0;
    in_req = rand_req();
    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;
    if (name == "random") t_random();
    else begin
      n_fail++;
      $error("unknown test %s", name);
    end
    repeat (3) @(posedge clk);
    $display(
        "coverage: %0d pushes, %0d pops, %0d clocks full, %0d offers when full with a pop, %0d accepted when full, %0d refused",
        n_push, n_pop, cov_full, cov_full_offer_pop, cov_full_push_pop, cov_refused);
    if (n_checks == 0 || cov_full == 0 || n_push == 0 || cov_full_offer_pop == 0) begin
      n_fail++;
      $error(
          "no checks ran, or the queue never filled or was never offered to while full with a pop");
    end
    if (n_ready_fail != 0) $display("in_ready: %0d clocks against the accept rule", n_ready_fail);
    if (n_fail == 0) $display("TEST PASSED: %s, %0d checks", name, n_checks);
    else $display("TEST FAILED: %s, %0d mismatch(es)", name, n_fail);
    $finish;
  end

endmodule
