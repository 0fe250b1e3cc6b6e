// Reset check of the synthesized pw_pwm netlist in Icarus: every flop and input
// starts unknown; the gate outputs must be inactive from the clock after the
// first reset edge, every output but the read data known and at reset from the
// last reset clock on; then register reads, the up-mode timing diagram, kill,
// refusal, a sync load and a reset in operation as the specification says.
`timescale 1ns / 1ps
module tb_gls_pw_reset;
  // The netlist is synthesized at the default parameter set.
  localparam int unsigned CNT_W = 16;
  localparam int unsigned DT_W = 10;
  // Unit cell delays add up along a path: a long clock keeps the deepest
  // path inside one period (the check is functional, not timing).
  localparam int unsigned HALF = 50;
  localparam int unsigned DRIVE_SKEW = 2;
  localparam int unsigned RESET_CLOCKS = 8;
  // Reset clocks with every input unknown, before the control inputs idle.
  localparam int unsigned UNKNOWN_CLOCKS = 4;
  localparam int unsigned IDLE_CLOCKS = 16;
  localparam int unsigned LOG_CLOCKS = 200;
  localparam int unsigned WATCHDOG_CLOCKS = 3_000;

  // Register map (pw_pwm specification, Registers).
  localparam logic [11:0] A_ID = 12'h000;
  localparam logic [11:0] A_CTRL = 12'h004;
  localparam logic [11:0] A_OUTEN = 12'h008;
  localparam logic [11:0] A_CFG = 12'h00C;
  localparam logic [11:0] A_POL = 12'h010;
  localparam logic [11:0] A_STATUS = 12'h014;
  localparam logic [11:0] A_IRQ_EN = 12'h018;
  localparam logic [11:0] A_CNT = 12'h01C;
  localparam logic [11:0] A_PHASE = 12'h020;
  localparam logic [11:0] A_PSC = 12'h040;
  localparam logic [11:0] A_PERIOD = 12'h044;
  localparam logic [11:0] A_CMP_U = 12'h048;
  localparam logic [11:0] A_CMP_V = 12'h04C;
  localparam logic [11:0] A_CMP_W = 12'h050;
  localparam logic [11:0] A_DT_RISE = 12'h054;
  localparam logic [11:0] A_DT_FALL = 12'h058;
  localparam logic [11:0] A_FORCE = 12'h05C;
  localparam logic [11:0] A_REP = 12'h060;
  localparam logic [11:0] A_PSC_ACT = 12'h080;
  localparam logic [11:0] A_PERIOD_ACT = 12'h084;
  localparam logic [11:0] A_REP_CNT = 12'h0A0;
  localparam logic [11:0] A_UNMAPPED = 12'h024;
  localparam logic [31:0] ID_VALUE = 32'h5057_0100;
  localparam logic [31:0] PERIOD_RESET = (32'h1 << CNT_W) - 1;
  // STATUS bits: UPD, KILL, REFUSED and the live KILL_IN.
  localparam logic [31:0] ST_UPD = 32'h1;
  localparam logic [31:0] ST_KILL = 32'h2;
  localparam logic [31:0] ST_REFUSED = 32'h4;
  localparam logic [31:0] ST_KILL_IN = 32'h100;
  localparam logic [31:0] CFG_SYNC_EN = 32'h10;
  localparam logic [31:0] CNT_DIR = 32'h8000_0000;

  // Up mode, P = 4, PSC = 0, C = 2, DT_RISE = DT_FALL = 1 (Timing diagrams):
  // one period of each row from a clock with a zero pulse, every phase alike.
  localparam int unsigned DIAG_PERIOD = 5;
  localparam int unsigned DIAG_PERIODS = 4;
  localparam logic [4:0] DIAG_H = 5'b01000;
  localparam logic [4:0] DIAG_L = 5'b00011;
  localparam logic [4:0] DIAG_ZERO = 5'b00001;
  localparam logic [4:0] DIAG_PEAK = 5'b10000;
  localparam logic [4:0] DIAG_EDGE = 5'b01001;

  logic        clk;
  logic        rst_n;
  logic        wb_cyc;
  logic        wb_stb;
  logic        wb_we;
  logic [11:2] wb_adr;
  logic [ 3:0] wb_sel;
  logic [31:0] wb_dat_w;
  wire  [31:0] wb_dat_r;
  wire         wb_ack;
  wire         wb_err;
  wire  [ 2:0] pwm_h;
  wire  [ 2:0] pwm_l;
  wire         sync_zero;
  wire         sync_peak;
  wire  [ 2:0] edge_pulse;
  wire         irq;
  logic        kill;
  logic        sync_in;

  pw_pwm dut (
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
      .o_pwm_h    (pwm_h),
      .o_pwm_l    (pwm_l),
      .o_sync_zero(sync_zero),
      .o_sync_peak(sync_peak),
      .o_edge     (edge_pulse),
      .o_irq      (irq),
      .i_kill     (kill),
      .i_sync_in  (sync_in)
  );

  initial clk = 1'b0;
  always #(HALF) clk = ~clk;

  // Clock number: during the clock after rising edge k it reads k.
  int unsigned clk_no;
  initial clk_no = 0;
  always @(posedge clk) clk_no <= clk_no + 1;

  int unsigned n_checks;
  int unsigned n_fail;
  int unsigned n_access;

  task automatic fail(input string what);
    n_fail++;
    $display("%0t: clock %0d: ERROR: %s", $time, clk_no, what);
  endtask

  task automatic chk(input bit ok, input string what);
    n_checks++;
    if (!ok) fail(what);
  endtask

  // ---------------------------------------------------------------- every clock
  // Sampled mid-period. gates_off: the gate outputs must be inactive (reset
  // clocks); checking: every output but o_wb_dat must be known; expect_idle:
  // every one of them at its reset value; resp_due: the clock after a request,
  // the only clock with ACK or ERR.
  logic gates_off;
  logic checking;
  logic expect_idle;
  logic resp_due;
  // The pins of every clock while logging, from the first logged clock.
  logic log_on;
  int unsigned log_len;
  logic [2:0] log_h[LOG_CLOCKS];
  logic [2:0] log_l[LOG_CLOCKS];
  logic [2:0] log_edge[LOG_CLOCKS];
  logic log_zero[LOG_CLOCKS];
  logic log_peak[LOG_CLOCKS];

  always @(negedge clk) begin
    if (gates_off) begin
      n_checks <= n_checks + 1;
      if (pwm_h !== 3'b000 || pwm_l !== 3'b000)
        fail($sformatf("gate outputs not inactive in reset: h %b l %b", pwm_h, pwm_l));
    end
    if (checking) begin
      n_checks <= n_checks + 1;
      // One $isunknown per signal: Icarus 13 reports a known concatenation
      // wider than 32 bits as unknown.
      if ($isunknown(pwm_h)) fail($sformatf("o_pwm_h unknown: %b", pwm_h));
      if ($isunknown(pwm_l)) fail($sformatf("o_pwm_l unknown: %b", pwm_l));
      if ($isunknown(edge_pulse)) fail($sformatf("o_edge unknown: %b", edge_pulse));
      if ($isunknown(sync_zero)) fail("o_sync_zero unknown");
      if ($isunknown(sync_peak)) fail("o_sync_peak unknown");
      if ($isunknown(irq)) fail("o_irq unknown");
      if ($isunknown(wb_ack)) fail("o_wb_ack unknown");
      if ($isunknown(wb_err)) fail("o_wb_err unknown");
      // No overlap at the pins (polarity 0 throughout: active high).
      if ((pwm_h & pwm_l) != 3'b000)
        fail($sformatf("high and low side active together: h %b l %b", pwm_h, pwm_l));
      if (resp_due) begin
        if ((wb_ack ^ wb_err) !== 1'b1)
          fail($sformatf("not one ACK or ERR after a request: ack %b err %b", wb_ack, wb_err));
      end else if (wb_ack !== 1'b0 || wb_err !== 1'b0)
        fail($sformatf("ACK %b or ERR %b without a request", wb_ack, wb_err));
      if (expect_idle) begin
        if (pwm_h !== 3'b000 || pwm_l !== 3'b000 || edge_pulse !== 3'b000)
          fail($sformatf("gate outputs not at reset: h %b l %b edge %b", pwm_h, pwm_l, edge_pulse));
        if (sync_zero !== 1'b0 || sync_peak !== 1'b0 || irq !== 1'b0)
          fail($sformatf("not at reset: zero %b peak %b irq %b", sync_zero, sync_peak, irq));
      end
    end
    if (log_on && log_len < LOG_CLOCKS) begin
      log_h[log_len]    = pwm_h;
      log_l[log_len]    = pwm_l;
      log_edge[log_len] = edge_pulse;
      log_zero[log_len] = sync_zero;
      log_peak[log_len] = sync_peak;
      log_len           = log_len + 1;
    end
  end

  // ---------------------------------------------------------------- bus
  // Drive just after an edge; the inputs are then sampled at the next edge.
  task automatic drive_at_next_edge();
    @(posedge clk);
    #(DRIVE_SKEW);
  endtask

  task automatic bus_idle();
    wb_cyc   = 1'b0;
    wb_stb   = 1'b0;
    wb_we    = 1'bx;
    wb_adr   = 'x;
    wb_sel   = 'x;
    wb_dat_w = 'x;
  endtask

  // One classic transfer: the request in the clock it is driven in, ACK or
  // ERR (exactly one) in the next clock, read data beside the ACK.
  task automatic wb_access(input logic we, input logic [11:0] adr, input logic [31:0] data,
                           input logic [3:0] sel, output logic [31:0] rdata, output logic err);
    drive_at_next_edge();
    wb_cyc   = 1'b1;
    wb_stb   = 1'b1;
    wb_we    = we;
    wb_adr   = adr[11:2];
    wb_sel   = sel;
    wb_dat_w = we ? data : 'x;
    @(posedge clk);
    resp_due = 1'b1;
    @(negedge clk);
    rdata = wb_dat_r;
    err   = wb_err;
    n_access++;
    if ((wb_ack ^ wb_err) !== 1'b1) err = 1'bx;
    drive_at_next_edge();
    resp_due = 1'b0;
    bus_idle();
  endtask

  task automatic reg_write_as(input logic [11:0] adr, input logic [31:0] data,
                              input logic expect_err);
    logic [31:0] unused_rdata;
    logic        err;
    wb_access(1'b1, adr, data, 4'hF, unused_rdata, err);
    chk(err === expect_err, $sformatf(
        "write %03h = %08h: %s, expected %s",
        adr,
        data,
        (err === 1'b1) ? "ERR" : ((err === 1'b0) ? "ACK" : "no single answer"),
        expect_err ? "ERR" : "ACK"
        ));
  endtask

  task automatic reg_write(input logic [11:0] adr, input logic [31:0] data);
    reg_write_as(adr, data, 1'b0);
  endtask

  // A write the specification answers with ERR.
  task automatic reg_refused(input logic [11:0] adr, input logic [31:0] data);
    reg_write_as(adr, data, 1'b1);
  endtask

  task automatic reg_expect(input logic [11:0] adr, input logic [31:0] value, input string what);
    logic [31:0] rdata;
    logic        err;
    wb_access(1'b0, adr, 'x, 4'hF, rdata, err);
    chk(err === 1'b0 && rdata === value, $sformatf(
        "%s: read %03h = %h (err %b), expected %h", what, adr, rdata, err, value));
  endtask

  // The up-mode diagram's programming (Timing diagrams): stop, configure,
  // enable the outputs, start.
  task automatic program_diagram();
    reg_write(A_CTRL, 32'h0);
    reg_write(A_OUTEN, 32'h0);
    reg_write(A_CFG, 32'h0);
    reg_write(A_PSC, 32'h0);
    reg_write(A_PERIOD, 32'd4);
    reg_write(A_CMP_U, 32'd2);
    reg_write(A_CMP_V, 32'd2);
    reg_write(A_CMP_W, 32'd2);
    reg_write(A_DT_RISE, 32'd1);
    reg_write(A_DT_FALL, 32'd1);
    reg_write(A_FORCE, 32'h0);
    reg_write(A_REP, 32'h0);
    reg_write(A_CNT, 32'h0);
    reg_write(A_OUTEN, 32'h1);
    reg_write(A_CTRL, 32'h1);
  endtask

  // Log the pins for a while and compare DIAG_PERIODS periods from a clock
  // with a zero pulse with the diagram's rows.
  task automatic check_diagram();
    int unsigned start;
    int unsigned bad;
    int unsigned k;
    int unsigned phase_of;
    log_len = 0;
    log_on  = 1'b1;
    repeat (LOG_CLOCKS) @(posedge clk);
    log_on = 1'b0;
    start  = LOG_CLOCKS;
    for (k = 2 * DIAG_PERIOD; k < LOG_CLOCKS; k++) begin
      if (log_zero[k] === 1'b1 && start == LOG_CLOCKS) start = k;
    end
    chk(start + DIAG_PERIODS * DIAG_PERIOD <= LOG_CLOCKS, "diagram: no zero pulse in the log");
    if (start + DIAG_PERIODS * DIAG_PERIOD > LOG_CLOCKS) return;
    bad = 0;
    for (k = 0; k < DIAG_PERIODS * DIAG_PERIOD; k++) begin
      phase_of = k % DIAG_PERIOD;
      if (log_h[start+k] !== {3{DIAG_H[phase_of]}} || log_l[start+k] !== {3{DIAG_L[phase_of]}} ||
          log_edge[start+k] !== {3{DIAG_EDGE[phase_of]}} ||
          log_zero[start+k] !== DIAG_ZERO[phase_of] || log_peak[start+k] !== DIAG_PEAK[phase_of]) begin
        bad++;
        fail($sformatf(
             "diagram clock %0d of the period: h %b l %b edge %b zero %b peak %b",
             phase_of,
             log_h[start+k],
             log_l[start+k],
             log_edge[start+k],
             log_zero[start+k],
             log_peak[start+k]
             ));
      end
      n_checks++;
    end
    $display("diagram up P4 C2 DT1/1: %0d clocks against the specification, %0d difference(s)",
             DIAG_PERIODS * DIAG_PERIOD, bad);
  endtask

  // ---------------------------------------------------------------- sequence
  initial begin
    repeat (WATCHDOG_CLOCKS) @(posedge clk);
    $display("TEST FAILED: watchdog, no end after %0d clocks", WATCHDOG_CLOCKS);
    $finish;
  end

  initial begin
    logic start_known;
    logic [31:0] reset_value[20];
    logic [11:0] reset_adr[20];
    int unsigned first_active;
    n_checks    = 0;
    n_fail      = 0;
    n_access    = 0;
    gates_off   = 1'b0;
    checking    = 1'b0;
    expect_idle = 1'b0;
    resp_due    = 1'b0;
    log_on      = 1'b0;
    log_len     = 0;
    // Every input unknown, reset asserted.
    rst_n       = 1'b0;
    wb_cyc      = 1'bx;
    wb_stb      = 1'bx;
    wb_we       = 1'bx;
    wb_adr      = 'x;
    wb_sel      = 'x;
    wb_dat_w    = 'x;
    kill        = 1'bx;
    sync_in     = 1'bx;
    // Before the first clock edge every flop is still at its start value:
    // unknown, or the checks below prove nothing.
    #(HALF / 2);
    start_known = !$isunknown(pwm_h) || !$isunknown(pwm_l) || !$isunknown(wb_ack);
    start_known = start_known || !$isunknown(irq) || !$isunknown(sync_zero);
    if (start_known) fail("the netlist does not start from unknown values");
    // From the clock after the first reset edge the gate outputs are
    // inactive, whatever the inputs (Clock and reset).
    @(posedge clk);
    gates_off = 1'b1;
    repeat (UNKNOWN_CLOCKS - 1) @(posedge clk);
    #(DRIVE_SKEW);
    bus_idle();
    kill    = 1'b0;
    sync_in = 1'b0;
    repeat (RESET_CLOCKS - UNKNOWN_CLOCKS - 1) @(posedge clk);
    // The last reset clock: every output known and at its reset value.
    checking    = 1'b1;
    expect_idle = 1'b1;
    @(posedge clk);
    #(DRIVE_SKEW);
    rst_n     = 1'b1;
    gates_off = 1'b0;
    repeat (IDLE_CLOCKS) @(posedge clk);

    // Reset values of the register map (Registers), at CNT_W 16.
    reset_adr = '{
        A_ID,
        A_CTRL,
        A_OUTEN,
        A_CFG,
        A_POL,
        A_STATUS,
        A_IRQ_EN,
        A_CNT,
        A_PHASE,
        A_PSC,
        A_PERIOD,
        A_CMP_U,
        A_CMP_V,
        A_CMP_W,
        A_DT_RISE,
        A_DT_FALL,
        A_FORCE,
        A_REP,
        A_PERIOD_ACT,
        A_REP_CNT
    };
    reset_value = '{
        ID_VALUE,
        0,
        0,
        0,
        0,
        0,
        0,
        0,
        0,
        0,
        PERIOD_RESET,
        0,
        0,
        0,
        0,
        0,
        0,
        0,
        PERIOD_RESET,
        0
    };
    foreach (reset_adr[k]) reg_expect(reset_adr[k], reset_value[k], "reset value");
    expect_idle = 1'b0;
    // ERR rules: unmapped offset, read-only register, PERIOD 0.
    begin
      logic [31:0] rdata;
      logic        err;
      wb_access(1'b0, A_UNMAPPED, 'x, 4'hF, rdata, err);
      chk(err === 1'b1, "read of an unmapped offset not ERR");
    end
    reg_refused(A_ID, 32'h0);
    reg_refused(A_PSC_ACT, 32'h1);
    reg_refused(A_PERIOD, 32'h0);
    reg_expect(A_PERIOD, PERIOD_RESET, "PERIOD after a refused write");

    // The up-mode timing diagram on the pins, then the update events'
    // status and a CNT write refused while running.
    program_diagram();
    check_diagram();
    reg_expect(A_STATUS, ST_UPD, "STATUS.UPD after update events");
    reg_refused(A_CNT, 32'h0);

    // Kill of one clock (Kill and enable): every output inactive in the
    // next clock, MOE cleared, STATUS.KILL and o_irq with its enable.
    reg_write(A_IRQ_EN, ST_KILL);
    first_active = 0;
    do begin
      @(negedge clk);
      first_active++;
    end while (pwm_h !== 3'b111 && first_active < 4 * DIAG_PERIOD);
    chk(pwm_h === 3'b111, "no high side active before the kill");
    drive_at_next_edge();
    kill = 1'b1;
    drive_at_next_edge();
    kill = 1'b0;
    @(negedge clk);
    chk(pwm_h === 3'b000 && pwm_l === 3'b000 && irq === 1'b1, $sformatf(
        "clock after i_kill: h %b l %b irq %b, expected 000 000 1", pwm_h, pwm_l, irq));
    repeat (DIAG_PERIOD * 2) begin
      @(negedge clk);
      chk(pwm_h === 3'b000 && pwm_l === 3'b000, "an output active after a kill, MOE 0");
    end
    reg_expect(A_OUTEN, 32'h0, "OUTEN.MOE after the kill");
    reg_expect(A_STATUS, ST_UPD | ST_KILL, "STATUS after the kill");
    // An enable set while i_kill is high is refused (ACK, STATUS.REFUSED).
    drive_at_next_edge();
    kill = 1'b1;
    reg_expect(A_STATUS, ST_UPD | ST_KILL | ST_KILL_IN, "STATUS.KILL_IN while i_kill is high");
    reg_write(A_OUTEN, 32'h1);
    drive_at_next_edge();
    kill = 1'b0;
    reg_expect(A_OUTEN, 32'h0, "OUTEN after a refused enable");
    reg_expect(A_STATUS, ST_UPD | ST_KILL | ST_REFUSED, "STATUS.REFUSED");
    @(negedge clk);
    chk(pwm_h === 3'b000 && pwm_l === 3'b000, "an output active after a refused enable");
    // Stopped, the status clears (W1C) and o_irq falls.
    reg_write(A_CTRL, 32'h0);
    reg_write(A_STATUS, ST_UPD | ST_KILL | ST_REFUSED);
    reg_expect(A_STATUS, 32'h0, "STATUS after the clear");
    @(negedge clk);
    chk(irq === 1'b0, "o_irq after the clear");

    // A sync load while stopped: the counter shows PHASE.
    reg_write(A_CFG, CFG_SYNC_EN);
    reg_write(A_PHASE, CNT_DIR | 32'd3);
    drive_at_next_edge();
    sync_in = 1'b1;
    drive_at_next_edge();
    sync_in = 1'b0;
    reg_expect(A_CNT, CNT_DIR | 32'd3, "CNT after a sync load");

    // Reset in operation with the outputs active: inactive from the clock
    // after the first reset edge, the register map at its reset values.
    program_diagram();
    first_active = 0;
    do begin
      @(negedge clk);
      first_active++;
    end while (pwm_l !== 3'b111 && first_active < 4 * DIAG_PERIOD);
    chk(pwm_l === 3'b111, "no low side active before the reset");
    drive_at_next_edge();
    rst_n = 1'b0;
    @(posedge clk);
    gates_off   = 1'b1;
    expect_idle = 1'b1;
    repeat (2) @(posedge clk);
    #(DRIVE_SKEW);
    rst_n     = 1'b1;
    gates_off = 1'b0;
    repeat (IDLE_CLOCKS) @(posedge clk);
    foreach (reset_adr[k]) reg_expect(reset_adr[k], reset_value[k], "reset value after a reset");
    expect_idle = 1'b0;
    repeat (IDLE_CLOCKS) @(posedge clk);
    checking = 1'b0;

    $display("checks: %0d output and value checks, %0d bus accesses", n_checks, n_access);
    if (n_checks == 0 || n_access == 0) fail("no checks ran");
    if (n_fail == 0) $display("TEST PASSED: gls_pw_reset, %0d checks", n_checks + n_access);
    else $display("TEST FAILED: gls_pw_reset, %0d error(s)", n_fail);
    $finish;
  end

endmodule
