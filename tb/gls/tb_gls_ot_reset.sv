// Reset check of the synthesized ot_trip netlist in Icarus: every flop and
// every input starts unknown and stays so through reset; from the last reset
// clock on every output but the read data must be known, the reset values of
// the register map must hold, and trips, blanking, clears, the force, i_ext
// with i_cycle and the count must follow the specification's latencies.
`timescale 1ns / 1ps
module tb_gls_ot_reset;
  // The netlist is synthesized at the default parameter set.
  localparam int unsigned N_CH = 4;
  localparam int unsigned BLANK_N = 3;
  localparam int unsigned HALF = 10;
  localparam int unsigned DRIVE_SKEW = 2;
  // Comparator pins change well inside a clock, as an asynchronous pin may.
  localparam int unsigned PIN_SKEW = 7;
  localparam int unsigned RESET_CLOCKS = 8;
  localparam int unsigned IDLE_CLOCKS = 16;
  localparam int unsigned LOG_CLOCKS = 4_000;
  localparam int unsigned WATCHDOG_CLOCKS = 3_500;

  // Register map (ot_trip specification, Register map).
  localparam logic [11:0] A_ID = 12'h000;
  localparam logic [11:0] A_CTRL = 12'h004;
  localparam logic [11:0] A_IRQ_EN = 12'h008;
  localparam logic [11:0] A_CMD = 12'h00C;
  localparam logic [11:0] A_STATUS = 12'h010;
  localparam logic [11:0] A_CAUSE = 12'h014;
  localparam logic [11:0] A_LIVE = 12'h018;
  localparam logic [11:0] A_FIRST = 12'h01C;
  localparam logic [11:0] A_TRIP_CNT = 12'h020;
  localparam logic [11:0] A_CH_CFG = 12'h040;
  localparam logic [11:0] A_BLANK_LEN = 12'h080;
  localparam logic [31:0] ID_VALUE = 32'h4F54_0100;
  // CMD bits, CTRL bits, STATUS bits, CH_CFG fields.
  localparam logic [31:0] CMD_CLEAR = 32'h1;
  localparam logic [31:0] CMD_FORCE = 32'h2;
  localparam logic [31:0] CMD_CNT_CLR = 32'h4;
  localparam logic [31:0] CTRL_EXT_EN = 32'h1;
  localparam logic [31:0] CTRL_EXT_CBC = 32'h2;
  localparam logic [31:0] ST_TRIP = 32'h1;
  localparam logic [31:0] ST_LATCHED = 32'h2;
  localparam logic [31:0] ST_CBC = 32'h4;
  localparam logic [31:0] ST_ACTIVE = 32'h8;
  localparam logic [31:0] ST_CLR_REFUSED = 32'h10;
  localparam int unsigned ST_OPEN_LSB = 16;
  localparam logic [31:0] CFG_EN = 32'h1;
  localparam int unsigned CFG_FILT_LSB = 8;
  localparam int unsigned CFG_MASK_LSB = 16;
  // Cause bits and first-cause codes.
  localparam int unsigned CB_EXT = 8;
  localparam int unsigned CB_FORCE = 9;
  localparam logic [31:0] FIRST_EXT = 32'd9;
  localparam logic [31:0] FIRST_FORCE = 32'd10;

  logic                      clk;
  logic                      rst_n;
  logic        [   N_CH-1:0] cmp;
  logic        [BLANK_N-1:0] blank;
  logic                      cycle;
  logic                      ext;
  logic                      wb_cyc;
  logic                      wb_stb;
  logic                      wb_we;
  logic        [       11:2] wb_adr;
  logic        [        3:0] wb_sel;
  logic        [       31:0] wb_dat_w;
  wire         [       31:0] wb_dat_r;
  wire                       wb_ack;
  wire                       wb_err;
  wire                       trip;
  wire                       irq;

  // Clock n begins at rising edge n; during it, clock reads n.
  int unsigned               clock;
  // o_trip and o_irq of every clock, sampled mid-clock.
  logic                      trip_log       [LOG_CLOCKS];
  logic                      irq_log        [LOG_CLOCKS];
  // Checks from the last reset clock on; until the first access the block
  // must also be idle with its outputs at their reset values.
  logic                      checking;
  logic                      expect_idle;
  int unsigned               n_checks;
  int unsigned               n_clock_checks;
  int unsigned               n_fail;
  int unsigned               n_access;

  ot_trip dut (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_cmp   (cmp),
      .i_blank (blank),
      .i_cycle (cycle),
      .i_ext   (ext),
      .o_trip  (trip),
      .o_irq   (irq),
      .i_wb_cyc(wb_cyc),
      .i_wb_stb(wb_stb),
      .i_wb_we (wb_we),
      .i_wb_adr(wb_adr),
      .i_wb_sel(wb_sel),
      .i_wb_dat(wb_dat_w),
      .o_wb_dat(wb_dat_r),
      .o_wb_ack(wb_ack),
      .o_wb_err(wb_err)
  );

  initial clk = 1'b0;
  always #(HALF) clk = ~clk;

  initial clock = 0;
  always @(posedge clk) clock <= clock + 1;

  task automatic fail(input string what);
    n_fail++;
    $display("%0t: clock %0d: ERROR: %s", $time, clock, what);
  endtask

  task automatic chk(input bit ok, input string what);
    n_checks++;
    if (!ok) fail(what);
  endtask

  // ---------------------------------------------------------------- every clock
  // o_trip, o_irq, ACK and ERR known from the last reset clock on; ACK and
  // ERR never together and only to a strobe. o_wb_dat is data that reset
  // leaves alone: it is checked with the ACK of a read.
  always @(negedge clk) begin
    if (clock < LOG_CLOCKS) begin
      trip_log[clock] = trip;
      irq_log[clock]  = irq;
    end
    if (checking) begin
      n_clock_checks++;
      if ($isunknown(trip)) fail("o_trip unknown");
      if ($isunknown(irq)) fail("o_irq unknown");
      if ($isunknown(wb_ack)) fail("o_wb_ack unknown");
      if ($isunknown(wb_err)) fail("o_wb_err unknown");
      if (wb_ack === 1'b1 && wb_err === 1'b1) fail("o_wb_ack and o_wb_err together");
      if ((wb_ack === 1'b1 || wb_err === 1'b1) && !(wb_cyc === 1'b1 && wb_stb === 1'b1))
        fail("a response without a strobe");
      if (expect_idle && (trip !== 1'b0 || irq !== 1'b0 || wb_ack !== 1'b0 || wb_err !== 1'b0))
        fail($sformatf(
             "not at reset values: o_trip %b o_irq %b ack %b err %b", trip, irq, wb_ack, wb_err));
    end
  end

  // ---------------------------------------------------------------- drivers
  // Wait until clock c has begun and return a skew into it; called in an
  // earlier clock, away from an edge (clock counts edges with a nonblocking
  // update, so it is waited on, not read at the edge).
  task automatic at_clock(input int unsigned c, input int unsigned skew);
    if (clock >= c) fail($sformatf("a drive for clock %0d planned in clock %0d", c, clock));
    wait (clock >= c);
    #(skew);
  endtask

  // Comparator pin c active (high, polarity 0) in pin clocks first ..
  // first + len - 1: it changes inside those clocks, and the edge that ends
  // each one samples it.
  task automatic cmp_pulse(input int c, input int unsigned first, input int unsigned len);
    at_clock(first, PIN_SKEW);
    cmp[c] = 1'b1;
    at_clock(first + len, PIN_SKEW);
    cmp[c] = 1'b0;
  endtask

  task automatic blank_pulse(input int w, input int unsigned t);
    at_clock(t, DRIVE_SKEW);
    blank[w] = 1'b1;
    at_clock(t + 1, DRIVE_SKEW);
    blank[w] = 1'b0;
  endtask

  task automatic cycle_pulse(input int unsigned t);
    at_clock(t, DRIVE_SKEW);
    cycle = 1'b1;
    at_clock(t + 1, DRIVE_SKEW);
    cycle = 1'b0;
  endtask

  task automatic ext_level(input int unsigned first, input int unsigned len);
    at_clock(first, DRIVE_SKEW);
    ext = 1'b1;
    at_clock(first + len, DRIVE_SKEW);
    ext = 1'b0;
  endtask

  // One Wishbone B4 classic access: the request in the clock after the call's
  // next edge, the answer expected in the clock after it; the address, data
  // and write enable are unknown outside the access.
  task automatic wb_access(input logic we, input logic [11:0] addr, input logic [31:0] data,
                           input logic [3:0] sel, output logic [31:0] rdata, output logic err,
                           output int unsigned req_clk);
    @(posedge clk);
    #(DRIVE_SKEW);
    wb_cyc   = 1'b1;
    wb_stb   = 1'b1;
    wb_we    = we;
    wb_adr   = addr[11:2];
    wb_sel   = sel;
    wb_dat_w = we ? data : 'x;
    req_clk  = clock;
    @(negedge clk);
    chk(wb_ack === 1'b0 && wb_err === 1'b0, $sformatf("0x%03h: answered in the request clock", addr
        ));
    @(negedge clk);
    chk((wb_ack === 1'b1) != (wb_err === 1'b1), $sformatf(
        "0x%03h: ack %b err %b in the clock after the request, expected one of them",
        addr,
        wb_ack,
        wb_err
        ));
    err   = wb_err;
    rdata = wb_dat_r;
    if (wb_ack === 1'b1 && !we)
      chk(!$isunknown(wb_dat_r), $sformatf("0x%03h: read data unknown: %h", addr, wb_dat_r));
    @(posedge clk);
    #(DRIVE_SKEW);
    wb_cyc   = 1'b0;
    wb_stb   = 1'b0;
    wb_we    = 1'bx;
    wb_adr   = 'x;
    wb_sel   = 'x;
    wb_dat_w = 'x;
    n_access++;
  endtask

  task automatic rd_expect(input logic [11:0] addr, input logic [31:0] exp, input string what);
    logic        [31:0] v;
    logic               err;
    int unsigned        k;
    wb_access(1'b0, addr, 'x, 4'hF, v, err, k);
    chk(!err && v === exp, $sformatf(
        "%s: read 0x%03h gave %h err %b, expected %h", what, addr, v, err, exp));
  endtask

  // A write; returns its request clock.
  task automatic wr_expect(input logic [11:0] addr, input logic [31:0] data, input logic exp_err,
                           input string what, output int unsigned req_clk);
    logic [31:0] unused_v;
    logic        err;
    wb_access(1'b1, addr, data, 4'hF, unused_v, err, req_clk);
    chk(err === exp_err, $sformatf(
        "%s: write 0x%03h = %h gave err %b, expected %b", what, addr, data, err, exp_err));
  endtask

  task automatic wr_ok(input logic [11:0] addr, input logic [31:0] data, input string what);
    int unsigned unused_k;
    wr_expect(addr, data, 1'b0, what, unused_k);
  endtask

  // Wait until clock c is over (and logged); return a skew into the next.
  task automatic wait_clock(input int unsigned c);
    wait (clock > c);
    #(DRIVE_SKEW);
  endtask

  // o_trip low in clocks from .. rise - 1 and high in rise (no rise: 0).
  task automatic expect_rise(input int unsigned from, input int unsigned rise,
                             input int unsigned to, input string what);
    int unsigned got;
    wait_clock(to);
    got = 0;
    for (int unsigned c = from; c <= to; c++) begin
      if (trip_log[c] === 1'b1 && got == 0) got = c;
    end
    chk(got == rise && (rise == 0 || trip_log[to] === 1'b1), $sformatf(
        "%s: o_trip first high in clock %0d (0: never) of %0d..%0d, expected %0d",
        what,
        got,
        from,
        to,
        rise
        ));
  endtask

  function automatic logic [31:0] ch_cfg(input int unsigned filt, input logic [BLANK_N-1:0] mask);
    return CFG_EN | (32'(filt) << CFG_FILT_LSB) | (32'(mask) << CFG_MASK_LSB);
  endfunction

  initial begin
    repeat (WATCHDOG_CLOCKS) @(posedge clk);
    $display("TEST FAILED: watchdog, no end after %0d clocks", WATCHDOG_CLOCKS);
    $finish;
  end

  initial begin
    logic        start_known;
    int unsigned k;
    int unsigned n;
    int unsigned t;
    checking       = 1'b0;
    expect_idle    = 1'b0;
    n_checks       = 0;
    n_clock_checks = 0;
    n_fail         = 0;
    n_access       = 0;
    // Every input unknown through reset, but the reset itself.
    rst_n          = 1'b0;
    cmp            = 'x;
    blank          = 'x;
    cycle          = 1'bx;
    ext            = 1'bx;
    wb_cyc         = 1'bx;
    wb_stb         = 1'bx;
    wb_we          = 1'bx;
    wb_adr         = 'x;
    wb_sel         = 'x;
    wb_dat_w       = 'x;
    // Before the first clock edge every flop is still at its start value:
    // unknown, or the check below proves nothing.
    #(HALF / 2);
    start_known = !$isunknown(trip) || !$isunknown(irq) || !$isunknown(wb_ack);
    chk(!start_known, "the netlist does not start from unknown values");
    repeat (RESET_CLOCKS - 1) @(posedge clk);
    checking    = 1'b1;
    expect_idle = 1'b1;
    @(posedge clk);
    #(DRIVE_SKEW);
    rst_n  = 1'b1;
    cmp    = '0;
    blank  = '0;
    cycle  = 1'b0;
    ext    = 1'b0;
    wb_cyc = 1'b0;
    wb_stb = 1'b0;
    repeat (IDLE_CLOCKS) @(posedge clk);
    expect_idle = 1'b0;

    // Reset values of the register map, ERR on unmapped and read-only.
    rd_expect(A_ID, ID_VALUE, "ID");
    rd_expect(A_CTRL, 0, "CTRL after reset");
    rd_expect(A_IRQ_EN, 0, "IRQ_EN after reset");
    rd_expect(A_CMD, 0, "CMD reads 0");
    rd_expect(A_STATUS, 0, "STATUS after reset");
    rd_expect(A_CAUSE, 0, "CAUSE after reset");
    rd_expect(A_LIVE, 0, "LIVE after reset");
    rd_expect(A_FIRST, 0, "FIRST after reset");
    rd_expect(A_TRIP_CNT, 0, "TRIP_CNT after reset");
    for (int c = 0; c < int'(N_CH); c++) rd_expect(A_CH_CFG + 12'(4 * c), 0, "CH_CFG after reset");
    for (int w = 0; w < int'(BLANK_N); w++)
    rd_expect(A_BLANK_LEN + 12'(4 * w), 0, "BLANK_LEN after reset");
    wr_expect(A_ID, 32'h1234_5678, 1'b1, "a write to ID", k);
    wr_expect(A_CH_CFG + 12'(4 * N_CH), 32'h1, 1'b1, "CH_CFG past N_CH", k);
    wr_expect(A_BLANK_LEN + 12'(4 * BLANK_N), 32'h1, 1'b1, "BLANK_LEN past BLANK_N", k);
    wr_expect(12'h024, 32'h1, 1'b1, "unmapped 0x024", k);

    // Channel 0, F = 2, latched: a pulse of F - 1 clocks does not trip; a
    // pulse of F clocks in pin clock n trips in clock n + F + 3.
    wr_ok(A_CH_CFG, ch_cfg(2, '0), "CH_CFG[0]");
    rd_expect(A_CH_CFG, ch_cfg(2, '0), "CH_CFG[0] read back");
    n = clock + 3;
    cmp_pulse(0, n, 1);
    expect_rise(n, 0, n + 8, "channel 0, F = 2, a pulse of 1 clock");
    n = clock + 3;
    cmp_pulse(0, n, 2);
    expect_rise(n, n + 5, n + 8, "channel 0, F = 2, a pulse of 2 clocks");
    rd_expect(A_STATUS, ST_TRIP | ST_LATCHED, "STATUS after the channel trip");
    rd_expect(A_CAUSE, 32'h1, "CAUSE after the channel trip");
    rd_expect(A_FIRST, 32'd1, "FIRST after the channel trip");
    rd_expect(A_TRIP_CNT, 32'd1, "TRIP_CNT after the channel trip");
    chk(irq === 1'b0, "o_irq high with IRQ_EN 0");
    // The enable shows in o_irq in the clock after its request clock.
    wr_expect(A_IRQ_EN, 32'h3FF, 1'b0, "IRQ_EN", k);
    chk(irq_log[k] === 1'b0 && irq_log[k+1] === 1'b1, "o_irq not high in the clock after IRQ_EN");
    // Configuration is locked while tripped.
    wr_expect(A_CTRL, CTRL_EXT_EN, 1'b1, "CTRL while tripped", k);
    wr_expect(A_CH_CFG, 32'h0, 1'b1, "CH_CFG[0] while tripped", k);
    wr_expect(A_BLANK_LEN, 32'h5, 1'b1, "BLANK_LEN[0] while tripped", k);
    rd_expect(A_CH_CFG, ch_cfg(2, '0), "CH_CFG[0] after an ERR write");
    // An accepted clear: o_trip and o_irq low in the clock after it; the
    // count stays.
    wr_expect(A_CMD, CMD_CLEAR, 1'b0, "clear", k);
    chk(trip_log[k] === 1'b1 && trip_log[k+1] === 1'b0, "o_trip not low after the clear");
    chk(irq_log[k+1] === 1'b0, "o_irq not low after the clear");
    rd_expect(A_STATUS, 0, "STATUS after the clear");
    rd_expect(A_CAUSE, 0, "CAUSE after the clear");
    rd_expect(A_FIRST, 0, "FIRST after the clear");
    rd_expect(A_TRIP_CNT, 32'd1, "TRIP_CNT after the clear");
    wr_ok(A_CH_CFG, 32'h0, "CH_CFG[0] off");

    // Blanking: window 1 of 5 clocks blanks channel 2 (F = 1); a pulse inside
    // it does not trip, one in the first pin clock after it does.
    wr_ok(A_BLANK_LEN + 12'h4, 32'd5, "BLANK_LEN[1]");
    wr_ok(A_CH_CFG + 12'h8, ch_cfg(1, 3'b010), "CH_CFG[2]");
    t = clock + 3;
    fork
      blank_pulse(1, t);
      cmp_pulse(2, t, 5);
    join_none
    // STATUS.OPEN[1] is high in clocks t + 2 .. t + 6: a read requested in
    // clock t + 2.
    wait_clock(t);
    rd_expect(A_STATUS, 32'h1 << (ST_OPEN_LSB + 1), "STATUS inside the window");
    expect_rise(t, 0, t + 12, "channel 2, a pulse inside window 1");
    rd_expect(A_STATUS, 0, "STATUS after the window");
    t = clock + 3;
    fork
      blank_pulse(1, t);
      cmp_pulse(2, t + 5, 1);
    join_none
    expect_rise(t, t + 9, t + 12, "channel 2, a pulse in the first pin clock after window 1");
    rd_expect(A_CAUSE, 32'h4, "CAUSE after the channel 2 trip");
    rd_expect(A_FIRST, 32'd3, "FIRST after the channel 2 trip");
    chk(irq === 1'b1, "o_irq low after the channel 2 trip");
    wr_ok(A_CMD, CMD_CLEAR, "clear");
    wr_ok(A_CH_CFG + 12'h8, 32'h0, "CH_CFG[2] off");

    // The force: o_trip in the clock after its request; a clear with a force
    // in the same write is refused.
    wr_expect(A_CMD, CMD_FORCE, 1'b0, "force", k);
    chk(trip_log[k] === 1'b0 && trip_log[k+1] === 1'b1, "o_trip not high after the force");
    wr_ok(A_CMD, CMD_CLEAR | CMD_FORCE, "clear with a force");
    rd_expect(A_STATUS, ST_TRIP | ST_LATCHED | ST_CLR_REFUSED, "STATUS after a refused clear");
    rd_expect(A_CAUSE, 32'h1 << CB_FORCE, "CAUSE after the force");
    rd_expect(A_FIRST, FIRST_FORCE, "FIRST after the force");
    wr_ok(A_CMD, CMD_CLEAR, "clear");
    rd_expect(A_STATUS, 0, "STATUS after the clear");

    // i_ext, cycle-by-cycle: high in clocks e .. e + 3, o_trip from e + 1;
    // an i_cycle while it holds changes nothing, the next one without it
    // ends the trip in the clock after it.
    wr_ok(A_CTRL, CTRL_EXT_EN | CTRL_EXT_CBC, "CTRL");
    t = clock + 3;
    fork
      ext_level(t, 4);
      cycle_pulse(t + 2);
    join_none
    wait_clock(t + 1);
    chk(ext === 1'b1, "i_ext driver");
    fork
      cycle_pulse(t + 12);
    join_none
    expect_rise(t, t + 1, t + 12, "i_ext");
    wait_clock(t + 14);
    chk(trip_log[t+13] === 1'b0, "the cycle-by-cycle trip did not end after i_cycle");
    for (int unsigned c = t + 1; c <= t + 12; c++) begin
      if (trip_log[c] !== 1'b1) fail($sformatf("o_trip low in clock %0d of the i_ext trip", c));
    end
    rd_expect(A_STATUS, 0, "STATUS after the cycle-by-cycle end");
    rd_expect(A_CAUSE, 32'h1 << CB_EXT, "CAUSE after the i_ext trip");
    rd_expect(A_FIRST, FIRST_EXT, "FIRST after the i_ext trip");
    // The trip count: four rises so far; a count clear.
    rd_expect(A_TRIP_CNT, 32'd4, "TRIP_CNT after four trips");
    wr_ok(A_CMD, CMD_CLEAR | CMD_CNT_CLR, "clear and count clear");
    rd_expect(A_TRIP_CNT, 32'd0, "TRIP_CNT after the count clear");
    rd_expect(A_CAUSE, 0, "CAUSE after the clear");

    // Reset in operation, while tripped and with a window open.
    wr_ok(A_BLANK_LEN, 32'd200, "BLANK_LEN[0]");
    wr_ok(A_CMD, CMD_FORCE, "force");
    t = clock + 2;
    fork
      blank_pulse(0, t);
    join_none
    wait_clock(t + 3);
    rd_expect(A_STATUS, ST_TRIP | ST_LATCHED | (32'h1 << ST_OPEN_LSB), "STATUS before the reset");
    chk(irq === 1'b1, "o_irq low before the reset");
    @(posedge clk);
    #(DRIVE_SKEW);
    rst_n = 1'b0;
    repeat (2) @(posedge clk);
    #(DRIVE_SKEW);
    rst_n = 1'b1;
    @(negedge clk);
    chk(trip === 1'b0 && irq === 1'b0, "o_trip or o_irq high after reset in operation");
    rd_expect(A_STATUS, 0, "STATUS after reset in operation");
    rd_expect(A_CAUSE, 0, "CAUSE after reset in operation");
    rd_expect(A_IRQ_EN, 0, "IRQ_EN after reset in operation");
    rd_expect(A_CTRL, 0, "CTRL after reset in operation");
    rd_expect(A_BLANK_LEN, 0, "BLANK_LEN[0] after reset in operation");
    rd_expect(A_TRIP_CNT, 0, "TRIP_CNT after reset in operation");
    repeat (IDLE_CLOCKS) @(posedge clk);
    checking = 1'b0;
    $display("checks: %0d clocks of outputs, %0d accesses, %0d case checks", n_clock_checks,
             n_access, n_checks);
    if (n_clock_checks == 0 || n_access == 0 || n_checks == 0) fail("no checks ran");
    if (n_fail == 0) $display("TEST PASSED: gls_ot_reset, %0d checks", n_checks + n_clock_checks);
    else $display("TEST FAILED: gls_ot_reset, %0d error(s)", n_fail);
    $finish;
  end

endmodule
