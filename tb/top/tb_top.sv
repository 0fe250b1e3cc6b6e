// Top-level self-checking bench of ribbon_trace: clock, reset, the DUT with
// the shared host model, the target's ready and read-data drivers, the i_trip
// and Wishbone drivers and protocol checker; the test environment steps the
// reference model every clock and runs +test=NAME.
module tb_top
/* verilator tracing_off */
#(
    parameter int unsigned DATA_W = 16,
    parameter int unsigned ADDR_W = 4,
    parameter int unsigned DEPTH  = 64,
    parameter int unsigned TS_W   = 16,
    parameter int unsigned TCNT_W = 8
);
  import rt_top_pkg::*;
  import rt_top_env_pkg::*;

  localparam int unsigned LANES = DATA_W / 8;
  localparam int unsigned HALF = 10;

  typedef top_env#(DATA_W, ADDR_W, DEPTH, TS_W, TCNT_W) env_t;

  logic clk;
  initial clk = 1'b0;
  always #(HALF) clk = ~clk;

  // The data pins: the host drives them for a write, the target for a read.
  logic [31:0] bus_data;
  logic bus_rdy_n;

  hbus_host_if #(
      .ADDR_W(16),
      .DATA_W(32)
  ) host (
      .i_clk  (clk),
      .i_rdy_n(bus_rdy_n),
      .i_data (bus_data)
  );
  rt_target_if tgt (
      .i_clk (clk),
      .i_cs_n(host.cs_n),
      .i_rd_n(host.rd_n),
      .i_wr_n(host.wr_n)
  );
  assign bus_rdy_n = tgt.rdy_n;
  assign bus_data  = host.data_oe ? host.data : tgt.rdata;
  rt_trip_if trp (.i_clk(clk));
  rt_wb_if wb (.clk(clk));
  rt_ctl_if ctl (.clk(clk));

  // A synthesized netlist has no parameters: its test defines RT_GATE_LEVEL.
`ifndef RT_GATE_LEVEL
  ribbon_trace #(
      .DATA_W(DATA_W),
      .ADDR_W(ADDR_W),
      .DEPTH (DEPTH),
      .TS_W  (TS_W),
      .TCNT_W(TCNT_W)
  ) dut (
      .i_clk      (clk),
      .i_rst_n    (ctl.rst_n),
      .i_bus_cs_n (host.cs_n),
      .i_bus_rd_n (host.rd_n),
      .i_bus_wr_n (host.wr_n[LANES-1:0]),
      .i_bus_rdy_n(bus_rdy_n),
      .i_bus_addr (host.addr[ADDR_W-1:0]),
      .i_bus_data (bus_data[DATA_W-1:0]),
      .i_trip     (trp.trip),
      .i_wb_cyc   (wb.cyc),
      .i_wb_stb   (wb.stb),
      .i_wb_we    (wb.we),
      .i_wb_adr   (wb.adr),
      .i_wb_sel   (wb.sel),
      .i_wb_dat   (wb.dat_w),
      .o_wb_dat   (wb.dat_r),
      .o_wb_ack   (wb.ack),
      .o_wb_err   (wb.err),
      .o_irq      (ctl.irq),
      .o_trig     (ctl.trig)
  );
`else
  ribbon_trace dut (
      .i_clk      (clk),
      .i_rst_n    (ctl.rst_n),
      .i_bus_cs_n (host.cs_n),
      .i_bus_rd_n (host.rd_n),
      .i_bus_wr_n (host.wr_n[LANES-1:0]),
      .i_bus_rdy_n(bus_rdy_n),
      .i_bus_addr (host.addr[ADDR_W-1:0]),
      .i_bus_data (bus_data[DATA_W-1:0]),
      .i_trip     (trp.trip),
      .i_wb_cyc   (wb.cyc),
      .i_wb_stb   (wb.stb),
      .i_wb_we    (wb.we),
      .i_wb_adr   (wb.adr),
      .i_wb_sel   (wb.sel),
      .i_wb_dat   (wb.dat_w),
      .o_wb_dat   (wb.dat_r),
      .o_wb_ack   (wb.ack),
      .o_wb_err   (wb.err),
      .o_irq      (ctl.irq),
      .o_trig     (ctl.trig)
  );
`endif

  rt_wb_checker u_wb_checker (
      .i_clk  (clk),
      .i_rst_n(ctl.rst_n),
      .i_cyc  (wb.cyc),
      .i_stb  (wb.stb),
      .i_we   (wb.we),
      .i_adr  (wb.adr),
      .i_sel  (wb.sel),
      .i_dat_w(wb.dat_w),
      .i_dat_r(wb.dat_r),
      .i_ack  (wb.ack),
      .i_err  (wb.err)
  );

  // Only the pins for sigrok are traced (NAME_TRACE builds).
  logic [31:0] probe_data;
  assign probe_data = (DATA_W == 32) ? bus_data : (bus_data & ((32'h1 << DATA_W) - 1));
  /* verilator tracing_on */
  rt_pin_probe u_probe (
      .sg_wr0_n(host.wr_n[0]),
      .sg_d0(probe_data[0]),
      .sg_d1(probe_data[1]),
      .sg_d2(probe_data[2]),
      .sg_d3(probe_data[3]),
      .sg_d4(probe_data[4]),
      .sg_d5(probe_data[5]),
      .sg_d6(probe_data[6]),
      .sg_d7(probe_data[7]),
      .sg_d8(probe_data[8]),
      .sg_d9(probe_data[9]),
      .sg_d10(probe_data[10]),
      .sg_d11(probe_data[11]),
      .sg_d12(probe_data[12]),
      .sg_d13(probe_data[13]),
      .sg_d14(probe_data[14]),
      .sg_d15(probe_data[15]),
      .sg_d16(probe_data[16]),
      .sg_d17(probe_data[17]),
      .sg_d18(probe_data[18]),
      .sg_d19(probe_data[19]),
      .sg_d20(probe_data[20]),
      .sg_d21(probe_data[21]),
      .sg_d22(probe_data[22]),
      .sg_d23(probe_data[23]),
      .sg_d24(probe_data[24]),
      .sg_d25(probe_data[25]),
      .sg_d26(probe_data[26]),
      .sg_d27(probe_data[27]),
      .sg_d28(probe_data[28]),
      .sg_d29(probe_data[29]),
      .sg_d30(probe_data[30]),
      .sg_d31(probe_data[31])
  );
  /* verilator tracing_off */

  env_t env;

  // The model reads the pins at the falling edge: drivers change them just
  // after the rising edge, so these are the values the next edge samples.
  always @(negedge clk) if (env != null) env.on_negedge();

  // Cycle watchdog.
  initial begin
    longint unsigned limit = 3_000_000;
    void'($value$plusargs("max_clocks=%d", limit));
    repeat (limit) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d clocks", limit);
  end

  initial begin
    int unsigned seed = 1;
    string name = "nominal";
    host.park();
    wb.wb_idle();
    ctl.rst_n = 1'b0;
    env = new(host, tgt, wb, trp, ctl);
    void'($value$plusargs("test=%s", name));
    if ($value$plusargs("seed=%d", seed)) process::self().srandom(seed);
    repeat (4) @(posedge clk);
    #2 ctl.rst_n = 1'b1;
    host.idle(4);
    env.run_test(name);
    repeat (20) @(posedge clk);
    if (u_wb_checker.report() != 0) env.fail("Wishbone protocol checker reports problems");
    $display("checks: %0d record/register, %0d clocks compared against the model", env.n_checks,
             env.n_clock_checks);
    if (env.n_checks == 0 || env.n_clock_checks == 0) env.fail("no checks ran");
    if (env.n_fail == 0) $display("TEST PASSED: %s, %0d checks", name, env.n_checks);
    else $display("TEST FAILED: %s, %0d mismatch(es)", name, env.n_fail);
    $finish;
  end

endmodule
