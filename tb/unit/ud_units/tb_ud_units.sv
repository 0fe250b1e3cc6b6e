// Unit benches of ud_tx, ud_fifo and ud_wb_master, clock by clock against
// models written from doc/ud_port.rst (Transmitter; FIFOs; Wishbone master),
// random stimulus on fixed seeds with resets, one unit per +unit=NAME.
module tb_ud_units #(
    parameter int unsigned CLK_DIV    = 16,
    parameter int unsigned DEPTH      = 5,
    parameter int unsigned WB_TIMEOUT = 4
);
  localparam int unsigned HALF = 10;
  localparam int unsigned ERROR_STOP = 20;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic clk;
  initial clk = 1'b0;
  always #(HALF) clk = ~clk;
  logic rst_n;
  longint unsigned clk_count;
  initial clk_count = 0;
  always @(posedge clk) clk_count <= clk_count + 1;

  int unsigned n_checks;
  int unsigned n_fail;
  string unit_name;

  function automatic void chk(bit ok, string what);
    n_checks++;
    if (!ok) begin
      n_fail++;
      $error("clock %0d: %s", clk_count, what);
      if (n_fail >= ERROR_STOP) begin
        $display("TEST FAILED: %s, stopped after %0d mismatches", unit_name, n_fail);
        $finish;
      end
    end
  endfunction

  // ---------------------------------------------------------------- ud_tx
  logic       tx_valid;
  logic [7:0] tx_data;
  logic       tx_pop;
  logic       tx_line;
  logic [7:0] tx_q     [$];

  ud_tx #(
      .CLK_DIV(CLK_DIV)
  ) u_tx (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(tx_valid),
      .i_data (tx_data),
      .o_pop  (tx_pop),
      .o_tx   (tx_line)
  );
  assign tx_valid = tx_q.size() > 0;
  assign tx_data  = tx_valid ? tx_q[0] : 8'hXX;

  // Model: clocks into the current frame (0: idle) and its bits.
  int unsigned               m_pos;
  logic        [        9:0] m_bits;
  int unsigned               tx_frames;
  int unsigned               tx_b2b;

  // ---------------------------------------------------------------- ud_fifo
  logic                      f_push;
  logic        [        9:0] f_wdata;
  logic                      f_ready;
  logic                      f_valid;
  logic        [        9:0] f_rdata;
  logic                      f_pop;
  logic        [COUNT_W-1:0] f_count;
  logic        [        9:0] f_q         [$];
  int unsigned               f_full_seen;

  ud_fifo #(
      .WIDTH(10),
      .DEPTH(DEPTH)
  ) u_fifo (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_push (f_push),
      .i_data (f_wdata),
      .o_ready(f_ready),
      .o_valid(f_valid),
      .o_data (f_rdata),
      .i_pop  (f_pop),
      .o_count(f_count)
  );

  // ---------------------------------------------------------------- ud_wb_master
  logic        m_req;
  logic        m_req_we;
  logic [29:0] m_req_adr;
  logic [ 3:0] m_req_sel;
  logic [31:0] m_req_dat;
  logic        w_cyc;
  logic        w_stb;
  logic        w_we;
  logic [29:0] w_adr;
  logic [ 3:0] w_sel;
  logic [31:0] w_dat;
  logic        w_ack;
  logic        w_err;
  logic        w_end;
  logic        w_end_err;
  logic        w_end_tmo;

  ud_wb_master #(
      .WB_TIMEOUT(WB_TIMEOUT)
  ) u_master (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_req    (m_req),
      .i_req_we (m_req_we),
      .i_req_adr(m_req_adr),
      .i_req_sel(m_req_sel),
      .i_req_dat(m_req_dat),
      .o_wb_cyc (w_cyc),
      .o_wb_stb (w_stb),
      .o_wb_we  (w_we),
      .o_wb_adr (w_adr),
      .o_wb_sel (w_sel),
      .o_wb_dat (w_dat),
      .i_wb_ack (w_ack),
      .i_wb_err (w_err),
      .o_end    (w_end),
      .o_end_err(w_end_err),
      .o_end_tmo(w_end_tmo)
  );

  // Model: in an access, its fields and the clocks it has waited.
  bit                 a_on;
  int unsigned        a_wait;
  logic        [66:0] a_fields;
  int unsigned        n_end    [3];

  // ---------------------------------------------------------------- clock checks
  // At the falling edge of clock n: the outputs of clock n, then the models
  // take the inputs that the next edge samples.
  always @(negedge clk) begin
    if (!rst_n) begin
      m_pos = 0;
      a_on  = 1'b0;
      f_q.delete();
    end else begin
      // ud_tx: o_tx of this clock and the pop.
      bit pop_exp;
      bit end_exp;
      bit err_exp;
      bit tmo_exp;
      chk(tx_line === ((m_pos == 0) ? 1'b1 : m_bits[(m_pos-1)/CLK_DIV]), $sformatf(
          "ud_tx: o_tx %b at frame clock %0d", tx_line, m_pos));
      pop_exp = tx_valid && (m_pos == 0 || m_pos == 10 * CLK_DIV);
      chk(tx_pop === pop_exp, $sformatf("ud_tx: o_pop %b, expected %b", tx_pop, pop_exp));
      // ud_fifo: flags, count and head.
      chk(
          f_ready === (f_q.size() < DEPTH) && f_valid === (f_q.size() > 0) &&
              f_count === COUNT_W'(f_q.size()) && (f_q.size() == 0 || f_rdata === f_q[0]),
          $sformatf(
          "ud_fifo: ready %b valid %b count %0d head %h, model %0d entries head %h",
          f_ready,
          f_valid,
          f_count,
          f_rdata,
          f_q.size(),
          f_q.size() > 0 ? f_q[0] : 10'h0
          ));
      // ud_wb_master: CYC, STB, fields and the end of this clock.
      end_exp = a_on && (w_ack || w_err || a_wait == WB_TIMEOUT - 1);
      err_exp = a_on && w_err;
      tmo_exp = a_on && !w_ack && !w_err && a_wait == WB_TIMEOUT - 1;
      chk(
          w_cyc === a_on && w_stb === a_on && (!a_on || {w_we, w_adr, w_sel, w_dat} === a_fields) &&
              w_end === end_exp && w_end_err === err_exp && w_end_tmo === tmo_exp,
          $sformatf(
          "ud_wb_master: cyc %b end %b err %b tmo %b, expected cyc %b end %b err %b tmo %b (wait %0d)",
          w_cyc,
          w_end,
          w_end_err,
          w_end_tmo,
          a_on,
          end_exp,
          err_exp,
          tmo_exp,
          a_wait
          ));
      // Model steps.
      if (pop_exp) begin
        if (m_pos == 10 * CLK_DIV) tx_b2b++;
        m_bits = {1'b1, tx_q[0], 1'b0};
        m_pos  = 1;
        tx_frames++;
      end else if (m_pos != 0 && m_pos < 10 * CLK_DIV) begin
        m_pos++;
      end else begin
        m_pos = 0;
      end
      if (f_pop && f_q.size() > 0) begin
        void'(f_q.pop_front());
        if (f_push && f_q.size() + 1 < DEPTH) f_q.push_back(f_wdata);
      end else if (f_push && f_q.size() < DEPTH) begin
        f_q.push_back(f_wdata);
      end
      if (f_q.size() == DEPTH) f_full_seen++;
      if (end_exp) begin
        n_end[err_exp?1 : (tmo_exp?2 : 0)]++;
        a_on = 1'b0;
      end else if (a_on) begin
        a_wait++;
      end else if (m_req) begin
        a_on = 1'b1;
        a_wait = 0;
        a_fields = {m_req_we, m_req_adr, m_req_sel, m_req_dat};
      end
    end
  end

  // The pops of ud_tx take the head at the next edge.
  always @(posedge clk) if (rst_n && tx_pop && tx_q.size() > 0) void'(tx_q.pop_front());

  // ---------------------------------------------------------------- stimulus
  // Inputs change 2 time units after the rising edge.
  initial begin
    longint unsigned limit = 4_000_000;
    void'($value$plusargs("max_clocks=%d", limit));
    repeat (limit) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d clocks", limit);
  end

  initial begin
    int unsigned seed = 1;
    int unsigned clocks_n = 200000;
    n_checks = 0;
    n_fail = 0;
    tx_frames = 0;
    tx_b2b = 0;
    f_full_seen = 0;
    foreach (n_end[i]) n_end[i] = 0;
    m_pos = 0;
    a_on = 1'b0;
    unit_name = "units";
    void'($value$plusargs("clocks=%d", clocks_n));
    if ($value$plusargs("seed=%d", seed)) process::self().srandom(seed);
    rst_n = 1'b0;
    f_push = 1'b0;
    f_pop = 1'b0;
    f_wdata = '0;
    m_req = 1'b0;
    m_req_we = 1'b0;
    m_req_adr = '0;
    m_req_sel = '0;
    m_req_dat = '0;
    w_ack = 1'b0;
    w_err = 1'b0;
    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;
    for (int n = 0; n < int'(clocks_n); n++) begin
      automatic int unsigned phase = (n / 5000) % 4;
      @(posedge clk);
      #2;
      if ($urandom_range(20000) == 0) rst_n = 1'b0;
      else rst_n = 1'b1;
      // ud_tx: bytes arrive in bursts, sometimes slower than the line.
      if (tx_q.size() < 3 && $urandom_range(phase == 0 ? 4 * CLK_DIV : 40) == 0) begin
        tx_q.push_back(8'($urandom));
      end
      if (!rst_n) tx_q.delete();
      // ud_fifo: runs that fill it and runs that empty it.
      f_push = $urandom_range(99) < ((phase % 2 == 0) ? 70 : 30);
      // The users never pop an empty FIFO (doc/ud_port.rst, FIFOs); a push into
      // a full one is allowed and not taken.
      f_pop = ($urandom_range(99) < ((phase % 2 == 0) ? 30 : 70)) && f_q.size() > 0;
      f_wdata = 10'($urandom);
      // ud_wb_master: requests while idle, answers at random.
      m_req = !w_cyc && $urandom_range(3) == 0;
      m_req_we = $urandom_range(1);
      m_req_adr = 30'($urandom);
      m_req_sel = 4'($urandom);
      m_req_dat = $urandom;
      w_ack = $urandom_range(99) < ((phase == 3) ? 0 : 25);
      w_err = $urandom_range(99) < ((phase == 2) ? 20 : ((phase == 3) ? 0 : 4));
    end
    // Quiet inputs while the last frames drain.
    @(posedge clk);
    #2;
    f_push = 1'b0;
    f_pop  = 1'b0;
    m_req  = 1'b0;
    repeat (12 * CLK_DIV) @(posedge clk);
    $display(
        "coverage: ud_tx %0d frames (%0d back to back); ud_fifo full in %0d clocks; ud_wb_master %0d ACK, %0d ERR, %0d timeouts",
        tx_frames, tx_b2b, f_full_seen, n_end[0], n_end[1], n_end[2]);
    if (tx_b2b == 0 || f_full_seen == 0 || n_end[0] == 0 || n_end[1] == 0 || n_end[2] == 0) begin
      n_fail++;
      $error("a case was not exercised");
    end
    $display("checks: %0d", n_checks);
    if (n_fail == 0) $display("TEST PASSED: %s, %0d checks", unit_name, n_checks);
    else $display("TEST FAILED: %s, %0d mismatch(es)", unit_name, n_fail);
    $finish;
  end

endmodule
