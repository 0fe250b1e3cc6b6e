// Reset check of the synthesized ribbon_trace netlist in Icarus: every flop
// starts unknown and the data pins stay unknown; reset is held, and from its
// last clock on every output must be known, as must each Wishbone response
// to a read of the register space and the window.
`timescale 1ns / 1ps
module tb_gls_reset;
  // The netlist is synthesized at the default parameter set.
  localparam int unsigned LANES = 2;
  localparam int unsigned ADDR_W = 4;
  localparam int unsigned DATA_W = 16;
  localparam int unsigned HALF = 10;
  localparam int unsigned DRIVE_SKEW = 1;
  localparam int unsigned RESET_CLOCKS = 8;
  localparam int unsigned IDLE_CLOCKS = 64;
  localparam int unsigned WATCHDOG_CLOCKS = 20_000;
  // Word addresses: the register block is 0x000-0x0FF, 0x100 is the first
  // unmapped byte address and 0x800 the first window word.
  localparam logic [11:2] REG_WORDS = 10'h040;
  localparam logic [11:2] UNMAPPED_WORD = 10'h040;
  localparam logic [11:2] WINDOW_WORD = 10'h200;

  logic                     clk;
  logic                     rst_n;
  logic                     bus_cs_n;
  logic                     bus_rd_n;
  logic        [ LANES-1:0] bus_wr_n;
  logic                     bus_rdy_n;
  logic        [ADDR_W-1:0] bus_addr;
  logic        [DATA_W-1:0] bus_data;
  logic                     trip;
  logic                     wb_cyc;
  logic                     wb_stb;
  logic                     wb_we;
  logic        [      11:2] wb_adr;
  logic        [       3:0] wb_sel;
  logic        [      31:0] wb_dat_w;
  wire         [      31:0] wb_dat_r;
  wire                      wb_ack;
  wire                      wb_err;
  wire                      irq;
  wire                      trig;

  // Checks from the last reset clock on.
  logic                     checking;
  int unsigned              n_checks;
  int unsigned              n_fail;
  int unsigned              n_reads;

  ribbon_trace dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_bus_cs_n (bus_cs_n),
      .i_bus_rd_n (bus_rd_n),
      .i_bus_wr_n (bus_wr_n),
      .i_bus_rdy_n(bus_rdy_n),
      .i_bus_addr (bus_addr),
      .i_bus_data (bus_data),
      .i_trip     (trip),
      .i_wb_cyc   (wb_cyc),
      .i_wb_stb   (wb_stb),
      .i_wb_we    (wb_we),
      .i_wb_adr   (wb_adr),
      .i_wb_sel   (wb_sel),
      .i_wb_dat   (wb_dat_w),
      .o_wb_dat   (wb_dat_r),
      .o_wb_ack   (wb_ack),
      .o_wb_err   (wb_err),
      .o_irq      (irq),
      .o_trig     (trig)
  );

  initial clk = 1'b0;
  always #(HALF) clk = ~clk;

  task automatic fail(input string what);
    n_fail++;
    $display("%0t: ERROR: %s", $time, what);
  endtask

  // Every output, every clock, sampled mid-period.
  always @(negedge clk) begin
    if (checking) begin
      n_checks++;
      if ($isunknown(wb_ack)) fail("o_wb_ack unknown");
      if ($isunknown(wb_err)) fail("o_wb_err unknown");
      if ($isunknown(irq)) fail("o_irq unknown");
      if ($isunknown(trig)) fail("o_trig unknown");
      if ($isunknown(wb_dat_r)) fail($sformatf("o_wb_dat unknown: %h", wb_dat_r));
    end
  end

  // One Wishbone read: the request in clock c, exactly one of ACK and ERR in
  // c+1, the data known, and zero with ERR (doc/spec.rst, Wishbone slave).
  task automatic wb_read(input logic [11:2] word);
    @(posedge clk);
    #(DRIVE_SKEW);
    wb_cyc = 1'b1;
    wb_stb = 1'b1;
    wb_we  = 1'b0;
    wb_adr = word;
    wb_sel = 4'hF;
    @(negedge clk);
    if (wb_ack !== 1'b0 || wb_err !== 1'b0)
      fail($sformatf("read 0x%03h: response in the request clock", {word, 2'b00}));
    @(negedge clk);
    if (!((wb_ack === 1'b1 && wb_err === 1'b0) || (wb_ack === 1'b0 && wb_err === 1'b1)))
      fail($sformatf("read 0x%03h: ack %b err %b", {word, 2'b00}, wb_ack, wb_err));
    if (wb_err === 1'b1 && wb_dat_r !== 32'h0)
      fail($sformatf("read 0x%03h: ERR with data %h", {word, 2'b00}, wb_dat_r));
    n_reads++;
    @(posedge clk);
    #(DRIVE_SKEW);
    wb_cyc = 1'b0;
    wb_stb = 1'b0;
    wb_adr = 'x;
    wb_sel = 'x;
  endtask

  initial begin
    repeat (WATCHDOG_CLOCKS) @(posedge clk);
    $display("TEST FAILED: watchdog, no end after %0d clocks", WATCHDOG_CLOCKS);
    $finish;
  end

  initial begin
    checking  = 1'b0;
    n_checks  = 0;
    n_fail    = 0;
    n_reads   = 0;
    // Control pins idle; address, data and Wishbone payload unknown.
    rst_n     = 1'b0;
    bus_cs_n  = 1'b1;
    bus_rd_n  = 1'b1;
    bus_wr_n  = '1;
    bus_rdy_n = 1'b1;
    bus_addr  = 'x;
    bus_data  = 'x;
    trip      = 1'b0;
    wb_cyc    = 1'b0;
    wb_stb    = 1'b0;
    wb_we     = 1'bx;
    wb_adr    = 'x;
    wb_sel    = 'x;
    wb_dat_w  = 'x;
    repeat (RESET_CLOCKS - 1) @(posedge clk);
    checking = 1'b1;
    @(posedge clk);
    #(DRIVE_SKEW);
    rst_n = 1'b1;
    repeat (IDLE_CLOCKS) @(posedge clk);
    for (int unsigned word = 0; word < REG_WORDS; word++) wb_read(10'(word));
    wb_read(UNMAPPED_WORD);
    wb_read(WINDOW_WORD);
    repeat (IDLE_CLOCKS) @(posedge clk);
    checking = 1'b0;
    $display("checks: %0d clocks of outputs, %0d reads", n_checks, n_reads);
    if (n_checks == 0 || n_reads == 0) fail("no checks ran");
    if (n_fail == 0) $display("TEST PASSED: gls_reset, %0d checks", n_checks + n_reads);
    else $display("TEST FAILED: gls_reset, %0d error(s)", n_fail);
    $finish;
  end

endmodule
