// Reset check of the synthesized ud_port netlist in Icarus: every flop and
// every input starts unknown and stays so through reset; from the last reset
// clock on o_tx, CYC and STB must be known and idle, then pings, a write, a
// read with wait states, a bad CRC, a read that times out and a reset in
// operation must give the specification's accesses, responses and latencies.
`timescale 1ns / 1ps
module tb_gls_ud_reset;
  // The netlist is synthesized at the default parameter set.
  localparam int unsigned CLK_DIV = 139;
  localparam int unsigned H = CLK_DIV / 2;
  localparam int unsigned WB_TIMEOUT = 256;
  localparam int unsigned HALF = 10;
  localparam int unsigned DRIVE_SKEW = 2;
  localparam int unsigned RESET_CLOCKS = 8;
  localparam int unsigned IDLE_CLOCKS = 16;
  localparam int unsigned WATCHDOG_CLOCKS = 400_000;
  // The longest wait for a response byte: a frame and a few clocks.
  localparam int unsigned BYTE_WAIT = 12 * CLK_DIV;

  // Opcodes, heads and status codes (ud_port specification, Command frames
  // and Response frames).
  localparam logic [7:0] OP_READ = 8'h52;
  localparam logic [7:0] OP_WRITE = 8'h57;
  localparam logic [7:0] OP_PING = 8'h50;
  localparam logic [7:0] HEAD_REJECT = 8'h45;
  localparam logic [7:0] ST_OK = 8'h00;
  localparam logic [7:0] ST_TIMEOUT = 8'h02;
  localparam logic [7:0] ST_BAD_CRC = 8'h03;
  localparam logic [7:0] CRC_INIT = 8'hFF;
  localparam logic [7:0] CRC_REFLECTED_POLY = 8'hE0;

  // Answers of the Wishbone slave model.
  localparam int unsigned ANS_ACK = 0;
  localparam int unsigned ANS_ERR = 1;
  localparam int unsigned ANS_NONE = 2;

  logic               clk;
  logic               rst_n;
  logic               rx;
  wire                tx;
  wire                wb_cyc;
  wire                wb_stb;
  wire                wb_we;
  wire         [31:2] wb_adr;
  wire         [ 3:0] wb_sel;
  wire         [31:0] wb_dat_w;
  logic        [31:0] wb_dat_r;
  logic               wb_ack;
  logic               wb_err;

  // Clock n begins at rising edge n; during it, clock reads n.
  int unsigned        clock;
  logic               checking;
  logic               expect_idle;
  int unsigned        n_checks;
  int unsigned        n_clock_checks;
  int unsigned        n_fail;
  int unsigned        n_rsp_bytes;

  // Bytes received on o_tx and the clock of each start bit's first clock.
  logic        [ 7:0] rx_q           [$];
  int unsigned        rx_start_q     [$];
  // Accesses seen by the slave model: first CYC clock, CYC clocks, WE,
  // address, SEL and write data.
  int unsigned        acc_first_q    [$];
  int unsigned        acc_len_q      [$];
  logic               acc_we_q       [$];
  logic        [31:2] acc_adr_q      [$];
  logic        [ 3:0] acc_sel_q      [$];
  logic        [31:0] acc_dat_q      [$];
  // The slave's plan for the next accesses: answer kind, wait clocks, read
  // data.
  int unsigned        plan_kind_q    [$];
  int unsigned        plan_wait_q    [$];
  logic        [31:0] plan_dat_q     [$];

  ud_port dut (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_rx    (rx),
      .o_tx    (tx),
      .o_wb_cyc(wb_cyc),
      .o_wb_stb(wb_stb),
      .o_wb_we (wb_we),
      .o_wb_adr(wb_adr),
      .o_wb_sel(wb_sel),
      .o_wb_dat(wb_dat_w),
      .i_wb_dat(wb_dat_r),
      .i_wb_ack(wb_ack),
      .i_wb_err(wb_err)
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

  // CRC-8 of the specification: reflected 0x07 (0xE0), init 0xFF, no final
  // XOR.
  function automatic logic [7:0] crc8(input logic [7:0] crc, input logic [7:0] data);
    logic [7:0] c;
    c = crc ^ data;
    for (int i = 0; i < 8; i++) c = c[0] ? ((c >> 1) ^ CRC_REFLECTED_POLY) : (c >> 1);
    return c;
  endfunction

  // The CRC of a frame's or response's bytes, held in frame_q.
  logic [7:0] frame_q[$];

  function automatic logic [7:0] frame_crc();
    logic [7:0] c;
    c = CRC_INIT;
    foreach (frame_q[i]) c = crc8(c, frame_q[i]);
    return c;
  endfunction

  // ---------------------------------------------------------------- every clock
  // o_tx, CYC and STB known from the last reset clock on, STB equal to CYC;
  // while CYC is high the access (WE, address, SEL, and the data of a write)
  // is known and stable, and never longer than WB_TIMEOUT clocks.
  logic               cyc_prev;
  logic        [31:2] adr_hold;
  logic               we_hold;
  logic        [ 3:0] sel_hold;
  logic        [31:0] dat_hold;
  int unsigned        cyc_run;

  always @(negedge clk) begin
    if (checking) begin
      n_clock_checks++;
      if ($isunknown(tx)) fail("o_tx unknown");
      if ($isunknown(wb_cyc)) fail("o_wb_cyc unknown");
      if (wb_stb !== wb_cyc) fail($sformatf("o_wb_stb %b, o_wb_cyc %b", wb_stb, wb_cyc));
      if (expect_idle && (tx !== 1'b1 || wb_cyc !== 1'b0))
        fail($sformatf("not at reset values: o_tx %b o_wb_cyc %b", tx, wb_cyc));
      if (wb_cyc === 1'b1) begin
        if ($isunknown(wb_we) || $isunknown(wb_adr) || $isunknown(wb_sel))
          fail($sformatf("an access with WE %b, address %h, SEL %b", wb_we, wb_adr, wb_sel));
        if (wb_we === 1'b1 && $isunknown(wb_dat_w)) fail("a write with unknown data");
        if (cyc_prev === 1'b1 && (wb_we !== we_hold || wb_adr !== adr_hold || wb_sel !== sel_hold ||
                                  (wb_we === 1'b1 && wb_dat_w !== dat_hold)))
          fail("WE, address, SEL or data changed while CYC was high");
        cyc_run++;
        if (cyc_run > WB_TIMEOUT) fail($sformatf("CYC high %0d clocks", cyc_run));
      end else begin
        cyc_run = 0;
      end
      cyc_prev = wb_cyc;
      we_hold  = wb_we;
      adr_hold = wb_adr;
      sel_hold = wb_sel;
      dat_hold = wb_dat_w;
    end else begin
      cyc_prev = 1'b0;
      cyc_run  = 0;
    end
  end

  // ---------------------------------------------------------------- o_tx
  // The PC side: a start bit is the first low clock of o_tx after a stop
  // bit or idle; every clock of a bit must equal its first clock (each bit
  // is exactly CLK_DIV clocks), the bit is read in its middle clock, and the
  // stop bit is high.
  logic              tx_busy;
  int unsigned       tx_start;
  logic        [9:0] tx_bits;
  logic              tx_bit_first;

  always @(negedge clk) begin
    int unsigned offset;
    int unsigned k;
    if (!rst_n || !checking) begin
      tx_busy = 1'b0;
    end else if (!tx_busy) begin
      if (tx === 1'b0) begin
        tx_busy      = 1'b1;
        tx_start     = clock;
        tx_bits      = 'x;
        tx_bit_first = 1'b0;
      end
    end else begin
      offset = clock - tx_start;
      k      = offset / CLK_DIV;
      if (offset % CLK_DIV == 0) tx_bit_first = tx;
      else if (tx !== tx_bit_first)
        fail($sformatf("o_tx bit %0d of the byte from clock %0d changed inside the bit", k, tx_start
             ));
      if (offset % CLK_DIV == H) tx_bits[k] = tx;
      if (offset == 10 * CLK_DIV - 1) begin
        tx_busy = 1'b0;
        chk(tx_bits[0] === 1'b0 && tx_bits[9] === 1'b1 && !$isunknown(tx_bits), $sformatf(
            "byte from clock %0d: bits %b, expected a low start bit and a high stop bit",
            tx_start,
            tx_bits
            ));
        rx_q.push_back(tx_bits[8:1]);
        rx_start_q.push_back(tx_start);
      end
    end
  end

  // ---------------------------------------------------------------- Wishbone slave
  // Looks at CYC in the middle of each clock and answers in that clock,
  // after the planned wait clocks of the access, from the middle of the
  // clock to the next edge and a skew; with no plan it answers ACK with no
  // wait. Logs every access and its CYC clocks.
  logic               in_acc;
  int unsigned        acc_clk;
  int unsigned        acc_waited;
  int unsigned        cur_kind;
  int unsigned        cur_wait;
  logic        [31:0] cur_dat;

  always @(negedge clk) begin
    if (!rst_n || !checking) begin
      in_acc = 1'b0;
    end else if (wb_cyc === 1'b1) begin
      if (!in_acc) begin
        in_acc     = 1'b1;
        acc_clk    = clock;
        acc_waited = 0;
        acc_first_q.push_back(clock);
        acc_we_q.push_back(wb_we);
        acc_adr_q.push_back(wb_adr);
        acc_sel_q.push_back(wb_sel);
        acc_dat_q.push_back(wb_dat_w);
        if (plan_kind_q.size() > 0) begin
          cur_kind = plan_kind_q.pop_front();
          cur_wait = plan_wait_q.pop_front();
          cur_dat  = plan_dat_q.pop_front();
        end else begin
          cur_kind = ANS_ACK;
          cur_wait = 0;
          cur_dat  = 'x;
        end
      end
      if (cur_kind != ANS_NONE && acc_waited == cur_wait) begin
        wb_ack   = (cur_kind == ANS_ACK);
        wb_err   = (cur_kind == ANS_ERR);
        wb_dat_r = cur_dat;
      end
      acc_waited++;
    end else if (in_acc) begin
      in_acc = 1'b0;
      acc_len_q.push_back(clock - acc_clk);
    end
  end

  always @(posedge clk) begin
    #(DRIVE_SKEW);
    if (rst_n === 1'b1) begin
      wb_ack   = 1'b0;
      wb_err   = 1'b0;
      wb_dat_r = 'x;
    end
  end

  task automatic plan(input int unsigned kind, input int unsigned waits, input logic [31:0] dat);
    plan_kind_q.push_back(kind);
    plan_wait_q.push_back(waits);
    plan_dat_q.push_back(dat);
  endtask

  // ---------------------------------------------------------------- i_rx
  // One 8N1 byte, its start bit from the clock after the call's clock, every
  // bit CLK_DIV clocks; returns in the last clock of its stop bit, so that
  // the next byte follows back to back, with the clock of the pin sample of
  // its stop bit (s + 9 D + H, s the first low pin sample: the start bit is
  // driven in clock k and sampled low at edge k + 1).
  task automatic send_byte(input logic [7:0] data, output int unsigned stop_sample);
    logic [9:0] bits;
    int unsigned k;
    bits = {1'b1, data, 1'b0};
    k = clock + 1;
    wait (clock >= k);
    #(DRIVE_SKEW);
    for (int b = 0; b < 10; b++) begin
      rx = bits[b];
      repeat ((b < 9) ? CLK_DIV : CLK_DIV - 1) @(posedge clk);
      #(DRIVE_SKEW);
    end
    stop_sample = k + 1 + 9 * CLK_DIV + H;
  endtask

  // The bytes of send_q back to back; returns the stop sample of the last.
  // (Icarus takes no queue as a task argument: the frame and the expected
  // response are module-level queues.)
  logic [7:0] send_q[$];
  logic [7:0] exp_q [$];

  task automatic send_frame(output int unsigned stop_sample);
    foreach (send_q[i]) send_byte(send_q[i], stop_sample);
  endtask

  // ---------------------------------------------------------------- expectations
  // Wait for the bytes of exp_q (each within BYTE_WAIT clocks of the one
  // before) and compare them; returns the first start clock.
  task automatic expect_response(input string what, output int unsigned first_start);
    int unsigned waited;
    logic [7:0] got;
    first_start = 0;
    foreach (exp_q[i]) begin
      waited = 0;
      while (rx_q.size() == 0 && waited < BYTE_WAIT + 2 * WB_TIMEOUT) begin
        @(posedge clk);
        waited++;
      end
      if (rx_q.size() == 0) begin
        fail($sformatf("%s: response byte %0d (%h) never came", what, i, exp_q[i]));
        return;
      end
      got = rx_q.pop_front();
      if (i == 0) first_start = rx_start_q.pop_front();
      else void'(rx_start_q.pop_front());
      n_rsp_bytes++;
      chk(got === exp_q[i], $sformatf(
          "%s: response byte %0d %h, expected %h", what, i, got, exp_q[i]));
    end
    // Nothing more for a frame's time.
    repeat (11 * CLK_DIV) @(posedge clk);
    chk(rx_q.size() == 0 && !tx_busy, $sformatf(
        "%s: %0d byte(s) on o_tx after the response", what, rx_q.size()));
    rx_q.delete();
    rx_start_q.delete();
  endtask

  task automatic expect_access(input logic we, input logic [31:0] addr, input logic [3:0] sel,
                               input logic [31:0] dat, input int unsigned len,
                               input int unsigned first, input string what);
    if (acc_first_q.size() == 0) begin
      fail($sformatf("%s: no access", what));
      return;
    end
    chk(
        acc_we_q[0] === we && acc_adr_q[0] === addr[31:2] && acc_sel_q[0] === sel &&
        (!we || acc_dat_q[0] === dat),
        $sformatf(
        "%s: access WE %b address %h SEL %b data %h, expected %b %h %b %h",
        what,
        acc_we_q[0],
        {
          acc_adr_q[0], 2'b00
        },
        acc_sel_q[0],
        acc_dat_q[0],
        we,
        addr,
        sel,
        dat
        ));
    chk(acc_len_q.size() > 0 && acc_len_q[0] == len, $sformatf(
        "%s: CYC high %0d clocks, expected %0d", what, acc_len_q.size() > 0 ? acc_len_q[0] : 0, len
        ));
    if (first != 0)
      chk(acc_first_q[0] == first, $sformatf(
          "%s: first CYC clock %0d, expected %0d", what, acc_first_q[0], first));
    void'(acc_first_q.pop_front());
    if (acc_len_q.size() > 0) void'(acc_len_q.pop_front());
    void'(acc_we_q.pop_front());
    void'(acc_adr_q.pop_front());
    void'(acc_sel_q.pop_front());
    void'(acc_dat_q.pop_front());
  endtask

  task automatic expect_no_access(input string what);
    chk(acc_first_q.size() == 0, $sformatf("%s: %0d unexpected access(es)", what, acc_first_q.size()
        ));
    acc_first_q.delete();
    acc_len_q.delete();
    acc_we_q.delete();
    acc_adr_q.delete();
    acc_sel_q.delete();
    acc_dat_q.delete();
  endtask

  initial begin
    repeat (WATCHDOG_CLOCKS) @(posedge clk);
    $display("TEST FAILED: watchdog, no end after %0d clocks", WATCHDOG_CLOCKS);
    $finish;
  end

  initial begin
    logic        [7:0] f           [$];
    logic        [7:0] r           [$];
    logic              start_known;
    int unsigned       stop;
    int unsigned       first;
    checking       = 1'b0;
    expect_idle    = 1'b0;
    n_checks       = 0;
    n_clock_checks = 0;
    n_fail         = 0;
    n_rsp_bytes    = 0;
    cyc_prev       = 1'b0;
    cyc_run        = 0;
    tx_busy        = 1'b0;
    // Every input unknown through reset, but the reset itself.
    rst_n          = 1'b0;
    rx             = 1'bx;
    wb_dat_r       = 'x;
    wb_ack         = 1'bx;
    wb_err         = 1'bx;
    // Before the first clock edge every flop is still at its start value:
    // unknown, or the check below proves nothing.
    #(HALF / 2);
    start_known = !$isunknown(tx) || !$isunknown(wb_cyc);
    chk(!start_known, "the netlist does not start from unknown values");
    repeat (RESET_CLOCKS - 1) @(posedge clk);
    #(DRIVE_SKEW);
    checking    = 1'b1;
    expect_idle = 1'b1;
    @(posedge clk);
    #(DRIVE_SKEW);
    rst_n  = 1'b1;
    rx     = 1'b1;
    wb_ack = 1'b0;
    wb_err = 1'b0;
    repeat (IDLE_CLOCKS) @(posedge clk);
    expect_idle = 1'b0;

    // Ping and its response (the specification's example); the head's
    // start bit from stop sample + 6 (the CRC entry taken in stop sample +
    // 3, pushed in the next clock, on o_tx two clocks after the push).
    f = '{OP_PING, 8'hA3};
    send_q = f;
    send_frame(stop);
    r = '{8'h50, 8'h00, 8'h01, 8'h44, 8'h55, 8'h10, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'h72};
    exp_q = r;
    expect_response("ping", first);
    chk(first == stop + 6, $sformatf("ping: response from clock %0d, expected %0d", first, stop + 6
        ));
    expect_no_access("ping");

    // Write 0x1234_5678 to 0x0000_2004 (the specification's example), ACK
    // with no wait: CYC from stop sample + 5 for one clock.
    f = '{OP_WRITE, 8'h0F, 8'h00, 8'h04, 8'h20, 8'h00, 8'h00, 8'h78, 8'h56, 8'h34, 8'h12, 8'h1D};
    send_q = f;
    send_frame(stop);
    r = '{8'h57, 8'h00, 8'h00, 8'h46};
    exp_q = r;
    expect_response("write", first);
    expect_access(1'b1, 32'h0000_2004, 4'hF, 32'h1234_5678, 1, stop + 5, "write");
    expect_no_access("write");

    // Read two words from 0x0000_1000 (the specification's example), the
    // first after 3 wait clocks.
    plan(ANS_ACK, 3, 32'h4433_2211);
    plan(ANS_ACK, 0, 32'h8877_6655);
    f = '{OP_READ, 8'h0F, 8'h01, 8'h00, 8'h10, 8'h00, 8'h00, 8'hD5};
    send_q = f;
    send_frame(stop);
    r = '{8'h52, 8'h11, 8'h22, 8'h33, 8'h44, 8'h55, 8'h66, 8'h77, 8'h88, 8'h00, 8'h01, 8'h71};
    exp_q = r;
    expect_response("read", first);
    expect_access(1'b0, 32'h0000_1000, 4'hF, 'x, 4, stop + 5, "read word 0");
    expect_access(1'b0, 32'h0000_1004, 4'hF, 'x, 1, 0, "read word 1");
    expect_no_access("read");

    // A bad CRC: no access, BAD_CRC.
    f = '{OP_PING, 8'h00};
    send_q = f;
    send_frame(stop);
    r = '{HEAD_REJECT, ST_BAD_CRC, 8'h00, 8'h1A};
    exp_q = r;
    expect_response("bad CRC", first);
    expect_no_access("bad CRC");

    // A read with no answer: CYC high WB_TIMEOUT clocks, zero data, TIMEOUT
    // at word 0; SEL 0101 at a fixed address.
    plan(ANS_NONE, 0, 'x);
    f = '{OP_READ, 8'h15, 8'h00, 8'h00, 8'h30, 8'h00, 8'h00};
    frame_q = f;
    f.push_back(frame_crc());
    send_q = f;
    send_frame(stop);
    r = '{OP_READ, 8'h00, 8'h00, 8'h00, 8'h00, ST_TIMEOUT, 8'h00};
    frame_q = r;
    r.push_back(frame_crc());
    exp_q = r;
    expect_response("timeout", first);
    expect_access(1'b0, 32'h0000_3000, 4'h5, 'x, WB_TIMEOUT, stop + 5, "timeout");
    expect_no_access("timeout");

    // Reset in operation, while o_tx sends the ping's response: o_tx high
    // and CYC low from the clock after the reset edge, and nothing more on
    // o_tx; then a ping is answered in full.
    f = '{OP_PING, 8'hA3};
    send_q = f;
    send_frame(stop);
    wait (clock >= stop + 6 + 3 * CLK_DIV + H);
    #(DRIVE_SKEW);
    rst_n = 1'b0;
    repeat (2) @(posedge clk);
    #(DRIVE_SKEW);
    rst_n = 1'b1;
    @(negedge clk);
    chk(tx === 1'b1 && wb_cyc === 1'b0, $sformatf(
        "after reset in operation: o_tx %b o_wb_cyc %b", tx, wb_cyc));
    repeat (11 * CLK_DIV) @(posedge clk);
    chk(rx_q.size() == 0 && !tx_busy, "bytes on o_tx after the reset in operation");
    rx_q.delete();
    rx_start_q.delete();
    f = '{OP_PING, 8'hA3};
    send_q = f;
    send_frame(stop);
    r = '{8'h50, 8'h00, 8'h01, 8'h44, 8'h55, 8'h10, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'h72};
    exp_q = r;
    expect_response("ping after the reset", first);
    chk(first == stop + 6, $sformatf(
        "ping after the reset: response from clock %0d, expected %0d", first, stop + 6));
    expect_no_access("ping after the reset");

    checking = 1'b0;
    $display("checks: %0d clocks of outputs, %0d response bytes, %0d case checks", n_clock_checks,
             n_rsp_bytes, n_checks);
    if (n_clock_checks == 0 || n_rsp_bytes == 0 || n_checks == 0) fail("no checks ran");
    if (n_fail == 0) $display("TEST PASSED: gls_ud_reset, %0d checks", n_checks + n_clock_checks);
    else $display("TEST FAILED: gls_ud_reset, %0d error(s)", n_fail);
    $finish;
  end

endmodule
