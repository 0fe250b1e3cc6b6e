// Reset check of the synthesized hb_bridge netlist in Icarus: every flop
// starts unknown and the data pins are unknown outside a write; reset is held,
// and from its last clock on every reset or control output must be known;
// then host cycles against a Wishbone target in the bench must end as the
// specification's latencies say, with the status they set.
`timescale 1ns / 1ps
module tb_gls_hb_reset;
  // The netlist is synthesized at the default parameter set.
  localparam int unsigned DATA_W = 16;
  localparam int unsigned ADDR_W = 4;
  localparam int unsigned LANES = 2;
  localparam logic [31:0] WB_BASE = 32'h0000_0000;
  localparam logic [31:0] ERR_VALUE = 32'hDEAD_BEEF;
  localparam int unsigned HALF = 10;
  localparam int unsigned DRIVE_SKEW = 2;
  localparam int unsigned RESET_CLOCKS = 8;
  localparam int unsigned IDLE_CLOCKS = 16;
  localparam int unsigned GAP_CLOCKS = 8;
  localparam int unsigned WATCHDOG_CLOCKS = 5_000;
  // The host counts 3 ready strobe clocks, as the BFM's stall_1 to stall_3.
  localparam int unsigned READY_CLOCKS = 3;
  // Far above any wait count of these cycles: a cycle still waiting is hung.
  localparam int unsigned HUNG_WAITS = 64;
  // i_wb_timeout; the target answers in its second access clock (w = 1).
  localparam logic [7:0] TIMEOUT = 8'd4;
  localparam int unsigned TARGET_WAITS = 1;
  // Wait states with an empty queue (Latencies): a read or non-posted write
  // 3 + w, a posted write or a bad cycle 2, a read without answer 3 + T_eff.
  localparam int unsigned WAITS_READ = 3 + TARGET_WAITS;
  localparam int unsigned WAITS_POSTED = 2;
  localparam int unsigned WAITS_NO_ANSWER = 3 + int'(TIMEOUT);
  // Accesses the sequence below makes: one per good host cycle.
  localparam int unsigned GOOD_CYCLES = 7;

  // Answers of the bench's Wishbone target.
  localparam logic [1:0] ANS_ACK = 2'd0;
  localparam logic [1:0] ANS_ERR = 2'd1;
  localparam logic [1:0] ANS_NONE = 2'd2;
  // o_err_cause bits.
  localparam int unsigned C_WR_ERR = 0;
  localparam int unsigned C_RD_ERR = 1;
  localparam int unsigned C_TIMEOUT = 2;
  localparam int unsigned C_BAD = 3;

  logic                     clk;
  logic                     rst_n;
  logic                     hb_cs_n;
  logic                     hb_rd_n;
  logic        [ LANES-1:0] hb_wr_n;
  logic        [ADDR_W-1:0] hb_addr;
  logic        [DATA_W-1:0] hb_data_w;
  wire                      hb_rdy_n;
  wire         [DATA_W-1:0] hb_data_r;
  wire                      hb_data_oe;
  wire                      wb_cyc;
  wire                      wb_stb;
  wire                      wb_we;
  wire         [      29:0] wb_adr;
  wire         [       3:0] wb_sel;
  wire         [      31:0] wb_dat_w;
  wire         [      31:0] wb_dat_r;
  wire                      wb_ack;
  wire                      wb_err;
  logic        [       7:0] wb_timeout;
  wire         [       3:0] err_cause;
  wire         [      31:0] err_addr;
  wire         [      15:0] bad_cycles;
  wire                      irq;
  logic                     err_clr;

  // Checks from the last reset clock on; until the first host cycle the
  // bridge must also be idle with its status clear.
  logic                     checking;
  logic                     expect_idle;
  int unsigned              n_checks;
  int unsigned              n_fail;
  int unsigned              n_cycles;
  int unsigned              n_access;

  hb_bridge dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_hb_cs_n   (hb_cs_n),
      .i_hb_rd_n   (hb_rd_n),
      .i_hb_wr_n   (hb_wr_n),
      .i_hb_addr   (hb_addr),
      .i_hb_data   (hb_data_w),
      .o_hb_rdy_n  (hb_rdy_n),
      .o_hb_data   (hb_data_r),
      .o_hb_data_oe(hb_data_oe),
      .o_wb_cyc    (wb_cyc),
      .o_wb_stb    (wb_stb),
      .o_wb_we     (wb_we),
      .o_wb_adr    (wb_adr),
      .o_wb_sel    (wb_sel),
      .o_wb_dat    (wb_dat_w),
      .i_wb_dat    (wb_dat_r),
      .i_wb_ack    (wb_ack),
      .i_wb_err    (wb_err),
      .i_wb_timeout(wb_timeout),
      .o_err_cause (err_cause),
      .o_err_addr  (err_addr),
      .o_bad_cycles(bad_cycles),
      .o_irq       (irq),
      .i_err_clr   (err_clr)
  );

  initial clk = 1'b0;
  always #(HALF) clk = ~clk;

  task automatic fail(input string what);
    n_fail++;
    $display("%0t: ERROR: %s", $time, what);
  endtask

  // ---------------------------------------------------------------- target
  // Wishbone B4 classic target, reset with the bridge: it answers a request
  // in its second clock as planned, with read data only beside an ACK.
  logic [1:0] plan;
  logic       answer_r;

  function automatic logic [31:0] target_data(input logic [29:0] word);
    return {word[15:0], ~word[15:0]} ^ {2'b00, word} ^ 32'h3C5A_96E1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) answer_r <= 1'b0;
    else answer_r <= wb_cyc && wb_stb && !answer_r && plan != ANS_NONE;
  end

  assign wb_ack   = answer_r && plan == ANS_ACK;
  assign wb_err   = answer_r && plan == ANS_ERR;
  assign wb_dat_r = (wb_ack && !wb_we) ? target_data(wb_adr) : 'x;

  // ---------------------------------------------------------------- checks
  // The request the next access must show, and the one in progress.
  logic        exp_we;
  logic [29:0] exp_adr;
  logic [ 3:0] exp_sel;
  logic [31:0] exp_dat;
  logic        cyc_prev;
  logic        smp_strobe;
  logic [29:0] acc_adr;
  logic [ 3:0] acc_sel;
  logic        acc_we;
  logic [31:0] acc_dat;

  // rdy_n may be low only in a clock whose sample has the strobe active.
  always @(posedge clk) smp_strobe <= !hb_rd_n || !(&hb_wr_n);

  // Every reset or control output, every clock, sampled mid-period. o_wb_we,
  // o_wb_adr, o_wb_sel, o_wb_dat and o_hb_data come from data registers that
  // reset leaves alone (Clock and reset): they are checked where they mean
  // something, in an access and at a read's ready samples.
  always @(negedge clk) begin
    logic req_unknown;
    if (checking) begin
      n_checks <= n_checks + 1;
      if ($isunknown(hb_rdy_n)) fail("o_hb_rdy_n unknown");
      if ($isunknown(hb_data_oe)) fail("o_hb_data_oe unknown");
      if ($isunknown(wb_cyc)) fail("o_wb_cyc unknown");
      if ($isunknown(wb_stb)) fail("o_wb_stb unknown");
      if ($isunknown(err_cause)) fail($sformatf("o_err_cause unknown: %b", err_cause));
      if ($isunknown(err_addr)) fail($sformatf("o_err_addr unknown: %h", err_addr));
      if ($isunknown(bad_cycles)) fail($sformatf("o_bad_cycles unknown: %h", bad_cycles));
      if ($isunknown(irq)) fail("o_irq unknown");
      // Pins: o_wb_stb equal to o_wb_cyc; o_irq any cause bit.
      if (wb_stb !== wb_cyc) fail($sformatf("o_wb_stb %b with o_wb_cyc %b", wb_stb, wb_cyc));
      if (irq !== |err_cause) fail($sformatf("o_irq %b with causes %b", irq, err_cause));
      // Read data and output enable: the pin expression, combinational.
      if (hb_data_oe !== (!hb_cs_n && !hb_rd_n && &hb_wr_n))
        fail($sformatf(
             "o_hb_data_oe %b with cs_n %b rd_n %b wr_n %b", hb_data_oe, hb_cs_n, hb_rd_n, hb_wr_n
             ));
      if (!smp_strobe && hb_rdy_n !== 1'b1) fail("o_hb_rdy_n low without a strobe sample");
      if (expect_idle) begin
        if (hb_rdy_n !== 1'b1 || wb_cyc !== 1'b0)
          fail($sformatf("not idle after reset: rdy_n %b cyc %b", hb_rdy_n, wb_cyc));
        if (err_cause !== 4'h0 || err_addr !== 32'h0 || bad_cycles !== 16'h0 || irq !== 1'b0)
          fail($sformatf(
               "status not clear after reset: cause %b addr %h bad %0d irq %b",
               err_cause,
               err_addr,
               bad_cycles,
               irq
               ));
      end
      // An access: known request, the one expected, held until it ends.
      if (wb_cyc === 1'b1) begin
        // One $isunknown per signal: Icarus 13 reports a known concatenation
        // wider than 32 bits as unknown.
        req_unknown = $isunknown(wb_we) || $isunknown(wb_adr);
        req_unknown = req_unknown || $isunknown(wb_sel) || (wb_we && $isunknown(wb_dat_w));
        if (req_unknown)
          fail($sformatf(
               "access unknown: we %b adr %h sel %b dat %h", wb_we, wb_adr, wb_sel, wb_dat_w));
        if (cyc_prev !== 1'b1) begin
          n_access <= n_access + 1;
          acc_we   <= wb_we;
          acc_adr  <= wb_adr;
          acc_sel  <= wb_sel;
          acc_dat  <= wb_dat_w;
          if (wb_we !== exp_we || wb_adr !== exp_adr || wb_sel !== exp_sel ||
              (exp_we && wb_dat_w !== exp_dat))
            fail($sformatf(
                 "access we %b adr %h sel %b dat %h, expected we %b adr %h sel %b dat %h",
                 wb_we,
                 wb_adr,
                 wb_sel,
                 wb_dat_w,
                 exp_we,
                 exp_adr,
                 exp_sel,
                 exp_dat
                 ));
        end else if (wb_we !== acc_we || wb_adr !== acc_adr || wb_sel !== acc_sel ||
                     (acc_we && wb_dat_w !== acc_dat))
          fail("access changed while o_wb_cyc is high");
      end
      cyc_prev <= wb_cyc;
    end
  end

  // ---------------------------------------------------------------- host
  // One host cycle: address and chip select one clock ahead of the strobe,
  // the strobe held for READY_CLOCKS samples that saw rdy_n low, then
  // released. Returns the wait states seen and the data of the last ready
  // sample (what a host takes for a read).
  task automatic host_cycle(input logic cs, input logic rd, input logic [LANES-1:0] wr,
                            input logic [ADDR_W-1:0] word, input logic [DATA_W-1:0] value,
                            output int unsigned waits, output logic [DATA_W-1:0] rdata);
    int unsigned n_ready = 0;
    logic        seen;
    waits = 0;
    rdata = 'x;
    @(posedge clk);
    #(DRIVE_SKEW);
    hb_cs_n   = !cs;
    hb_addr   = word;
    hb_data_w = (|wr) ? value : 'x;
    @(posedge clk);
    #(DRIVE_SKEW);
    hb_rd_n = !rd;
    hb_wr_n = ~wr;
    // The value of clock n-1, as the host sees it at sample n.
    while (n_ready < READY_CLOCKS && waits <= HUNG_WAITS) begin
      @(negedge clk);
      seen  = hb_rdy_n;
      rdata = hb_data_r;
      @(posedge clk);
      if (seen === 1'b0) n_ready++;
      else if (seen === 1'b1) waits++;
      else begin
        fail("o_hb_rdy_n unknown in a host cycle");
        waits = HUNG_WAITS + 1;
      end
    end
    #(DRIVE_SKEW);
    hb_cs_n   = 1'b1;
    hb_rd_n   = 1'b1;
    hb_wr_n   = '1;
    hb_addr   = 'x;
    hb_data_w = 'x;
    if (waits > HUNG_WAITS) fail($sformatf("host cycle at word %0d does not end", word));
    // The first sample without the strobe still sees ready; the next one
    // sees a wait state again.
    @(posedge clk);
    @(negedge clk);
    if (hb_rdy_n !== 1'b1) fail($sformatf("o_hb_rdy_n %b after the strobe ended", hb_rdy_n));
    n_cycles++;
    repeat (GAP_CLOCKS) @(posedge clk);
  endtask

  // Byte address and steering of a host word (Address and lane steering).
  function automatic logic [31:0] badr_of(input logic [ADDR_W-1:0] word);
    return WB_BASE + 32'(word) * LANES;
  endfunction

  task automatic expect_access(input logic we, input logic [ADDR_W-1:0] word,
                               input logic [LANES-1:0] lanes, input logic [DATA_W-1:0] value);
    logic [31:0] badr = badr_of(word);
    exp_we  = we;
    exp_adr = badr[31:2];
    exp_sel = (badr[1:0] == 2'd2) ? {lanes, 2'b00} : {2'b00, lanes};
    exp_dat = {value, value};
  endtask

  task automatic host_write(input logic [ADDR_W-1:0] word, input logic [LANES-1:0] lanes,
                            input logic [DATA_W-1:0] value, input logic [1:0] answer);
    int unsigned              waits;
    logic        [DATA_W-1:0] unused_rdata;
    plan = answer;
    expect_access(1'b1, word, lanes, value);
    host_cycle(1'b1, 1'b0, lanes, word, value, waits, unused_rdata);
    if (waits != WAITS_POSTED)
      fail($sformatf(
           "posted write word %0d: %0d wait states, expected %0d", word, waits, WAITS_POSTED));
  endtask

  task automatic host_read(input logic [ADDR_W-1:0] word, input logic [1:0] answer);
    int unsigned waits;
    logic [DATA_W-1:0] rdata;
    logic [31:0] badr = badr_of(word);
    logic [DATA_W-1:0] exp_rdata;
    int unsigned exp_waits = (answer == ANS_NONE) ? WAITS_NO_ANSWER : WAITS_READ;
    if (answer == ANS_ACK) begin
      exp_rdata = DATA_W'(target_data(badr[31:2]) >> ((badr[1:0] == 2'd2) ? 16 : 0));
    end else exp_rdata = ERR_VALUE[DATA_W-1:0];
    plan = answer;
    expect_access(1'b0, word, '1, 'x);
    host_cycle(1'b1, 1'b1, '0, word, 'x, waits, rdata);
    if (waits != exp_waits)
      fail($sformatf("read word %0d: %0d wait states, expected %0d", word, waits, exp_waits));
    if (rdata !== exp_rdata)
      fail($sformatf("read word %0d: data %h, expected %h", word, rdata, exp_rdata));
  endtask

  // A bad cycle: no access, released after 2 wait states.
  task automatic host_bad(input logic cs, input logic [LANES-1:0] wr,
                          input logic [ADDR_W-1:0] word);
    int unsigned              waits;
    logic        [DATA_W-1:0] unused_rdata;
    host_cycle(cs, 1'b1, wr, word, 16'h0F0F, waits, unused_rdata);
    if (waits != WAITS_POSTED)
      fail($sformatf("bad cycle word %0d: %0d wait states, expected %0d", word, waits, WAITS_POSTED
           ));
  endtask

  task automatic expect_status(input string when, input logic [3:0] cause, input logic [31:0] addr,
                               input logic [15:0] bad);
    if (err_cause !== cause || err_addr !== addr || bad_cycles !== bad || irq !== |cause)
      fail($sformatf(
           "%s: cause %b addr %h bad %0d irq %b, expected cause %b addr %h bad %0d",
           when,
           err_cause,
           err_addr,
           bad_cycles,
           irq,
           cause,
           addr,
           bad
           ));
  endtask

  initial begin
    repeat (WATCHDOG_CLOCKS) @(posedge clk);
    $display("TEST FAILED: watchdog, no end after %0d clocks", WATCHDOG_CLOCKS);
    $finish;
  end

  initial begin
    logic [3:0] cause;
    logic       start_known;
    checking    = 1'b0;
    expect_idle = 1'b0;
    cyc_prev    = 1'b0;
    n_checks    = 0;
    n_fail      = 0;
    n_cycles    = 0;
    n_access    = 0;
    plan        = ANS_ACK;
    exp_we      = 1'b0;
    exp_adr     = 'x;
    exp_sel     = 'x;
    exp_dat     = 'x;
    // Control pins idle; address and data unknown.
    rst_n       = 1'b0;
    hb_cs_n     = 1'b1;
    hb_rd_n     = 1'b1;
    hb_wr_n     = '1;
    hb_addr     = 'x;
    hb_data_w   = 'x;
    wb_timeout  = TIMEOUT;
    err_clr     = 1'b0;
    // Before the first clock edge every flop is still at its start value:
    // unknown, or the check below proves nothing.
    #(HALF / 2);
    start_known = !$isunknown(hb_rdy_n) || !$isunknown(wb_cyc) || !$isunknown(irq);
    start_known = start_known || !$isunknown(err_cause) || !$isunknown(bad_cycles);
    if (start_known) fail("the netlist does not start from unknown values");
    repeat (RESET_CLOCKS - 1) @(posedge clk);
    checking    = 1'b1;
    expect_idle = 1'b1;
    @(posedge clk);
    #(DRIVE_SKEW);
    rst_n = 1'b1;
    repeat (IDLE_CLOCKS) @(posedge clk);
    expect_idle = 1'b0;

    // Posted writes: both lanes at lane offset 2, lane 0 alone at offset 0.
    host_write(4'd3, 2'b11, 16'hA5C3, ANS_ACK);
    host_write(4'd4, 2'b01, 16'h5A7E, ANS_ACK);
    // Reads at both lane offsets.
    host_read(4'd3, ANS_ACK);
    host_read(4'd4, ANS_ACK);
    expect_status("after ACKed accesses", 4'h0, 32'h0, 16'd0);
    // A read with ERR: ERR_VALUE, cause [1] and the first error's address.
    host_read(4'd5, ANS_ERR);
    cause = 4'h1 << C_RD_ERR;
    expect_status("after a read ERR", cause, badr_of(4'd5), 16'd0);
    // A posted write with ERR ends normally; only the cause is added.
    host_write(4'd6, 2'b10, 16'hC001, ANS_ERR);
    cause |= 4'h1 << C_WR_ERR;
    expect_status("after a write ERR", cause, badr_of(4'd5), 16'd0);
    // No answer: the access ends by timeout and the read gets ERR_VALUE.
    host_read(4'd7, ANS_NONE);
    cause |= 4'h1 << C_TIMEOUT;
    expect_status("after a timeout", cause, badr_of(4'd5), 16'd0);
    // Bad cycles: a strobe without chip select; read and write together.
    plan = ANS_ACK;
    host_bad(1'b0, 2'b00, 4'd9);
    cause |= 4'h1 << C_BAD;
    expect_status("after a bad cycle", cause, badr_of(4'd5), 16'd1);
    host_bad(1'b1, 2'b01, 4'd10);
    expect_status("after two bad cycles", cause, badr_of(4'd5), 16'd2);
    // The clear: status clear in the next clock.
    @(posedge clk);
    #(DRIVE_SKEW);
    err_clr = 1'b1;
    @(posedge clk);
    #(DRIVE_SKEW);
    err_clr = 1'b0;
    @(negedge clk);
    expect_status("after the clear", 4'h0, 32'h0, 16'd0);
    repeat (IDLE_CLOCKS) @(posedge clk);
    checking = 1'b0;
    $display("checks: %0d clocks of outputs, %0d host cycles, %0d accesses", n_checks, n_cycles,
             n_access);
    if (n_access != GOOD_CYCLES)
      fail($sformatf("%0d accesses, expected %0d (one per good host cycle)", n_access, GOOD_CYCLES
           ));
    if (n_checks == 0 || n_cycles == 0) fail("no checks ran");
    if (n_fail == 0) $display("TEST PASSED: gls_hb_reset, %0d checks", n_checks + n_cycles);
    else $display("TEST FAILED: gls_hb_reset, %0d error(s)", n_fail);
    $finish;
  end

endmodule
