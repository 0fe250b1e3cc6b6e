// Unit bench of hb_wb_master against a clock-by-clock model of
// doc/hb_bridge.rst, Wishbone master: IDLE and ACCESS, ERR over ACK, the
// no-answer timeout of T_eff wait clocks (0 means 256) taken in the start
// clock, CYC low for a clock between accesses, the head shown while CYC is
// high. +test=random (+ops=N) or timeouts.
module tb_hb_wb_master;
  import hb_pkg::*;

  localparam int unsigned HALF = 10;
  localparam int unsigned WATCHDOG_CLOCKS = 2_000_000;

  logic                   clk;
  logic                   rst_n;
  logic                   start;
  hb_req_t                head;
  logic                   wb_cyc;
  logic                   wb_stb;
  logic                   wb_we;
  logic    [WB_ADR_W-1:0] wb_adr;
  logic    [WB_SEL_W-1:0] wb_sel;
  logic    [WB_DAT_W-1:0] wb_dat;
  logic                   wb_ack;
  logic                   wb_err;
  logic    [         7:0] timeout;
  logic                   end_v;
  logic                   end_err;
  logic                   end_tmo;

  initial clk = 1'b0;
  always #(HALF) clk = ~clk;

  hb_wb_master u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_start     (start),
      .i_head      (head),
      .o_wb_cyc    (wb_cyc),
      .o_wb_stb    (wb_stb),
      .o_wb_we     (wb_we),
      .o_wb_adr    (wb_adr),
      .o_wb_sel    (wb_sel),
      .o_wb_dat    (wb_dat),
      .i_wb_ack    (wb_ack),
      .i_wb_err    (wb_err),
      .i_wb_timeout(timeout),
      .o_end       (end_v),
      .o_end_err   (end_err),
      .o_end_tmo   (end_tmo)
  );

  // Model: state of this clock.
  bit              m_valid;
  bit              m_access;
  int unsigned     m_wcnt;
  int unsigned     m_teff;
  int unsigned     n_checks;
  int unsigned     n_fail;
  longint unsigned n_clk;
  int unsigned     cov_end                               [3];  // ACK, ERR, timeout
  int unsigned     cov_longest;
  int unsigned     cov_ignored;  // ACK or ERR while idle

  function automatic void check(bit ok, string what);
    n_checks++;
    if (!ok) begin
      n_fail++;
      $error("clock %0d: %s", n_clk, what);
    end
  endfunction

  always @(negedge clk) begin
    bit e;
    bit e_err;
    bit e_tmo;
    n_clk++;
    e = 1'b0;
    e_err = 1'b0;
    e_tmo = 1'b0;
    if (m_access) begin
      e_err = wb_err;
      e_tmo = !wb_ack && !wb_err && m_wcnt == m_teff;
      e = wb_ack || wb_err || e_tmo;
    end
    if (m_valid && rst_n) begin
      check(wb_cyc === m_access && wb_stb === m_access, $sformatf(
            "cyc %b stb %b, expected %b", wb_cyc, wb_stb, m_access));
      if (m_access) begin
        check(
            wb_we === head.we && wb_adr === head.badr[31:2] && wb_sel === head.sel &&
                  wb_dat === head.dat,
            $sformatf(
            "access shows we %b adr %h sel %b dat %h, head we %b adr %h sel %b dat %h",
            wb_we,
            wb_adr,
            wb_sel,
            wb_dat,
            head.we,
            head.badr[31:2],
            head.sel,
            head.dat
            ));
      end
      check(end_v === e && (!e || (end_err === e_err && end_tmo === e_tmo)), $sformatf(
            "end %b err %b tmo %b, expected %b %b %b (wait %0d of %0d)",
            end_v,
            end_err,
            end_tmo,
            e,
            e_err,
            e_tmo,
            m_wcnt,
            m_teff
            ));
    end
    if (!rst_n) begin
      m_valid  = 1'b1;
      m_access = 1'b0;
      m_wcnt   = 0;
    end else if (m_valid) begin
      if (!m_access && (wb_ack || wb_err)) cov_ignored++;
      if (m_access) begin
        if (e) begin
          m_access = 1'b0;
          cov_end[e_err?1 : (e_tmo?2 : 0)]++;
          if (m_wcnt > cov_longest) cov_longest = m_wcnt;
        end else begin
          m_wcnt++;
        end
      end else if (start) begin
        m_access = 1'b1;
        m_wcnt   = 0;
        m_teff   = (timeout == 0) ? 256 : int'(timeout);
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

  // Random starts, answers, ACK with ERR, answers while idle; the head
  // changes only while no access runs; the timeout changes only in a clock
  // that cannot start an access, the next one included.
  task automatic t_random(input int unsigned max_tmo);
    int unsigned ops = 20000;
    int unsigned ans_pct = 30;
    bit hold_start = 1'b0;
    void'($value$plusargs("ops=%d", ops));
    for (int i = 0; i < int'(ops); i++) begin
      if (i % 300 == 0) ans_pct = $urandom_range(2, 60);
      @(posedge clk);
      #2;
      start  = !hold_start && $urandom_range(99) < 50;
      wb_ack = $urandom_range(99) < ans_pct;
      wb_err = $urandom_range(99) < ans_pct / 3;
      if (!m_access) head = rand_req();
      hold_start = 1'b0;
      if (!m_access && !start && $urandom_range(9) == 0) begin
        timeout = (max_tmo == 0) ? 8'($urandom) : 8'($urandom_range(1, max_tmo));
        hold_start = 1'b1;
      end
      if ($urandom_range(4999) == 0) begin
        rst_n = 1'b0;
        @(posedge clk);
        #2 rst_n = 1'b1;
      end
    end
    @(posedge clk);
    #2 start = 1'b0;
    wb_ack = 1'b0;
    wb_err = 1'b0;
  endtask

  // No answer at timeouts 1, 2, 100, 255 and 0 (256), and an answer in the
  // last wait clock.
  task automatic t_timeouts();
    logic [7:0] values[5] = '{8'd1, 8'd2, 8'd100, 8'd255, 8'd0};
    foreach (values[v]) begin
      for (int late = 0; late < 2; late++) begin
        int unsigned teff = (values[v] == 0) ? 256 : int'(values[v]);
        @(posedge clk);
        #2 timeout = values[v];
        head = rand_req();
        @(posedge clk);
        #2 start = 1'b1;
        @(posedge clk);
        #2 start = 1'b0;
        repeat (teff) @(posedge clk);
        #2 wb_ack = late == 1;
        @(posedge clk);
        #2 wb_ack = 1'b0;
        repeat (3) @(posedge clk);
      end
    end
  endtask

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
    cov_end = '{0, 0, 0};
    cov_longest = 0;
    cov_ignored = 0;
    m_valid = 1'b0;
    m_access = 1'b0;
    m_wcnt = 0;
    m_teff = 256;
    void'($value$plusargs("test=%s", name));
    if ($value$plusargs("seed=%d", seed)) process::self().srandom(seed);
    rst_n = 1'b0;
    start = 1'b0;
    wb_ack = 1'b0;
    wb_err = 1'b0;
    timeout = 8'd4;
    head = rand_req();
    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;
    case (name)
      "random": t_random(12);
      "random_wide": t_random(0);
      "timeouts": t_timeouts();
      default: begin
        n_fail++;
        $error("unknown test %s", name);
      end
    endcase
    repeat (300) @(posedge clk);
    $display(
        "coverage: ends by ACK %0d, ERR %0d, timeout %0d; longest wait %0d; answers while idle %0d",
        cov_end[0], cov_end[1], cov_end[2], cov_longest, cov_ignored);
    if (n_checks == 0) begin
      n_fail++;
      $error("no checks ran");
    end
    if (n_fail == 0) $display("TEST PASSED: %s, %0d checks", name, n_checks);
    else $display("TEST FAILED: %s, %0d mismatch(es)", name, n_fail);
    $finish;
  end

endmodule
