// ud_rx unit bench: the receiver's entries, clock by clock, against the
// receiver model of ud_top_pkg (doc/ud_port.rst, Receiver): start edge,
// sample clocks, glitch, framing error, break, gap and overrun marking with a
// random FIFO ready, at random bit times, line faults and resets.
module tb_ud_rx
  import ud_line_pkg::*;
  import ud_top_pkg::*;
#(
    parameter int unsigned CLK_DIV  = 139,
    parameter int unsigned GAP_BITS = 100
);
  localparam int unsigned HALF = 10;
  localparam int unsigned ERROR_STOP = 20;
  localparam int unsigned H = CLK_DIV / 2;

  logic clk;
  initial clk = 1'b0;
  always #(HALF) clk = ~clk;
  logic rst_n;
  logic ready;

  ud_uart_if #(.CLK_DIV(CLK_DIV)) line (.i_clk(clk));
  assign line.tx = 1'b1;

  // The entry as the port's package packs it: {ovr, kind[1:0], data[7:0]}.
  logic        valid;
  logic [10:0] entry;

  ud_rx #(
      .CLK_DIV (CLK_DIV),
      .GAP_BITS(GAP_BITS)
  ) dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_rx   (line.rx),
      .o_valid(valid),
      .o_entry(entry),
      .i_ready(ready)
  );

  ud_rx_model rxm;
  int unsigned n_checks;
  int unsigned n_fail;
  int unsigned n_entries;
  int unsigned n_lost;
  int unsigned n_kind[4];
  bit ovr_flag;
  bit rst_prev;
  // The entries compared, for the sample-clock count.
  entry_t seen_q[$];

  function automatic void fail(string what);
    n_fail++;
    $error("%s", what);
    if (n_fail >= ERROR_STOP) begin
      $display("TEST FAILED: stopped after %0d mismatches", n_fail);
      $finish;
    end
  endfunction

  function automatic void chk(bit ok, string what);
    n_checks++;
    if (!ok) fail(what);
  endfunction

  // At the falling edge of clock n: the entry register of clock n against
  // the model's entry for clock n, then the model steps to clock n+1.
  always @(negedge clk) begin
    if (rxm != null) begin
      entry_t e;
      bit due;
      due = rxm.out_q.size() > 0 && rxm.out_q[0].clk == line.clk_count;
      if (!rst_prev) begin
        chk(valid === 1'b0, $sformatf(
            "clock %0d after a reset edge: o_valid %b", line.clk_count, valid));
        ovr_flag = 1'b0;
      end else if (due) begin
        e = rxm.out_q.pop_front();
        e.ovr = ovr_flag;
        chk(valid === 1'b1 && entry === {e.ovr, e.kind, e.data}, $sformatf(
            "clock %0d: o_valid %b entry %h, expected entry ovr %b kind %0d data %h",
            line.clk_count,
            valid,
            entry,
            e.ovr,
            e.kind,
            e.data
            ));
        n_entries++;
        n_kind[e.kind]++;
        seen_q.push_back(e);
        // Taken when the FIFO has room; else lost, and the next one kept
        // carries ovr.
        if (ready) ovr_flag = 1'b0;
        else begin
          ovr_flag = 1'b1;
          n_lost++;
        end
      end else begin
        chk(valid === 1'b0, $sformatf(
            "clock %0d: o_valid %b with no entry due (entry %h)", line.clk_count, valid, entry));
      end
      rst_prev = rst_n;
      // The model's clock is the bench's: clock n at this falling edge.
      rxm.clk  = line.clk_count;
      rxm.step(rst_n, line.rx);
    end
  end

  // The FIFO's room: full in runs, changing 2 time units after each edge.
  int unsigned full_pct;
  always @(posedge clk) #2 ready = ($urandom_range(99) >= full_pct);

  function automatic send_byte_t nb(logic [7:0] data, int unsigned milli = 0);
    send_byte_t b;
    b.data = data;
    b.kind = SEND_NORMAL;
    b.bit_milli = milli;
    b.idle = 0;
    b.len = 0;
    b.pin_at = 0;
    return b;
  endfunction

  task automatic send_q(input send_byte_t q[$]);
    line.send_all(q);
    line.send_done();
  endtask

  initial begin
    longint unsigned limit = 60_000_000;
    void'($value$plusargs("max_clocks=%d", limit));
    repeat (limit) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d clocks", limit);
  end

  initial begin
    int unsigned seed = 1;
    int unsigned rounds = 200;
    int unsigned at[3] = '{H, H - 1, H + 1};
    int unsigned right[3];
    send_byte_t q[$];
    n_checks = 0;
    n_fail = 0;
    n_entries = 0;
    n_lost = 0;
    foreach (n_kind[i]) n_kind[i] = 0;
    ovr_flag = 1'b0;
    rst_prev = 1'b0;
    full_pct = 0;
    void'($value$plusargs("rounds=%d", rounds));
    if ($value$plusargs("seed=%d", seed)) process::self().srandom(seed);
    rst_n = 1'b0;
    rxm   = new(CLK_DIV, GAP_BITS);
    repeat (4) @(posedge clk);
    #2 rst_n = 1'b1;
    // The sample clock: every bit right only at pin sample s + b D + H; the
    // same bits one clock early and late.
    foreach (at[k]) begin
      q.delete();
      for (int i = 0; i < 8; i++) begin
        automatic send_byte_t b = nb(8'($urandom));
        b.kind   = SEND_PIN;
        b.pin_at = at[k];
        q.push_back(b);
      end
      seen_q.delete();
      send_q(q);
      repeat (2 * CLK_DIV) @(posedge clk);
      // The bytes the receiver took right, in order.
      right[k] = 0;
      foreach (seen_q[i]) begin
        if (right[k] < 8 && seen_q[i].kind == E_BYTE && seen_q[i].data == q[right[k]].data)
          right[k]++;
      end
      repeat (longint'(GAP_BITS) * CLK_DIV + 20 * CLK_DIV) @(posedge clk);
    end
    chk(right[0] == 8 && right[1] == 0 && right[2] == 0, $sformatf(
        "sample clock: %0d, %0d, %0d of 8 bytes right at H, H-1, H+1", right[0], right[1], right[2]
        ));
    $display(
        "TARGET ud_rx_sample_clock_d%0d: bits right only at pin sample s + %0d b + %0d: %0d of 8 bytes right; one clock early %0d, one clock late %0d (target 8, 0, 0)",
        CLK_DIV, CLK_DIV, H, right[0], right[1], right[2]);
    // Random rounds: bytes at bit times within 3.5 %, glitches, framing
    // errors, breaks, gaps, a full FIFO and resets.
    for (int r = 0; r < int'(rounds); r++) begin
      automatic int unsigned n = $urandom_range(1, 6);
      automatic int unsigned milli = CLK_DIV * (966 + $urandom_range(68));
      full_pct = ($urandom_range(3) == 0) ? $urandom_range(90) : 0;
      q.delete();
      for (int i = 0; i < int'(n); i++) begin
        automatic send_byte_t  b = nb(8'($urandom), milli);
        automatic int unsigned roll = $urandom_range(19);
        if (roll == 0) begin
          b.kind = SEND_GLITCH;
          b.len  = $urandom_range(1, H);
        end else if (roll == 1) begin
          b.kind = SEND_FRAMING;
        end else if (roll == 2) begin
          b.kind = SEND_BREAK;
          b.len  = $urandom_range(10 * CLK_DIV, 14 * CLK_DIV);
        end else if (roll == 3) begin
          b.idle = $urandom_range(GAP_BITS * CLK_DIV - CLK_DIV, GAP_BITS * CLK_DIV + CLK_DIV);
        end else if (roll < 6) begin
          b.idle = $urandom_range(3 * CLK_DIV);
        end
        q.push_back(b);
      end
      if ($urandom_range(15) == 0) begin
        fork
          send_q(q);
          begin
            repeat ($urandom_range(1, 10 * CLK_DIV)) @(posedge clk);
            #2 rst_n = 1'b0;
            repeat ($urandom_range(1, 3)) @(posedge clk);
            #2 rst_n = 1'b1;
          end
        join
      end else begin
        send_q(q);
      end
      repeat ($urandom_range(
          4
      ) == 0 ? longint'(GAP_BITS) * CLK_DIV + 2 * CLK_DIV : $urandom_range(
          2 * CLK_DIV
      ))
      @(posedge clk);
    end
    repeat (longint'(GAP_BITS) * CLK_DIV + 20 * CLK_DIV) @(posedge clk);
    chk(rxm.out_q.size() == 0, $sformatf("%0d model entries never compared", rxm.out_q.size()));
    $display(
        "coverage: %0d entries (BYTE %0d FE %0d GAP %0d BREAK %0d), %0d lost to a full FIFO, %0d glitches",
        n_entries, n_kind[0], n_kind[1], n_kind[2], n_kind[3], n_lost, rxm.n_glitch);
    if (n_entries == 0 || n_kind[1] == 0 || n_kind[2] == 0 || n_kind[3] == 0 || n_lost == 0)
      fail("an entry kind or the overrun was not exercised");
    $display("checks: %0d", n_checks);
    if (n_fail == 0) $display("TEST PASSED: ud_rx, %0d checks", n_checks);
    else $display("TEST FAILED: ud_rx, %0d mismatch(es)", n_fail);
    $finish;
  end

endmodule
