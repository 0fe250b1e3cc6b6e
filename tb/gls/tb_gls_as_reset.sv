// Reset check of the synthesized as_adc_seq netlist in Icarus: every flop and
// every input starts unknown and stays so through reset; from the last reset
// clock on every output but the read data must be known, the reset values of
// the register map and the pins must hold, and sequences from START and from
// i_trig_zero must follow the specification's frame timing and latencies.
`timescale 1ns / 1ps
module tb_gls_as_reset;
  // The netlist is synthesized at the default parameter set.
  localparam int unsigned SEQ_N = 8;
  localparam int unsigned CS_N = 4;
  localparam int unsigned HALF = 10;
  localparam int unsigned DRIVE_SKEW = 2;
  localparam int unsigned RESET_CLOCKS = 8;
  localparam int unsigned IDLE_CLOCKS = 16;
  localparam int unsigned LOG_CLOCKS = 4_000;
  localparam int unsigned WATCHDOG_CLOCKS = 3_500;

  // Register map (as_adc_seq specification, Registers).
  localparam logic [11:0] A_ID = 12'h000;
  localparam logic [11:0] A_CTRL = 12'h004;
  localparam logic [11:0] A_START = 12'h008;
  localparam logic [11:0] A_STATUS = 12'h00C;
  localparam logic [11:0] A_IRQ_EN = 12'h010;
  localparam logic [11:0] A_SEQ_CFG = 12'h014;
  localparam logic [11:0] A_SPI_CFG = 12'h018;
  localparam logic [11:0] A_SPI_TIME = 12'h01C;
  localparam logic [11:0] A_DELAY = 12'h020;
  localparam logic [11:0] A_FORMAT = 12'h024;
  localparam logic [11:0] A_SEQ_COUNT = 12'h028;
  localparam logic [11:0] A_OVR_COUNT = 12'h02C;
  localparam logic [11:0] A_LIMIT_FLAGS = 12'h030;
  localparam logic [11:0] A_CMD = 12'h100;
  localparam logic [11:0] A_CSSEL = 12'h104;
  localparam logic [11:0] A_WINDOW = 12'h108;
  localparam logic [11:0] A_RESULT = 12'h200;
  localparam int unsigned ENTRY_STRIDE = 16;
  localparam logic [31:0] ID_VALUE = 32'h4153_0100;
  localparam logic [31:0] SPI_CFG_RESET = 32'h0000_1000;
  localparam logic [31:0] FORMAT_RESET = 32'h0000_0F00;
  localparam logic [31:0] WINDOW_RESET = 32'hFFFF_0000;
  localparam logic [31:0] ST_DONE = 32'h1;
  localparam logic [31:0] ST_OVR = 32'h2;
  localparam logic [31:0] ST_LIMIT = 32'h4;
  localparam logic [31:0] ST_BUSY = 32'h8;
  localparam logic [31:0] TRIG_ZERO = 32'h1;
  localparam int unsigned BITS_LSB = 8;
  localparam int unsigned HOLD_LSB = 8;
  localparam int unsigned QUIET_LSB = 16;
  localparam int unsigned HI_LSB = 16;

  // The sequence of the traffic cases: two entries, mode 0, N 8, DIV 1,
  // SETUP 1, HOLD 1, QUIET 1, DELAY 5.
  localparam int unsigned N_BITS = 8;
  localparam int unsigned DIV = 1;
  localparam int unsigned SETUP = 1;
  localparam int unsigned HOLD = 1;
  localparam int unsigned QUIET = 1;
  localparam int unsigned DELAY = 5;
  localparam int unsigned H = DIV + 1;
  localparam int unsigned SU = SETUP + 1;
  localparam int unsigned HD = HOLD + 1;
  localparam int unsigned Q = QUIET + 1;
  localparam int unsigned T_FRAME = SU + (2 * N_BITS - 1) * H + HD + Q;
  localparam int unsigned LEN = 2;
  localparam logic [31:0] CMD0 = 32'h0000_00A5;
  localparam logic [31:0] CMD1 = 32'h0000_003C;
  localparam int unsigned CS0 = 0;
  localparam int unsigned CS1 = 3;

  logic                     clk;
  logic                     rst_n;
  logic                     trig_zero;
  logic                     trig_peak;
  logic                     spi_miso;
  wire                      spi_sclk;
  wire                      spi_mosi;
  wire         [  CS_N-1:0] spi_cs_n;
  wire                      limit;
  wire                      irq;
  logic                     wb_cyc;
  logic                     wb_stb;
  logic                     wb_we;
  logic        [      11:2] wb_adr;
  logic        [       3:0] wb_sel;
  logic        [      31:0] wb_dat_w;
  wire         [      31:0] wb_dat_r;
  wire                      wb_ack;
  wire                      wb_err;

  // Clock n begins at rising edge n; during it, clock reads n.
  int unsigned              clock;
  // The pins of every clock, sampled mid-clock.
  logic        [  CS_N-1:0] cs_log         [LOG_CLOCKS];
  logic                     sclk_log       [LOG_CLOCKS];
  logic                     mosi_log       [LOG_CLOCKS];
  logic                     limit_log      [LOG_CLOCKS];
  logic                     irq_log        [LOG_CLOCKS];
  // Checks from the last reset clock on; until the first access the block
  // must also be idle with its outputs at their reset values.
  logic                     checking;
  logic                     expect_idle;
  int unsigned              n_checks;
  int unsigned              n_clock_checks;
  int unsigned              n_fail;
  int unsigned              n_access;
  // The converters' words per chip select, and what they received.
  logic        [N_BITS-1:0] adc_word       [      CS_N];
  logic        [N_BITS-1:0] adc_rx         [      CS_N];
  int unsigned              adc_frames     [      CS_N];

  as_adc_seq dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_wb_cyc   (wb_cyc),
      .i_wb_stb   (wb_stb),
      .i_wb_we    (wb_we),
      .i_wb_adr   (wb_adr),
      .i_wb_sel   (wb_sel),
      .i_wb_dat   (wb_dat_w),
      .o_wb_dat   (wb_dat_r),
      .o_wb_ack   (wb_ack),
      .o_wb_err   (wb_err),
      .i_trig_zero(trig_zero),
      .i_trig_peak(trig_peak),
      .o_spi_sclk (spi_sclk),
      .o_spi_mosi (spi_mosi),
      .o_spi_cs_n (spi_cs_n),
      .i_spi_miso (spi_miso),
      .o_limit    (limit),
      .o_irq      (irq)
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

  // ---------------------------------------------------------------- converters
  // Mode 0 slaves with no delay: a converter drives its word MSB first, bit
  // 0 from its chip select's fall, bit i from trailing edge 2i, and samples
  // MOSI on the leading edges. MISO is unknown while no chip select is low.
  int unsigned adc_bit[CS_N];
  always @(negedge clk) begin
    logic driven;
    driven = 1'b0;
    for (int c = 0; c < int'(CS_N); c++) begin
      if (spi_cs_n[c] === 1'b0) begin
        driven = 1'b1;
        if (adc_bit[c] < N_BITS) spi_miso = adc_word[c][N_BITS-1-adc_bit[c]];
      end
    end
    if (!driven) spi_miso = 1'bx;
  end
  for (genvar c = 0; c < int'(CS_N); c++) begin : g_adc
    always @(negedge spi_cs_n[c]) begin
      adc_bit[c] = 0;
      adc_rx[c]  = 'x;
    end
    always @(posedge spi_cs_n[c]) if (rst_n === 1'b1) adc_frames[c]++;
    always @(posedge spi_sclk)
      if (spi_cs_n[c] === 1'b0)
        adc_rx[c] = {adc_rx[c][N_BITS-2:0], spi_mosi};
    always @(negedge spi_sclk) if (spi_cs_n[c] === 1'b0 && adc_bit[c] < N_BITS) adc_bit[c]++;
  end

  // ---------------------------------------------------------------- every clock
  // The pins, ACK and ERR known from the last reset clock on; ACK and ERR
  // never together and only to a strobe; at most one chip select low.
  // o_wb_dat is data that reset leaves alone: it is checked with the ACK of a
  // read.
  always @(negedge clk) begin
    if (clock < LOG_CLOCKS) begin
      cs_log[clock]    = spi_cs_n;
      sclk_log[clock]  = spi_sclk;
      mosi_log[clock]  = spi_mosi;
      limit_log[clock] = limit;
      irq_log[clock]   = irq;
    end
    if (checking) begin
      n_clock_checks++;
      if ($isunknown(spi_cs_n)) fail("o_spi_cs_n unknown");
      if ($isunknown(spi_sclk)) fail("o_spi_sclk unknown");
      if ($isunknown(spi_mosi)) fail("o_spi_mosi unknown");
      if ($isunknown(limit)) fail("o_limit unknown");
      if ($isunknown(irq)) fail("o_irq unknown");
      if ($isunknown(wb_ack)) fail("o_wb_ack unknown");
      if ($isunknown(wb_err)) fail("o_wb_err unknown");
      if ((~spi_cs_n & (~spi_cs_n - 1'b1)) != '0)
        fail($sformatf("more than one chip select low: %b", spi_cs_n));
      if (wb_ack === 1'b1 && wb_err === 1'b1) fail("o_wb_ack and o_wb_err together");
      if ((wb_ack === 1'b1 || wb_err === 1'b1) && !(wb_cyc === 1'b1 && wb_stb === 1'b1))
        fail("a response without a strobe");
      if (expect_idle && (spi_cs_n !== '1 || spi_sclk !== 1'b0 || spi_mosi !== 1'b0 ||
                          limit !== 1'b0 || irq !== 1'b0 || wb_ack !== 1'b0 || wb_err !== 1'b0))
        fail($sformatf(
             "not at reset values: cs_n %b sclk %b mosi %b limit %b irq %b ack %b err %b",
             spi_cs_n,
             spi_sclk,
             spi_mosi,
             limit,
             irq,
             wb_ack,
             wb_err
             ));
    end
  end

  // ---------------------------------------------------------------- drivers
  // Wait until clock c has begun and return a skew into it; called in an
  // earlier clock, away from an edge.
  task automatic at_clock(input int unsigned c, input int unsigned skew);
    if (clock >= c) fail($sformatf("a drive for clock %0d planned in clock %0d", c, clock));
    wait (clock >= c);
    #(skew);
  endtask

  task automatic zero_pulse(input int unsigned t);
    at_clock(t, DRIVE_SKEW);
    trig_zero = 1'b1;
    at_clock(t + 1, DRIVE_SKEW);
    trig_zero = 1'b0;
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

  task automatic rd_err(input logic [11:0] addr, input string what);
    logic        [31:0] unused_v;
    logic               err;
    int unsigned        k;
    wb_access(1'b0, addr, 'x, 4'hF, unused_v, err, k);
    chk(err === 1'b1, $sformatf("%s: read 0x%03h gave no ERR", what, addr));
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

  function automatic logic [11:0] entry_adr(input logic [11:0] base, input int unsigned k);
    return base + 12'(ENTRY_STRIDE * k);
  endfunction

  // The pins of one sequence whose first CS falls in clock c0: for each of
  // its LEN frames the chip select low from its fall for exactly the frame's
  // length, 2N SCLK edges H clocks apart starting SU clocks after the fall,
  // MOSI 0 outside frames and every chip select high in the quiet time.
  task automatic check_sequence(input int unsigned c0, input string what);
    int unsigned c;
    int unsigned cs;
    int unsigned low;
    int unsigned edges;
    int unsigned first_edge;
    int unsigned last_edge;
    int unsigned gap_ok;
    wait_clock(c0 + LEN * T_FRAME + 2);
    chk(cs_log[c0-1] === '1, $sformatf("%s: a chip select low before clock %0d", what, c0));
    for (int unsigned k = 0; k < LEN; k++) begin
      c  = c0 + k * T_FRAME;
      cs = (k == 0) ? CS0 : CS1;
      chk(cs_log[c] === ~(CS_N'(1) << cs), $sformatf(
          "%s: frame %0d: chip selects %b in clock %0d, expected CS %0d alone low",
          what,
          k,
          cs_log[c],
          c,
          cs
          ));
      chk(mosi_log[c] === ((k == 0) ? CMD0[N_BITS-1] : CMD1[N_BITS-1]), $sformatf(
          "%s: frame %0d: MOSI %b in the CS-fall clock, not bit 0", what, k, mosi_log[c]));
      low        = 0;
      edges      = 0;
      first_edge = 0;
      last_edge  = 0;
      for (int unsigned n = c; n < c + T_FRAME; n++) begin
        if (cs_log[n] === ~(CS_N'(1) << cs)) low++;
        if (sclk_log[n] !== sclk_log[n-1]) begin
          edges++;
          if (first_edge == 0) first_edge = n;
          last_edge = n;
        end
      end
      chk(low == SU + (2 * N_BITS - 1) * H + HD, $sformatf(
          "%s: frame %0d: chip select low for %0d clocks, expected %0d",
          what,
          k,
          low,
          SU + (2 * N_BITS - 1) * H + HD
          ));
      chk(edges == 2 * N_BITS && first_edge == c + SU && last_edge == c + SU + (2 * N_BITS - 1) * H,
          $sformatf(
          "%s: frame %0d: %0d SCLK edges from clock %0d to %0d, expected %0d from %0d to %0d",
          what,
          k,
          edges,
          first_edge,
          last_edge,
          2 * N_BITS,
          c + SU,
          c + SU + (2 * N_BITS - 1) * H
          ));
      gap_ok = 1;
      for (int unsigned n = c + T_FRAME - Q; n < c + T_FRAME; n++) begin
        if (cs_log[n] !== '1 || mosi_log[n] !== 1'b0 || sclk_log[n] !== 1'b0) gap_ok = 0;
      end
      chk(gap_ok == 1, $sformatf("%s: frame %0d: pins not idle in the quiet time", what, k));
    end
  endtask

  initial begin
    repeat (WATCHDOG_CLOCKS) @(posedge clk);
    $display("TEST FAILED: watchdog, no end after %0d clocks", WATCHDOG_CLOCKS);
    $finish;
  end

  initial begin
    logic        start_known;
    int unsigned k;
    int unsigned t;
    checking       = 1'b0;
    expect_idle    = 1'b0;
    n_checks       = 0;
    n_clock_checks = 0;
    n_fail         = 0;
    n_access       = 0;
    adc_word[0]    = 8'hC3;
    adc_word[1]    = 8'h11;
    adc_word[2]    = 8'h22;
    adc_word[3]    = 8'h96;
    for (int c = 0; c < int'(CS_N); c++) begin
      adc_bit[c]    = N_BITS;
      adc_frames[c] = 0;
    end
    // Every input unknown through reset, but the reset itself.
    rst_n     = 1'b0;
    trig_zero = 1'bx;
    trig_peak = 1'bx;
    spi_miso  = 1'bx;
    wb_cyc    = 1'bx;
    wb_stb    = 1'bx;
    wb_we     = 1'bx;
    wb_adr    = 'x;
    wb_sel    = 'x;
    wb_dat_w  = 'x;
    // Before the first clock edge every flop is still at its start value:
    // unknown, or the check below proves nothing.
    #(HALF / 2);
    start_known = !$isunknown(spi_cs_n) || !$isunknown(spi_sclk) || !$isunknown(limit) ||
        !$isunknown(irq) || !$isunknown(wb_ack);
    chk(!start_known, "the netlist does not start from unknown values");
    repeat (RESET_CLOCKS - 1) @(posedge clk);
    checking    = 1'b1;
    expect_idle = 1'b1;
    @(posedge clk);
    #(DRIVE_SKEW);
    rst_n     = 1'b1;
    trig_zero = 1'b0;
    trig_peak = 1'b0;
    wb_cyc    = 1'b0;
    wb_stb    = 1'b0;
    repeat (IDLE_CLOCKS) @(posedge clk);
    expect_idle = 1'b0;

    // Reset values of the register map; ERR on unmapped, read-only and bad
    // values.
    rd_expect(A_ID, ID_VALUE, "ID");
    rd_expect(A_CTRL, 0, "CTRL after reset");
    rd_expect(A_START, 0, "START reads 0");
    rd_expect(A_STATUS, 0, "STATUS after reset");
    rd_expect(A_IRQ_EN, 0, "IRQ_EN after reset");
    rd_expect(A_SEQ_CFG, 0, "SEQ_CFG after reset");
    rd_expect(A_SPI_CFG, SPI_CFG_RESET, "SPI_CFG after reset");
    rd_expect(A_SPI_TIME, 0, "SPI_TIME after reset");
    rd_expect(A_DELAY, 0, "DELAY after reset");
    rd_expect(A_FORMAT, FORMAT_RESET, "FORMAT after reset");
    rd_expect(A_SEQ_COUNT, 0, "SEQ_COUNT after reset");
    rd_expect(A_OVR_COUNT, 0, "OVR_COUNT after reset");
    rd_expect(A_LIMIT_FLAGS, 0, "LIMIT_FLAGS after reset");
    for (int unsigned e = 0; e < SEQ_N; e++) begin
      rd_expect(entry_adr(A_CMD, e), 0, "CMD after reset");
      rd_expect(entry_adr(A_CSSEL, e), 0, "CSSEL after reset");
      rd_expect(entry_adr(A_WINDOW, e), WINDOW_RESET, "WINDOW after reset");
      rd_expect(A_RESULT + 12'(4 * e), 0, "RESULT after reset");
    end
    rd_err(entry_adr(A_CMD, SEQ_N), "CMD past SEQ_N");
    rd_err(A_RESULT + 12'(4 * SEQ_N), "RESULT past SEQ_N");
    rd_err(12'h10C, "unmapped 0x10C");
    rd_err(12'h034, "unmapped 0x034");
    wr_expect(A_ID, 32'h1234_5678, 1'b1, "a write to ID", k);
    wr_expect(A_SEQ_COUNT, 32'h1, 1'b1, "a write to SEQ_COUNT", k);
    wr_expect(A_RESULT, 32'h1, 1'b1, "a write to RESULT[0]", k);
    wr_expect(A_SEQ_CFG, SEQ_N, 1'b1, "LEN_M1 of SEQ_N", k);
    wr_expect(A_SPI_CFG, 32'(7) << BITS_LSB, 1'b1, "FRAME_BITS 7", k);
    wr_expect(A_SPI_CFG, 32'(33) << BITS_LSB, 1'b1, "FRAME_BITS 33", k);
    rd_expect(A_SPI_CFG, SPI_CFG_RESET, "SPI_CFG after ERR writes");

    // A sequence of two entries from START: CS of entry 0 falls in clock
    // w + 3 + DELAY, frames T_FRAME apart, each converter's word the entry's
    // result, and each converter receives its command word.
    wr_ok(A_SEQ_CFG, LEN - 1, "SEQ_CFG");
    wr_ok(A_SPI_CFG, (32'(N_BITS) << BITS_LSB) | DIV, "SPI_CFG");
    wr_ok(A_SPI_TIME, SETUP | (HOLD << HOLD_LSB) | (QUIET << QUIET_LSB), "SPI_TIME");
    wr_ok(A_DELAY, DELAY, "DELAY");
    wr_ok(entry_adr(A_CMD, 0), CMD0, "CMD[0]");
    wr_ok(entry_adr(A_CMD, 1), CMD1, "CMD[1]");
    wr_ok(entry_adr(A_CSSEL, 0), CS0, "CSSEL[0]");
    wr_ok(entry_adr(A_CSSEL, 1), CS1, "CSSEL[1]");
    rd_expect(entry_adr(A_CSSEL, 1), CS1, "CSSEL[1] read back");
    rd_expect(A_SPI_TIME, SETUP | (HOLD << HOLD_LSB) | (QUIET << QUIET_LSB), "SPI_TIME read back");
    wr_ok(A_IRQ_EN, ST_DONE, "IRQ_EN DONE");
    wr_expect(A_START, 32'h1, 1'b0, "START", k);
    t = k + 3 + DELAY;
    // Busy: a locked write is ERR with no effect, a second START an overrun.
    rd_expect(A_STATUS, ST_BUSY, "STATUS in the delay");
    wr_expect(A_DELAY, 32'd9, 1'b1, "DELAY while busy", k);
    wr_expect(entry_adr(A_CMD, 0), 32'h0, 1'b1, "CMD[0] while busy", k);
    wr_expect(A_START, 32'h1, 1'b0, "START while busy", k);
    rd_expect(A_STATUS, ST_BUSY | ST_OVR, "STATUS after an overrun");
    rd_expect(A_OVR_COUNT, 1, "OVR_COUNT after an overrun");
    check_sequence(t, "START");
    wait_clock(t + LEN * T_FRAME + 8);
    rd_expect(A_STATUS, ST_DONE | ST_OVR, "STATUS after the sequence");
    rd_expect(A_SEQ_COUNT, 1, "SEQ_COUNT after the sequence");
    rd_expect(A_RESULT, 32'(adc_word[CS0]), "RESULT[0]");
    rd_expect(A_RESULT + 12'h4, 32'(adc_word[CS1]), "RESULT[1]");
    rd_expect(A_RESULT + 12'h8, 0, "RESULT[2] outside the sequence");
    rd_expect(A_DELAY, DELAY, "DELAY after the locked write");
    chk(adc_rx[CS0] === CMD0[N_BITS-1:0] && adc_rx[CS1] === CMD1[N_BITS-1:0], $sformatf(
        "converters received %h and %h, expected %h and %h",
        adc_rx[CS0],
        adc_rx[CS1],
        CMD0[N_BITS-1:0],
        CMD1[N_BITS-1:0]
        ));
    chk(adc_frames[CS0] == 1 && adc_frames[CS1] == 1 && adc_frames[1] == 0 && adc_frames[2] == 0,
        "not one frame to each converter of the table");
    chk(irq === 1'b1, "o_irq low with DONE enabled");
    // W1C of DONE and OVR: o_irq low in the clock after the next.
    wr_expect(A_STATUS, ST_DONE | ST_OVR, 1'b0, "W1C DONE and OVR", k);
    wait_clock(k + 2);
    chk(irq_log[k+1] === 1'b1 && irq_log[k+2] === 1'b0, "o_irq not low two clocks after the W1C");
    rd_expect(A_STATUS, 0, "STATUS after the W1C");
    rd_expect(A_OVR_COUNT, 0, "OVR_COUNT cleared with OVR");

    // A sequence from i_trig_zero, with entry 1's window below its result:
    // the limit flag and o_limit in F + 3, the W1C drops o_limit in w + 1.
    wr_ok(entry_adr(A_WINDOW, 1), 32'h0010 << HI_LSB, "WINDOW[1]");
    wr_ok(A_IRQ_EN, ST_LIMIT, "IRQ_EN LIMIT");
    wr_ok(A_CTRL, TRIG_ZERO, "CTRL TRIG_SEL zero");
    // The forked driver reads its clock when it starts, after this process
    // waits: t is not changed before then.
    t = clock + 3;
    fork
      zero_pulse(t);
    join_none
    check_sequence(t + 3 + DELAY, "i_trig_zero");
    t = t + 3 + DELAY;
    wait_clock(t + LEN * T_FRAME + 8);
    // Frame 1's word is complete in F = C_1 + SU + (2N - 1) H + 2 (CPHA 0).
    k = t + T_FRAME + SU + (2 * N_BITS - 1) * H + 2;
    chk(limit_log[k+2] === 1'b0 && limit_log[k+3] === 1'b1, $sformatf(
        "o_limit %b%b in clocks F + 2, F + 3 (F %0d), expected 01",
        limit_log[k+2],
        limit_log[k+3],
        k
        ));
    chk(irq_log[k+3] === 1'b0 && irq_log[k+4] === 1'b1,
        "o_irq not high in the clock after the flag");
    rd_expect(A_LIMIT_FLAGS, 32'h2, "LIMIT_FLAGS after the out-of-window result");
    rd_expect(A_STATUS, ST_DONE | ST_LIMIT, "STATUS with the limit");
    rd_expect(A_SEQ_COUNT, 2, "SEQ_COUNT after two sequences");
    rd_expect(A_RESULT + 12'h4, 32'(adc_word[CS1]), "RESULT[1] of the second sequence");
    wr_expect(A_LIMIT_FLAGS, 32'h2, 1'b0, "W1C LIMIT_FLAGS[1]", k);
    wait_clock(k + 1);
    chk(limit_log[k] === 1'b1 && limit_log[k+1] === 1'b0,
        "o_limit not low in the clock after the W1C");
    rd_expect(A_STATUS, ST_DONE, "STATUS after the limit clear");

    // Reset in operation, inside a frame, for one clock: the pins at their
    // reset values in the clock after the reset edge, the registers at their
    // reset values.
    wr_ok(A_CTRL, 0, "CTRL off");
    wr_expect(A_START, 32'h1, 1'b0, "START before the reset", k);
    wait_clock(k + 3 + DELAY + SU + 3 * H);
    chk(cs_log[clock-1] === ~(CS_N'(1) << CS0), "no frame running before the reset");
    @(posedge clk);
    #(DRIVE_SKEW);
    rst_n = 1'b0;
    @(posedge clk);
    #(DRIVE_SKEW);
    rst_n = 1'b1;
    @(negedge clk);
    chk(spi_cs_n === '1 && spi_sclk === 1'b0 && spi_mosi === 1'b0 && limit === 1'b0 && irq === 1'b0,
        "pins not at their reset values after reset in operation");
    rd_expect(A_STATUS, 0, "STATUS after reset in operation");
    rd_expect(A_SEQ_COUNT, 0, "SEQ_COUNT after reset in operation");
    rd_expect(A_SEQ_CFG, 0, "SEQ_CFG after reset in operation");
    rd_expect(A_SPI_CFG, SPI_CFG_RESET, "SPI_CFG after reset in operation");
    rd_expect(entry_adr(A_CMD, 0), 0, "CMD[0] after reset in operation");
    rd_expect(entry_adr(A_WINDOW, 1), WINDOW_RESET, "WINDOW[1] after reset in operation");
    rd_expect(A_RESULT, 0, "RESULT[0] after reset in operation");
    rd_expect(A_IRQ_EN, 0, "IRQ_EN after reset in operation");
    repeat (IDLE_CLOCKS) @(posedge clk);
    chk(cs_log[clock-1] === '1, "a frame after reset in operation");
    checking = 1'b0;
    $display("checks: %0d clocks of outputs, %0d accesses, %0d case checks", n_clock_checks,
             n_access, n_checks);
    if (n_clock_checks == 0 || n_access == 0 || n_checks == 0) fail("no checks ran");
    if (n_fail == 0) $display("TEST PASSED: gls_as_reset, %0d checks", n_checks + n_clock_checks);
    else $display("TEST FAILED: gls_as_reset, %0d error(s)", n_fail);
    $finish;
  end

endmodule
