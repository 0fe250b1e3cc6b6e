// Unit bench of pw_compare against the specification (Compare and
// reference): the reference of each mode and direction, the force, and the
// registered demand, with random counter, compare and force values around
// the compare and at the ends of their ranges; every clock checked.
module tb_pw_compare #(
    parameter int unsigned CNT_W = 16
);
  /* verilator lint_off BLKSEQ */
  localparam int unsigned HALF = 10;
  localparam int unsigned CNT_MAX = (1 << CNT_W) - 1;

  logic             clk;
  logic             rst_n;
  logic [CNT_W-1:0] cnt;
  logic             dir;
  logic             mode_ud;
  logic [  CNT_W:0] cmp;
  logic [      1:0] force_val;
  logic [      1:0] dem;

  initial clk = 1'b0;
  always #(HALF) clk = ~clk;

  pw_compare #(
      .CNT_W(CNT_W)
  ) dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_cnt        (cnt),
      .i_dir        (dir),
      .i_mode_updown(mode_ud),
      .i_cmp        (cmp),
      .i_force      (pw_pkg::pw_force_e'(force_val)),
      .o_dem        (dem)
  );

  bit              known;
  int unsigned     m_dem;
  longint unsigned clk_no;
  longint unsigned n_checks;
  int unsigned     n_fail;
  longint unsigned n_dem    [3];

  always @(negedge clk) begin
    bit ref_high;
    clk_no++;
    if (known && rst_n) begin
      n_checks++;
      if (dem !== 2'(m_dem)) begin
        n_fail++;
        $error("clock %0d: demand %0d, expected %0d", clk_no, dem, m_dem);
      end
      n_dem[m_dem]++;
    end
    if (!rst_n) begin
      known = 1'b1;
      m_dem = 0;
    end else if (known) begin
      // Counting down: c <= C, and a compare of 0 is never high.
      if (mode_ud && dir) ref_high = (cnt <= cmp) && (cmp != 0);
      else ref_high = (cnt < cmp);
      case (force_val)
        2'd0: m_dem = ref_high ? 1 : 2;
        2'd1: m_dem = 0;
        2'd2: m_dem = 1;
        default: m_dem = 2;
      endcase
    end
  end

  initial begin
    longint unsigned clocks = 100000;
    int unsigned seed = 1;
    void'($value$plusargs("clocks=%d", clocks));
    if ($value$plusargs("seed=%d", seed)) process::self().srandom(seed);
    known = 1'b0;
    clk_no = 0;
    n_checks = 0;
    n_fail = 0;
    n_dem = '{0, 0, 0};
    rst_n = 1'b0;
    cnt = '0;
    dir = 1'b0;
    mode_ud = 1'b0;
    cmp = '0;
    force_val = 2'd0;
    repeat (2) @(posedge clk);
    #1 rst_n = 1'b1;
    for (longint unsigned k = 0; k < clocks; k++) begin
      @(posedge clk);
      #1;
      case ($urandom_range(
          5
      ))
        0: cmp = '0;
        1: cmp = (CNT_W + 1)'(CNT_MAX);
        2: cmp = (CNT_W + 1)'(CNT_MAX + 1);
        3: cmp = (CNT_W + 1)'($urandom);
        default: cmp = (CNT_W + 1)'(cnt) + (CNT_W + 1)'($urandom_range(2)) - 1'b1;
      endcase
      cnt = ($urandom_range(7) == 0) ? CNT_W'(CNT_MAX) : CNT_W'($urandom);
      if ($urandom_range(1) == 0) cnt = CNT_W'(cmp) + CNT_W'($urandom_range(2)) - 1'b1;
      dir = $urandom_range(1);
      mode_ud = $urandom_range(1);
      force_val = ($urandom_range(2) == 0) ? 2'($urandom_range(3)) : 2'd0;
      rst_n = ($urandom_range(5000) != 0);
    end
    @(posedge clk);
    $display("demands: off %0d, high side %0d, low side %0d", n_dem[0], n_dem[1], n_dem[2]);
    if (n_dem[0] == 0 || n_dem[1] == 0 || n_dem[2] == 0) begin
      n_fail++;
      $error("a demand never occurred");
    end
    if (n_checks == 0) begin
      n_fail++;
      $error("no checks ran");
    end
    if (n_fail == 0) $display("TEST PASSED: pw_compare, %0d checks", n_checks);
    else $display("TEST FAILED: pw_compare, %0d mismatch(es)", n_fail);
    $finish;
  end

  initial begin
    repeat (5_000_000) @(posedge clk);
    $fatal(1, "watchdog: no end after 5000000 clocks");
  end

endmodule
