// Top-level bench of ud_port: the UART line model on i_rx and o_tx, the
// Wishbone memory model with wait states, ERR and no answer, and the
// reference models of ud_top_pkg: the receiver model turns the pin samples
// into RX entries, the engine model predicts every access and response byte.
// Directed cases, the targets, error cases, resets and random rounds; +test=NAME.
module tb_ud_top
  import ud_line_pkg::*;
  import ud_top_pkg::*;
#(
    parameter int unsigned CLK_DIV    = 139,
    parameter int unsigned WR_WORDS   = 16,
    parameter int unsigned RX_DEPTH   = 80,
    parameter int unsigned TX_DEPTH   = 32,
    parameter int unsigned WB_TIMEOUT = 256,
    parameter int unsigned GAP_BITS   = 100
);
  localparam int unsigned HALF = 10;
  localparam int unsigned ERROR_STOP = 30;
  localparam int unsigned H = CLK_DIV / 2;
  localparam longint unsigned GAP_CLOCKS = longint'(GAP_BITS) * CLK_DIV;
  // A frame's line time, and the idle time after which the receiver has
  // made its gap entry and the port has answered everything.
  localparam longint unsigned FRAME_CLOCKS = 10 * CLK_DIV;
  localparam longint unsigned QUIET_CLOCKS = GAP_CLOCKS + 12 * CLK_DIV;

  // ---------------------------------------------------------------- clock, DUT
  logic clk;
  initial clk = 1'b0;
  always #(HALF) clk = ~clk;

  logic rst_n;

  ud_uart_if #(.CLK_DIV(CLK_DIV)) line (.i_clk(clk));
  ud_wb_mem_if mem (
      .i_clk  (clk),
      .i_rst_n(rst_n)
  );

  // A synthesized netlist has no parameters: its test defines UD_GATE_LEVEL.
`ifndef UD_GATE_LEVEL
  ud_port #(
      .CLK_DIV   (CLK_DIV),
      .WR_WORDS  (WR_WORDS),
      .RX_DEPTH  (RX_DEPTH),
      .TX_DEPTH  (TX_DEPTH),
      .WB_TIMEOUT(WB_TIMEOUT),
      .GAP_BITS  (GAP_BITS)
  ) dut (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_rx    (line.rx),
      .o_tx    (line.tx),
      .o_wb_cyc(mem.cyc),
      .o_wb_stb(mem.stb),
      .o_wb_we (mem.we),
      .o_wb_adr(mem.adr),
      .o_wb_sel(mem.sel),
      .o_wb_dat(mem.dat_w),
      .i_wb_dat(mem.dat_r),
      .i_wb_ack(mem.ack),
      .i_wb_err(mem.err)
  );
`else
  ud_port dut (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_rx    (line.rx),
      .o_tx    (line.tx),
      .o_wb_cyc(mem.cyc),
      .o_wb_stb(mem.stb),
      .o_wb_we (mem.we),
      .o_wb_adr(mem.adr),
      .o_wb_sel(mem.sel),
      .o_wb_dat(mem.dat_w),
      .i_wb_dat(mem.dat_r),
      .i_wb_ack(mem.ack),
      .i_wb_err(mem.err)
  );
`endif

  // ---------------------------------------------------------------- checking
  ud_rx_model rxm;
  ud_cmd_model cmd;
  int unsigned n_checks;
  int unsigned n_fail;
  string test_name;
  // Entries of the stream the engine gets, in order, after the test's loss
  // marking; bytes received on o_tx matched so far.
  int unsigned n_entries;
  int unsigned n_rsp_bytes;
  int unsigned n_rsp_bad;
  int unsigned n_responses;
  // Stream positions (counted from the start of the run) of entries the
  // test knows are lost to a full RX FIFO; the next entry kept carries ovr.
  int unsigned lost_from;
  int unsigned lost_to;
  bit carry_ovr;
  // Clock-by-clock checks of the pins.
  longint unsigned cyc_run;
  longint unsigned cyc_max;
  longint unsigned n_clock_checks;
  bit rst_prev;
  // The first byte of the last response compared: start clock, idle clocks
  // before it; check_due compares each start with the model's due clock.
  longint unsigned last_rsp_start;
  longint unsigned last_byte_start;
  longint unsigned prev_rsp_end;
  longint unsigned last_rsp_gap;
  bit last_rsp_first;
  bit check_due;
  // Compare the PC receiver's bytes (a skewed bit time) too.
  bit check_pc;
  int unsigned n_pc_bytes;

  function automatic void fail(string what);
    n_fail++;
    $error("%s", what);
    if (n_fail >= ERROR_STOP) begin
      $display("TEST FAILED: %s, stopped after %0d mismatches", test_name, n_fail);
      $finish;
    end
  endfunction

  function automatic void chk(bit ok, string what);
    n_checks++;
    if (!ok) fail(what);
  endfunction

  // Every clock, at the falling edge: the pins of this clock, then the
  // receiver model steps with the pin sample and reset of the next edge.
  always @(negedge clk) begin
    if (rxm != null) begin
      n_clock_checks++;
      if (!rst_prev) begin
        // The clock after a reset edge.
        if (line.tx !== 1'b1 || mem.cyc !== 1'b0 || mem.stb !== 1'b0) begin
          fail($sformatf(
               "clock %0d after a reset edge: o_tx=%b cyc=%b stb=%b",
               line.clk_count,
               line.tx,
               mem.cyc,
               mem.stb
               ));
        end
      end else begin
        if (mem.cyc !== mem.stb)
          fail($sformatf("clock %0d: cyc=%b stb=%b", line.clk_count, mem.cyc, mem.stb));
        if ($isunknown(line.tx)) fail($sformatf("clock %0d: o_tx unknown", line.clk_count));
      end
      if (mem.cyc === 1'b1) begin
        cyc_run++;
        if (cyc_run > cyc_max) cyc_max = cyc_run;
        if (cyc_run > WB_TIMEOUT)
          fail($sformatf("clock %0d: CYC high %0d clocks, over WB_TIMEOUT", line.clk_count, cyc_run
               ));
      end else begin
        cyc_run = 0;
      end
      rst_prev = rst_n;
      // The model's clock is the bench's: clock n at this falling edge.
      rxm.clk  = line.clk_count;
      rxm.step(rst_n, line.rx);
    end
  end

  // ---------------------------------------------------------------- helpers
  task automatic clocks(input longint unsigned n);
    repeat (n) @(posedge clk);
  endtask

  // Reset for n clocks, from 2 time units after an edge.
  task automatic do_reset(input int unsigned n);
    @(posedge clk);
    #2 rst_n = 1'b0;
    repeat (n) @(posedge clk);
    #2 rst_n = 1'b1;
  endtask

  function automatic send_byte_t nb(logic [7:0] data, int unsigned bit_milli = 0);
    send_byte_t b;
    b.data = data;
    b.kind = SEND_NORMAL;
    b.bit_milli = bit_milli;
    b.idle = 0;
    b.len = 0;
    b.pin_at = 0;
    return b;
  endfunction

  // A frame's bytes back to back at one bit time.
  function automatic void push_frame(ref send_byte_t q[$], input byte_q_t f,
                                     input int unsigned bit_milli = 0);
    foreach (f[i]) q.push_back(nb(f[i], bit_milli));
  endfunction

  // One process runs every send and every wait for quiet, so that their
  // bodies exist once: Verilator inlines a task at each of its calls.
  typedef enum int {
    SRV_SEND,
    SRV_QUIET,
    SRV_SETTLE
  } srv_op_e;
  mailbox #(srv_op_e) srv_op_mb = new();
  mailbox #(bit) srv_done_mb = new();
  send_byte_t srv_q[$];

  // The line idle, no access and o_tx idle for QUIET_CLOCKS in a row: the
  // receiver has made its gap entry and the port has answered everything.
  task automatic quiet_body();
    longint unsigned run = 0;
    while (run < QUIET_CLOCKS) begin
      @(posedge clk);
      if (line.rx === 1'b1 && mem.cyc === 1'b0 && line.tx === 1'b1 && !line.in_frame) run++;
      else run = 0;
    end
  endtask

  initial begin
    forever begin
      srv_op_e op;
      srv_op_mb.get(op);
      if (op == SRV_SEND) begin
        line.send_all(srv_q);
        line.send_done();
      end else begin
        quiet_body();
        if (op == SRV_SETTLE) model_run();
      end
      srv_done_mb.put(1'b1);
    end
  end

  task automatic serve(input srv_op_e op);
    bit done;
    srv_op_mb.put(op);
    srv_done_mb.get(done);
  endtask

  task automatic send_q(input send_byte_t q[$]);
    srv_q = q;
    serve(SRV_SEND);
  endtask

  task automatic send_frame(input byte_q_t f, input int unsigned bit_milli = 0);
    send_byte_t q[$];
    push_frame(q, f, bit_milli);
    send_q(q);
  endtask

  task automatic quiet();
    serve(SRV_QUIET);
  endtask

  // Feed the receiver model's entries to the engine model (with the test's
  // loss marking), then compare every response byte with o_tx.
  entry_t run_entries[$];

  // The receiver model's entries so far, with the test's loss marking, into
  // the engine model (none once a reset in operation has cut its run).
  function automatic void feed_entries();
    while (rxm.out_q.size() > 0) begin
      entry_t e = rxm.out_q.pop_front();
      run_entries.push_back(e);
      if (n_entries >= lost_from && n_entries <= lost_to) begin
        carry_ovr = 1'b1;
      end else begin
        if (carry_ovr) e.ovr = 1'b1;
        carry_ovr = 1'b0;
        if (!cmd.cut) cmd.feed(e);
      end
      n_entries++;
    end
  endfunction

  function automatic void model_run();
    cmd.acc_in = mem.log_q;
    mem.log_q.delete();
    run_entries.delete();
    feed_entries();
    chk(cmd.acc_in.size() == 0, $sformatf(
        "%0d Wishbone access(es) made that the model does not predict (first at %h, we=%b)",
        cmd.acc_in.size(),
        cmd.acc_in.size() > 0 ? cmd.acc_in[0].adr : 30'h0,
        cmd.acc_in.size() > 0 ? cmd.acc_in[0].we : 1'b0
        ));
    cmd.acc_in.delete();
    while (cmd.err_q.size() > 0) fail(cmd.err_q.pop_front());
    while (cmd.rsp_q.size() > 0) begin
      byte_q_t r = cmd.rsp_q.pop_front();
      longint unsigned due = cmd.rsp_due_q.pop_front();
      n_responses++;
      foreach (r[i]) begin
        recv_byte_t got;
        if (line.recv_q.size() == 0) begin
          fail($sformatf(
               "response %0d byte %0d (%h): nothing received on o_tx", n_responses, i, r[i]));
          break;
        end
        got = line.recv_q.pop_front();
        n_rsp_bytes++;
        if (got.data != r[i] || !got.stop_ok) n_rsp_bad++;
        chk(got.data == r[i] && got.stop_ok, $sformatf(
            "response %0d byte %0d: %h (stop %b), expected %h",
            n_responses,
            i,
            got.data,
            got.stop_ok,
            r[i]
            ));
        if (i > 0)
          chk(got.gap == 0, $sformatf(
              "response %0d byte %0d: %0d idle clocks before it inside a response",
              n_responses,
              i,
              got.gap
              ));
        if (check_pc) begin
          recv_byte_t pc;
          if (line.pc_q.size() == 0) begin
            fail($sformatf("response %0d byte %0d: the PC receiver got nothing", n_responses, i));
          end else begin
            pc = line.pc_q.pop_front();
            n_pc_bytes++;
            chk(pc.data == r[i] && pc.stop_ok, $sformatf(
                "response %0d byte %0d: the PC receiver (bit %0d/1000 clocks) got %h (stop %b), expected %h",
                n_responses,
                i,
                line.pc_milli,
                pc.data,
                pc.stop_ok,
                r[i]
                ));
          end
        end
        if (i == 0) last_rsp_start = got.start_clk;
        last_byte_start = got.start_clk;
        if (i == 0) last_rsp_gap = got.gap;
        if (i == 0) last_rsp_first = got.first;
      end
      // A response due while the one before is still on the line starts
      // right after its last stop bit.
      if (due != 0 && due < prev_rsp_end) due = prev_rsp_end;
      if (check_due && due != 0)
        chk(last_rsp_start == due, $sformatf(
            "response %0d: start bit in clock %0d, expected %0d", n_responses, last_rsp_start, due
            ));
      prev_rsp_end = last_byte_start + FRAME_CLOCKS;
    end
    chk(line.recv_q.size() == 0, $sformatf(
        "%0d byte(s) on o_tx that the model does not predict (first %h)",
        line.recv_q.size(),
        line.recv_q.size() > 0 ? line.recv_q[0].data : 8'h00
        ));
    line.recv_q.delete();
    if (check_pc)
      chk(line.pc_q.size() == 0 && line.pc_glitches == 0, $sformatf(
          "the PC receiver got %0d byte(s) too many and %0d glitch(es)",
          line.pc_q.size(),
          line.pc_glitches
          ));
    line.pc_q.delete();
    chk(line.bits_bad == 0, $sformatf(
        "%0d bit(s) on o_tx not %0d clocks long (shortest %0d, longest %0d)",
        line.bits_bad,
        CLK_DIV,
        line.bit_min,
        line.bit_max
        ));
  endfunction

  // Wait until everything is answered and compare.
  task automatic settle();
    serve(SRV_SETTLE);
  endtask

  // Run frames one at a time, each answered before the next.
  task automatic one(input byte_q_t f, input int unsigned bit_milli = 0);
    send_frame(f, bit_milli);
    settle();
  endtask

  function automatic logic [31:0] rand_addr();
    return {$urandom} & 32'hFFFF_FFFC;
  endfunction

  function automatic logic [3:0] rand_sel();
    logic [3:0] s = 4'($urandom);
    return (s == 0) ? 4'hF : s;
  endfunction

  task automatic set_waits(input int unsigned max_wait, input int unsigned err_pct = 0,
                           input int unsigned none_pct = 0);
    mem.max_wait = max_wait;
    mem.err_pct  = err_pct;
    mem.none_pct = none_pct;
  endtask

  function automatic void plan(answer_e kind, int unsigned waits);
    mem.plan_q.push_back('{kind, waits});
  endfunction

  // Every response's start bit clock against the model's due clock, and the
  // first access's first CYC clock three clocks after the CRC entry, while
  // frames are sent one at a time.
  function automatic void check_run_latency();
    while (cmd.run_crc_q.size() > 0 && cmd.run_cyc_q.size() > 0) begin
      longint unsigned crc_clk = cmd.run_crc_q.pop_front();
      longint unsigned cyc_clk = cmd.run_cyc_q.pop_front();
      chk(cyc_clk == crc_clk + 3, $sformatf(
          "run: first CYC clock %0d, expected %0d (CRC entry in clock %0d)",
          cyc_clk,
          crc_clk + 3,
          crc_clk
          ));
    end
    cmd.run_crc_q.delete();
    cmd.run_cyc_q.delete();
  endfunction

  // ---------------------------------------------------------------- cases
  function automatic logic [31:0] rand_word();
    return $urandom;
  endfunction

  function automatic void rand_words(ref logic [31:0] q[$], input int unsigned n);
    q.delete();
    for (int i = 0; i < int'(n); i++) q.push_back($urandom);
  endfunction

  // Ping, single words and bursts at every SEL kind, fixed addresses and the
  // 2^32 wrap, one frame at a time, with the latencies of the specification.
  task automatic t_basic();
    logic [31:0] w[$];
    logic [3:0] sels[6] = '{4'hF, 4'h1, 4'h8, 4'h5, 4'hA, 4'h6};
    check_due = 1'b1;
    set_waits(3);
    one(ping_frame());
    one(write_frame(4'hF, 1'b0, 32'h0000_1000, '{32'h1234_5678}));
    one(read_frame(4'hF, 1'b0, 1, 32'h0000_1000));
    rand_words(w, WR_WORDS);
    one(write_frame(4'hF, 1'b0, 32'h0004_0000, w));
    one(read_frame(4'hF, 1'b0, WR_WORDS, 32'h0004_0000));
    foreach (sels[k]) begin
      logic [31:0] a = rand_addr();
      rand_words(w, 1 + (k % WR_WORDS));
      one(write_frame(sels[k], 1'b0, a, w));
      one(read_frame(sels[k], 1'b0, 2, a));
    end
    // A FIFO register: every access at one address.
    rand_words(w, WR_WORDS);
    one(write_frame(4'hF, 1'b1, 32'h0000_2010, w));
    one(read_frame(4'hF, 1'b1, 5, 32'h0000_2010));
    // The address wraps at 2^32.
    rand_words(w, (WR_WORDS < 4) ? WR_WORDS : 4);
    one(write_frame(4'hF, 1'b0, 32'hFFFF_FFF8, w));
    one(read_frame(4'hF, 1'b0, 4, 32'hFFFF_FFF8));
    // Zero wait states and the longest answered wait.
    set_waits(0);
    one(read_frame(4'hF, 1'b0, 3, 32'h0000_3000));
    plan(ANS_ACK, WB_TIMEOUT - 1);
    plan(ANS_ACK, WB_TIMEOUT - 1);
    one(write_frame(4'hF, 1'b0, 32'h0000_3000, '{32'hCAFE_F00D}));
    one(read_frame(4'hF, 1'b0, 1, 32'h0000_3000));
    check_run_latency();
    check_due = 1'b0;
  endtask

  // Frames the engine must reject, abort or drain, and Wishbone ERR and
  // timeouts, each answered before the next; nothing reaches Wishbone
  // from a rejected frame (the model predicts no access for it).
  task automatic t_errors();
    byte_q_t f;
    byte_q_t g;
    send_byte_t q[$];
    logic [31:0] w[$];
    check_due = 1'b1;
    set_waits(2);
    rand_words(w, WR_WORDS);
    // Bad CRC: on a read, and on a write whose data was hit on the line.
    f = read_frame(4'hF, 1'b0, 4, 32'h0000_0100);
    f[7] ^= 8'h01;
    one(f);
    f = write_frame(4'hF, 1'b0, 32'h0000_0200, w);
    f[9] ^= 8'h10;
    one(f);
    // Bad commands: unknown opcode (drained up to the gap, a whole read
    // frame behind it), reserved flag bits, SEL 0, an unaligned address,
    // and a write longer than the write buffer (its length taken from the
    // header: the ping right behind it is answered).
    f = {8'h41};
    g = read_frame(4'hF, 1'b0, 1, 32'h0000_0300);
    foreach (g[i]) f.push_back(g[i]);
    one(f);
    f = with_crc(frame_hdr(OP_READ, 8'h2F, 1, 32'h0000_0300));
    one(f);
    f = frame_hdr(OP_WRITE, 8'h8F, 1, 32'h0000_0300);
    for (int i = 0; i < 4; i++) f.push_back(8'(i + 1));
    one(with_crc(f));
    one(read_frame(4'h0, 1'b0, 1, 32'h0000_0300));
    one(read_frame(4'hF, 1'b0, 1, 32'h0000_0302));
    one(write_frame(4'h0, 1'b0, 32'h0000_0300, '{32'h1}));
    rand_words(w, WR_WORDS + 1);
    f = write_frame(4'hF, 1'b0, 32'h0000_0400, w);
    g = ping_frame();
    foreach (g[i]) f.push_back(g[i]);
    one(f);
    // Framing errors: the opcode, a header byte, a data byte, the CRC byte.
    for (int at = 0; at < 4; at++) begin
      rand_words(w, 2 < WR_WORDS ? 2 : WR_WORDS);
      f = write_frame(4'hF, 1'b0, 32'h0000_0500, w);
      q.delete();
      push_frame(q, f);
      q[(at==0)?0 : ((at==1)?3 : ((at==2)?8 : q.size()-1))].kind = SEND_FRAMING;
      send_q(q);
      settle();
    end
    // Breaks: alone, in a header, in write data, and while draining.
    for (int at = 0; at < 4; at++) begin
      send_byte_t brk = nb(8'h00);
      brk.kind = SEND_BREAK;
      brk.len = 11 * CLK_DIV + ((at == 3) ? 5 * CLK_DIV : 2);
      f = (at == 3) ? '{8'h99, 8'h52, 8'h0F} : write_frame(4'hF, 1'b0, 32'h0000_0600, '{32'h5});
      q.delete();
      if (at != 0) push_frame(q, f[0:((at==2)?8 : 2)]);
      q.push_back(brk);
      send_q(q);
      settle();
    end
    // Gaps inside a frame: in the header, in write data, before the CRC.
    for (int at = 0; at < 3; at++) begin
      f = write_frame(4'hF, 1'b0, 32'h0000_0700, '{32'h7});
      q.delete();
      push_frame(q, f);
      q[(at==0)?3 : ((at==1)?9 : 11)].idle = GAP_CLOCKS + 3 * CLK_DIV;
      send_q(q);
      settle();
    end
    // A glitch between two bytes of a frame is no byte: the frame goes on.
    begin
      send_byte_t gl = nb(8'h00);
      gl.kind = SEND_GLITCH;
      gl.len = H - 2;
      f = read_frame(4'hF, 1'b0, 2, 32'h0000_0800);
      q.delete();
      push_frame(q, f);
      q.insert(4, gl);
      q[5].idle = CLK_DIV;
      q.insert(0, gl);
      q[1].idle = 2 * CLK_DIV;
      send_q(q);
      settle();
    end
    // Wishbone ERR and timeouts: a read stopped at word 0 and at a middle
    // word, a write stopped at its last word, ACK and ERR together, no
    // answer on a read and on a write, and ERR on a fixed-address write.
    set_waits(1);
    plan(ANS_ERR, 0);
    one(read_frame(4'hF, 1'b0, 3, 32'h0000_0900));
    plan(ANS_ACK, 1);
    plan(ANS_ERR, 3);
    one(read_frame(4'hF, 1'b0, 4, 32'h0000_0900));
    rand_words(w, WR_WORDS);
    for (int i = 0; i + 1 < int'(WR_WORDS); i++) plan(ANS_ACK, 0);
    plan(ANS_ERR, 2);
    one(write_frame(4'hF, 1'b0, 32'h0000_0A00, w));
    plan(ANS_BOTH, 1);
    one(read_frame(4'hF, 1'b0, 2, 32'h0000_0B00));
    plan(ANS_ACK, 0);
    plan(ANS_NONE, 0);
    one(read_frame(4'hF, 1'b0, 3, 32'h0000_0C00));
    plan(ANS_ACK, WB_TIMEOUT);
    one(write_frame(4'hF, 1'b0, 32'h0000_0C00, '{32'h12}));
    plan(ANS_ERR, WB_TIMEOUT - 1);
    one(write_frame(4'h3, 1'b1, 32'h0000_0D00, w));
    check_due = 1'b0;
  endtask

  // The targets' bursts: a 256-word read and a WR_WORDS write, frames back
  // to back, with wait states up to the timeout (the first accesses at
  // WB_TIMEOUT - 1, the rest random below it).
  task automatic t_burst();
    logic [31:0] w[$];
    send_byte_t q[$];
    int unsigned bytes_before = n_rsp_bytes;
    int unsigned resp_before = n_responses;
    int unsigned bad_before = n_rsp_bad;
    longint unsigned second_gap;
    set_waits(WB_TIMEOUT - 1);
    for (int i = 0; i < 8; i++) plan(ANS_ACK, WB_TIMEOUT - 1);
    rand_words(w, WR_WORDS);
    push_frame(q, read_frame(4'hF, 1'b0, 256, 32'h1000_0000));
    push_frame(q, write_frame(4'hF, 1'b0, 32'h2000_0000, w));
    send_q(q);
    settle();
    second_gap = last_rsp_gap;
    chk(n_responses == resp_before + 2 && second_gap == 0, $sformatf(
        "burst: %0d responses, the second %0d idle clocks after the first (expected back to back)",
        n_responses - resp_before,
        second_gap
        ));
    chk(n_rsp_bytes - bytes_before == 1028 + 4, $sformatf(
        "burst: %0d response bytes, expected %0d", n_rsp_bytes - bytes_before, 1028 + 4));
    $display(
        "TARGET ud_burst_d%0d_w%0d: 256-word read and %0d-word write back to back, waits up to %0d: %0d of %0d response bytes right, %0d idle clocks between the responses and 0 inside them (target no byte lost, responses back to back, waits up to %0d)",
        CLK_DIV, WR_WORDS, WR_WORDS, mem.most_waits,
        n_rsp_bytes - bytes_before - (n_rsp_bad - bad_before), 1028 + 4, second_gap,
        WB_TIMEOUT - 1);
  endtask

  // Bit times 3 % short and 3 % long: a write burst into the port and a read
  // burst out of it (the PC receiver at the same bit time), frames back to
  // back in both directions.
  task automatic t_skew();
    logic [31:0] w[$];
    int unsigned millis[2] = '{CLK_DIV * 970, CLK_DIV * 1030};
    set_waits(4);
    foreach (millis[m]) begin
      send_byte_t q[$];
      int unsigned fails_before = n_fail;
      int unsigned bytes_before = n_rsp_bytes;
      int unsigned pc_before = n_pc_bytes;
      int unsigned sent_before = line.sent_count;
      rand_words(w, WR_WORDS);
      line.pc_milli = millis[m];
      check_pc = 1'b1;
      push_frame(q, write_frame(4'hF, 1'b0, 32'h0000_4000 + 32'(m * 256), w), millis[m]);
      push_frame(q, read_frame(4'hF, 1'b0, WR_WORDS, 32'h0000_4000 + 32'(m * 256)), millis[m]);
      push_frame(q, read_frame(4'hF, 1'b0, 32, 32'h0000_4000), millis[m]);
      send_q(q);
      settle();
      check_pc = 1'b0;
      line.pc_milli = 0;
      $display(
          "TARGET ud_skew_%0d_d%0d_w%0d: bit time %0d.%03d clocks: %0d bytes sent back to back, %0d response bytes on o_tx and %0d at the PC receiver, %0d errors (target 0 errors at %0d x 0.97 and x 1.03)",
          (m == 0) ? 97 : 103, CLK_DIV, WR_WORDS, millis[m] / 1000, millis[m] % 1000,
          line.sent_count - sent_before, n_rsp_bytes - bytes_before, n_pc_bytes - pc_before,
          n_fail - fails_before, CLK_DIV);
    end
  endtask

  // The sample clock: every bit right only at pin sample s + b D + H, wrong
  // at every other clock of the bit, then the same one clock early and late.
  task automatic t_pin();
    int unsigned at[3] = '{H, H - 1, H + 1};
    int unsigned right[3];
    int unsigned total = 0;
    set_waits(0);
    foreach (at[k]) begin
      send_byte_t q[$];
      byte_q_t f = read_frame(4'hF, 1'b0, 2, 32'h0000_5000);
      byte_q_t p = ping_frame();
      foreach (p[i]) f.push_back(p[i]);
      push_frame(q, f);
      foreach (q[i]) begin
        q[i].kind   = SEND_PIN;
        q[i].pin_at = at[k];
      end
      total = q.size();
      send_q(q);
      settle();
      // Bytes the receiver model took right, in order.
      right[k] = 0;
      foreach (run_entries[i]) begin
        if (right[k] < f.size() && run_entries[i].kind == E_BYTE && run_entries[i].data == f[right[k]])
          right[k]++;
      end
    end
    chk(right[0] == total && right[1] == 0 && right[2] == 0, $sformatf(
        "sample clock: %0d, %0d, %0d of %0d bytes right at H, H-1, H+1",
        right[0],
        right[1],
        right[2],
        total
        ));
    $display(
        "TARGET ud_sample_clock_d%0d_w%0d: bits right only at pin sample s + %0d b + %0d: %0d of %0d bytes received and answered; one clock early: %0d right, one clock late: %0d right (target all at s + %0d b + %0d, none one clock early or late)",
        CLK_DIV, WR_WORDS, CLK_DIV, H, right[0], total, right[1], right[2], CLK_DIV, H);
  endtask

  // Reset in a header, in write data (mid-byte), during an access (CYC
  // high) of a write burst, and during a response while o_tx sends. What was
  // received, answered or accessed before the reset is dropped from the
  // models; the rest of a frame sent on after the reset is a new stream.
  mem_access_t pre_log[$];

  task automatic flush_after_reset();
    clocks(2);
    line.check_en = 1'b1;
    rxm.out_q.delete();
    cmd.reset();
    line.recv_q.delete();
    mem.plan_q.delete();
    pre_log = mem.log_q;
    mem.log_q.delete();
  endtask

  task automatic t_reset();
    logic [31:0] w[$];
    byte_q_t f;
    send_byte_t q[$];
    int unsigned cut = (WR_WORDS >= 3) ? 3 : WR_WORDS;
    set_waits(0);
    for (int at = 0; at < 4; at++) begin
      if (at == 2 && WB_TIMEOUT < 8) continue;
      rand_words(w, WR_WORDS);
      f = (at == 3) ? read_frame(4'hF, 1'b0, 8, 32'h0000_6000) :
          write_frame(4'hF, 1'b0, 32'h0000_6000 + 32'(at * 128), w);
      q.delete();
      push_frame(q, f);
      if (at == 2) for (int i = 0; i < int'(WR_WORDS); i++) plan(ANS_ACK, WB_TIMEOUT - 1);
      fork
        send_q(q);
        begin
          case (at)
            0: clocks(FRAME_CLOCKS * 3 + 7);
            1: clocks(FRAME_CLOCKS * 9 + CLK_DIV * 4 + 3);
            2: begin
              // Into the access of word 2 (or the only one).
              for (int seen = 0; seen < int'(cut); seen++) @(posedge mem.cyc);
              clocks(2);
            end
            default: begin
              // Into the third byte of the response.
              @(negedge line.tx);
              clocks(FRAME_CLOCKS * 2 + CLK_DIV * 3 + 1);
            end
          endcase
          line.check_en = 1'b0;
          do_reset(2);
          flush_after_reset();
        end
      join
      // The accesses up to the reset: writes in burst order, each word as
      // sent, the one in flight cut without an answer.
      chk((at == 2) == (pre_log.size() > 0) || at == 3, $sformatf(
          "reset case %0d: %0d access(es) before the reset", at, pre_log.size()));
      if (at == 2) begin
        chk(pre_log.size() == cut, $sformatf(
            "reset case 2: %0d accesses before the reset, expected %0d", pre_log.size(), cut));
        foreach (pre_log[i]) begin
          chk(
              pre_log[i].we && pre_log[i].adr == 30'((32'h0000_6100 + 32'(4 * i)) >> 2) &&
                  pre_log[i].dat_w == w[i] &&
                  (pre_log[i].result == ANS_ACK) == (i + 1 < pre_log.size()),
              $sformatf(
              "reset case 2: access %0d we=%b adr=%h dat=%h result %0d",
              i,
              pre_log[i].we,
              pre_log[i].adr,
              pre_log[i].dat_w,
              pre_log[i].result
              ));
        end
      end
      settle();
      one(ping_frame());
    end
  endtask

  // The RX FIFO overflows: a 256-word read, then back to back more pings
  // than the FIFO holds. The engine takes nothing while it answers the read,
  // so the first RX_DEPTH entries after the read's CRC byte are kept and the
  // rest (and the gap after them) lost; the next frame carries the overrun.
  task automatic t_overrun();
    send_byte_t q[$];
    int unsigned pings = RX_DEPTH / 2 + 5;
    int unsigned start;
    set_waits(0);
    settle();
    start = n_entries + 8;
    push_frame(q, read_frame(4'hF, 1'b0, 256, 32'h0000_7000));
    for (int i = 0; i < int'(pings); i++) push_frame(q, ping_frame());
    send_q(q);
    lost_from = start + RX_DEPTH;
    lost_to   = start + 2 * pings;
    settle();
    one(ping_frame());
    one(ping_frame());
    lost_from = '1;
    lost_to   = 0;
    chk(cmd.n_status[ST_OVERRUN] == 1, $sformatf(
        "overrun: %0d OVERRUN responses, expected 1", cmd.n_status[ST_OVERRUN]));
  endtask

  // The gap bound: the next start edge GAP_BITS D + H + 1 - D idle clocks
  // after a back-to-back frame's end makes a gap, one clock less none.
  task automatic t_gap();
    for (int k = 0; k < 2; k++) begin
      send_byte_t q[$];
      bit has_gap = 1'b0;
      push_frame(q, write_frame(4'hF, 1'b0, 32'h0000_8000, '{32'h8}));
      q[5].idle = GAP_CLOCKS + H + 1 - CLK_DIV - k;
      send_q(q);
      settle();
      for (int i = 0; i < run_entries.size() - 1; i++)
      if (run_entries[i].kind == E_GAP) has_gap = 1;
      chk(has_gap == (k == 0), $sformatf(
          "gap bound: idle %0d clocks, the receiver model %s a gap",
          q[5].idle,
          has_gap ? "makes" : "makes no"
          ));
    end
  endtask

  // One random round: two frames back to back at a random bit time within
  // 2 %, random commands, SEL, addresses, counts, faults and answers. span
  // is the round's line time and that of its responses, in clocks (for a
  // read of N words 4 N + 4 response bytes).
  task automatic random_round(ref send_byte_t q[$], output longint unsigned span);
    int unsigned rsp_bytes = 0;
    int unsigned milli = CLK_DIV * (980 + $urandom_range(40));
    set_waits($urandom_range(3) == 0 ? WB_TIMEOUT + 2 : $urandom_range(8), $urandom_range(10),
              $urandom_range(4));
    for (int k = 0; k < 2; k++) begin
      byte_q_t f;
      logic [31:0] w[$];
      int unsigned kind = $urandom_range(9);
      int unsigned fault = $urandom_range(11);
      logic [31:0] a = rand_addr();
      bit fixed = $urandom_range(5) == 0;
      case (kind)
        0: f = ping_frame();
        1, 2, 3, 4:
        f = read_frame(
            rand_sel(),
            fixed,
            ($urandom_range(
                7
            ) == 0) ? $urandom_range(
                1, 256
            ) : $urandom_range(
                1, 8
            ),
            a
        );
        default: begin
          rand_words(w, $urandom_range(1, WR_WORDS));
          f = write_frame(rand_sel(), fixed, a, w);
        end
      endcase
      // Its response, as sent unhurt: ping 12 bytes, read 4 N + 4, write 4.
      rsp_bytes += (kind == 0) ? 12 : ((kind <= 4) ? 4 * (int'(f[2]) + 1) + 4 : 4);
      case (fault)
        0: f[f.size()-1] ^= 8'(1 << $urandom_range(7));
        1: f[0] = 8'h00;
        2: if (f.size() > 2) f[1] ^= 8'h20;
        default: ;
      endcase
      push_frame(q, f, milli);
      if (fault == 3) q[$urandom_range(q.size()-1)].kind = SEND_FRAMING;
      if (fault == 4) begin
        send_byte_t brk = nb(8'h00);
        brk.kind = SEND_BREAK;
        brk.len  = 11 * CLK_DIV + $urandom_range(3 * CLK_DIV);
        q.insert($urandom_range(q.size() - 1), brk);
      end
      if (fault == 5) begin
        send_byte_t gl = nb(8'h00);
        gl.kind = SEND_GLITCH;
        gl.len  = $urandom_range(1, H - 2);
        q.insert($urandom_range(q.size() - 1), gl);
      end
    end
    span = FRAME_CLOCKS * longint'(q.size() + rsp_bytes);
  endtask

  // Random rounds: two frames back to back at a random bit time within 2 %,
  // random commands, SEL, addresses, counts, faults and answers.
  task automatic t_random();
    int unsigned rounds = 40;
    void'($value$plusargs("rounds=%d", rounds));
    for (int r = 0; r < int'(rounds); r++) begin
      send_byte_t q[$];
      longint unsigned span;
      random_round(q, span);
      send_q(q);
      settle();
    end
  endtask

  // Reset in operation: the entries, accesses and response bytes up to the
  // reset edge are checked as a prefix of what the engine model predicts
  // for that stream (the port may have run only part of it: an access in
  // flight at the reset edge has its request compared and is cut, a
  // response may be cut short), then the engine model is reset with the
  // port; the receiver model takes the reset clock by clock in its step.
  int unsigned n_op_resets;
  int unsigned n_pre_bytes;
  int unsigned n_pre_access;

  function automatic void check_before_reset(longint unsigned cut_clk);
    byte_q_t exp;
    int unsigned n_acc = mem.log_q.size();
    cmd.prefix  = 1'b1;
    cmd.cut     = 1'b0;
    cmd.cut_clk = cut_clk;
    cmd.acc_in  = mem.log_q;
    mem.log_q.delete();
    feed_entries();
    chk(cmd.acc_in.size() == 0, $sformatf(
        "reset in operation at clock %0d: %0d of %0d access(es) before it that the model does not predict (first at %h, we=%b)",
        cut_clk,
        cmd.acc_in.size(),
        n_acc,
        cmd.acc_in.size() > 0 ? cmd.acc_in[0].adr : 30'h0,
        cmd.acc_in.size() > 0 ? cmd.acc_in[0].we : 1'b0
        ));
    n_pre_access += n_acc - cmd.acc_in.size();
    cmd.acc_in.delete();
    while (cmd.err_q.size() > 0) fail(cmd.err_q.pop_front());
    while (cmd.rsp_q.size() > 0) begin
      byte_q_t r = cmd.rsp_q.pop_front();
      foreach (r[i]) exp.push_back(r[i]);
    end
    cmd.rsp_due_q.delete();
    cmd.run_crc_q.delete();
    cmd.run_cyc_q.delete();
    chk(line.recv_q.size() <= exp.size(), $sformatf(
        "reset in operation at clock %0d: %0d byte(s) on o_tx before it, the model predicts %0d",
        cut_clk,
        line.recv_q.size(),
        exp.size()
        ));
    foreach (line.recv_q[i]) begin
      if (i < exp.size()) begin
        n_pre_bytes++;
        chk(line.recv_q[i].data == exp[i] && line.recv_q[i].stop_ok, $sformatf(
            "reset in operation at clock %0d: byte %0d on o_tx before it %h (stop %b), expected %h",
            cut_clk,
            i,
            line.recv_q[i].data,
            line.recv_q[i].stop_ok,
            exp[i]
            ));
      end
    end
    line.recv_q.delete();
    cmd.prefix = 1'b0;
    cmd.cut = 1'b0;
    cmd.reset();
  endfunction

  // A reset of n clocks from the next clock on, in step with the models.
  task automatic reset_in_operation(input int unsigned n);
    @(posedge clk);
    #2 rst_n = 1'b0;
    // A byte being received from o_tx is cut short by the reset.
    line.check_en = 1'b0;
    // The reset edge; mem.clk_count has counted it.
    @(posedge clk);
    #1 check_before_reset(mem.clk_count - 1);
    n_op_resets++;
    repeat (n - 1) @(posedge clk);
    #1 rst_n = 1'b1;
    clocks(2);
    line.check_en = 1'b1;
    line.recv_q.delete();
  endtask

  // Random rounds as t_random, and in two rounds of three a reset of 1 to 3
  // clocks at a random clock of the round's line and response time: in a
  // frame, an access, a response or the idle time after it. The bytes of
  // the round sent on after the reset are a new stream for the models.
  task automatic t_random_rst();
    int unsigned rounds = 40;
    void'($value$plusargs("rounds=%d", rounds));
    n_op_resets  = 0;
    n_pre_bytes  = 0;
    n_pre_access = 0;
    for (int r = 0; r < int'(rounds); r++) begin
      send_byte_t q[$];
      longint unsigned span;
      random_round(q, span);
      if ($urandom_range(2) != 0) begin
        int unsigned at = $urandom_range(1, 32'(span));
        int unsigned len = $urandom_range(1, 3);
        fork
          send_q(q);
          begin
            clocks(at);
            reset_in_operation(len);
          end
        join
      end else begin
        send_q(q);
      end
      settle();
    end
    chk(n_op_resets > 0, "random rounds with resets: no reset made");
    $display(
        "random rounds with resets: %0d resets in operation, %0d response bytes and %0d accesses before them checked",
        n_op_resets, n_pre_bytes, n_pre_access);
  endtask

  // The largest divisor, where a frame is 655,350 clocks: one short frame, a
  // one-word write whose access waits WB_TIMEOUT - 1 clocks, and its
  // response (16 frames on the line in all).
  task automatic t_short();
    send_byte_t q[$];
    int unsigned bytes_before = n_rsp_bytes;
    int unsigned bad_before = n_rsp_bad;
    plan(ANS_ACK, WB_TIMEOUT - 1);
    push_frame(q, write_frame(4'hF, 1'b0, 32'h0000_9000, '{32'hA5A5_5A5A}));
    send_q(q);
    settle();
    chk(n_rsp_bytes - bytes_before == 4 && mem.most_waits == WB_TIMEOUT - 1, $sformatf(
        "largest divisor: %0d response bytes, most waits %0d",
        n_rsp_bytes - bytes_before,
        mem.most_waits
        ));
    $display(
        "TARGET ud_burst_d%0d_w%0d: one-word write, its access waiting %0d clocks: %0d of %0d response bytes right, 0 idle clocks inside the response (target no byte lost, responses back to back, waits up to %0d)",
        CLK_DIV, WR_WORDS, mem.most_waits, n_rsp_bytes - bytes_before - (n_rsp_bad - bad_before),
        4, WB_TIMEOUT - 1);
  endtask

  // Every directed case in one run, in this order.
  localparam string DIRECTED[7] = '{"basic", "errors", "pin", "gap", "reset", "skew", "burst"};

  task automatic run_case(input string name);
    string run_list[$];
    if (name == "directed") foreach (DIRECTED[k]) run_list.push_back(DIRECTED[k]);
    else run_list.push_back(name);
    foreach (run_list[k]) begin
      case (run_list[k])
        "basic": t_basic();
        "errors": t_errors();
        "burst": t_burst();
        "skew": t_skew();
        "pin": t_pin();
        "reset": t_reset();
        "overrun": t_overrun();
        "gap": t_gap();
        "random": t_random();
        "random_rst": t_random_rst();
        "short": t_short();
        default: fail($sformatf("unknown test %s", run_list[k]));
      endcase
      // Every case ends settled but may leave a gap entry to come.
      if (name != "short") settle();
    end
    if (name == "burst" || name == "directed" || name == "short") begin
      $display(
          "TARGET ud_tx_bit_d%0d_w%0d: %0d bits on o_tx measured, shortest %0d, longest %0d clocks (target every bit %0d)",
          CLK_DIV, WR_WORDS, line.bits_checked, line.bit_min, line.bit_max, CLK_DIV);
      chk(line.bits_checked > 0 && line.bit_min == CLK_DIV && line.bit_max == CLK_DIV,
          "bits on o_tx not all CLK_DIV clocks");
    end
  endtask

  // ---------------------------------------------------------------- run
  initial begin
    longint unsigned limit = 400_000_000;
    void'($value$plusargs("max_clocks=%d", limit));
    repeat (limit) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d clocks", limit);
  end

  initial begin
    int unsigned seed = 1;
    n_checks = 0;
    n_fail = 0;
    n_entries = 0;
    n_rsp_bytes = 0;
    n_rsp_bad = 0;
    n_responses = 0;
    lost_from = '1;
    lost_to = 0;
    carry_ovr = 1'b0;
    cyc_run = 0;
    cyc_max = 0;
    n_clock_checks = 0;
    rst_prev = 1'b0;
    check_due = 1'b0;
    check_pc = 1'b0;
    n_pc_bytes = 0;
    last_byte_start = 0;
    prev_rsp_end = 0;
    test_name = "basic";
    void'($value$plusargs("test=%s", test_name));
    if ($value$plusargs("seed=%d", seed)) process::self().srandom(seed);
    rst_n = 1'b0;
    rxm   = new(CLK_DIV, GAP_BITS);
    cmd   = new(WR_WORDS, WB_TIMEOUT);
    repeat (4) @(posedge clk);
    // What the memory saw before the first reset is random initial state.
    mem.log_q.delete();
    #2 rst_n = 1'b1;
    line.check_en = 1'b1;
    clocks(3);
    run_case(test_name);
    settle();
    chk(mem.n_protocol == 0, $sformatf("%0d Wishbone protocol problem(s)", mem.n_protocol));
    chk(line.tx_x_clocks == 0, $sformatf("o_tx unknown in %0d clock(s)", line.tx_x_clocks));
    $display(
        "coverage: %0d frames, %0d accesses, %0d responses (%0d bytes); statuses OK %0d WB_ERR %0d TIMEOUT %0d BAD_CRC %0d BAD_CMD %0d FRAMING %0d OVERRUN %0d BREAK %0d GAP %0d; glitches %0d; most wait states %0d, longest CYC %0d",
        cmd.n_frames, cmd.n_access, n_responses, n_rsp_bytes, cmd.n_status[0], cmd.n_status[1],
        cmd.n_status[2], cmd.n_status[3], cmd.n_status[4], cmd.n_status[5], cmd.n_status[6],
        cmd.n_status[7], cmd.n_status[8], rxm.n_glitch, mem.most_waits, cyc_max);
    $display("checks: %0d compares, %0d clocks checked, %0d bits on o_tx measured", n_checks,
             n_clock_checks, line.bits_checked);
    if (n_responses == 0 || n_checks == 0) fail("no checks ran");
    if (n_fail == 0) $display("TEST PASSED: %s, %0d checks", test_name, n_checks + n_clock_checks);
    else $display("TEST FAILED: %s, %0d mismatch(es)", test_name, n_fail);
    $finish;
  end

endmodule
