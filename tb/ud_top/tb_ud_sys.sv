// System test of ud_port with ribbon_trace: a PC on the UART line reads and
// writes ribbon_trace's registers through the port (a bench decoder maps
// ribbon_trace at byte addresses 0x000-0xFFF and answers ERR elsewhere),
// arms a capture of host-bus cycles from the host model of tb/common, and
// reads the buffer back over the UART; every record must match the records
// predicted from the host's cycles and doc/spec.rst.
module tb_ud_sys
  import ud_line_pkg::*;
  import ud_top_pkg::*;
  import hbus_host_pkg::*;
#(
    parameter int unsigned CLK_DIV = 139
);
  localparam int unsigned HALF = 10;
  localparam int unsigned ERROR_STOP = 20;
  localparam int unsigned RT_DATA_W = 16;
  localparam int unsigned RT_ADDR_W = 4;
  localparam int unsigned RT_DEPTH = 64;
  localparam int unsigned RT_LANES = RT_DATA_W / 8;
  localparam int unsigned N_CYCLES = 40;
  localparam int unsigned TRIG_NTH = 5;
  localparam int unsigned PRE = 8;
  // ribbon_trace's registers and fields (doc/spec.rst, Registers).
  localparam logic [31:0] RT_ID = 32'h0000_0000;
  localparam logic [31:0] RT_CTRL = 32'h0000_0010;
  localparam logic [31:0] RT_STATUS = 32'h0000_0014;
  localparam logic [31:0] RT_TRIG_CTRL = 32'h0000_0020;
  localparam logic [31:0] RT_PRE_DEPTH = 32'h0000_0038;
  localparam logic [31:0] RT_STAT_CYCLES = 32'h0000_0060;
  localparam logic [31:0] RT_WINDOW = 32'h0000_0800;
  localparam logic [31:0] RT_ID_VALUE = 32'h5254_0200;
  localparam logic [2:0] RT_S_STOPPED = 3'd4;
  localparam logic [2:0] RT_K_READ = 3'd0;
  localparam logic [2:0] RT_K_WRITE = 3'd1;
  // SRC_CYCLE, KIND_WRITE, COUNT N.
  localparam logic [31:0] TRIG_WRITES = 32'h0000_0021 | (32'(TRIG_NTH) << 8);

  logic clk;
  initial clk = 1'b0;
  always #(HALF) clk = ~clk;
  logic rst_n;

  // ---------------------------------------------------------------- host bus
  logic [RT_DATA_W-1:0] bus_data;
  hbus_host_if #(
      .ADDR_W(RT_ADDR_W),
      .DATA_W(RT_DATA_W)
  ) host (
      .i_clk  (clk),
      .i_rdy_n(1'b0),
      .i_data (bus_data)
  );

  // The target's read data: a fixed function of the address.
  function automatic logic [RT_DATA_W-1:0] rd_value(logic [RT_ADDR_W-1:0] addr);
    return RT_DATA_W'(16'hC0DE ^ (16'(addr) * 16'h1111));
  endfunction
  assign bus_data = host.data_oe ? host.data : rd_value(host.addr);

  // ---------------------------------------------------------------- port and decoder
  ud_uart_if #(.CLK_DIV(CLK_DIV)) line (.i_clk(clk));
  logic        wb_cyc;
  logic        wb_stb;
  logic        wb_we;
  logic [29:0] wb_adr;
  logic [ 3:0] wb_sel;
  logic [31:0] wb_dat_w;
  logic [31:0] wb_dat_r;
  logic        wb_ack;
  logic        wb_err;
  logic        rt_sel;
  logic        rt_stb;
  logic [31:0] rt_dat_r;
  logic        rt_ack;
  logic        rt_err;
  logic        dec_err_r;
  logic        rt_irq;
  logic        rt_trig;

`ifndef UD_GATE_LEVEL
  ud_port #(
      .CLK_DIV(CLK_DIV)
  ) dut (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_rx    (line.rx),
      .o_tx    (line.tx),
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
`else
  ud_port dut (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_rx    (line.rx),
      .o_tx    (line.tx),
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
`endif

  // ribbon_trace at 0x0000_0000-0x0000_0FFF; any other address gets ERR in
  // the clock after its request.
  assign rt_sel = (wb_adr[29:10] == '0);
  assign rt_stb = wb_stb && rt_sel;
  always_ff @(posedge clk) begin
    if (!rst_n) dec_err_r <= 1'b0;
    else dec_err_r <= wb_cyc && wb_stb && !rt_sel && !dec_err_r;
  end
  assign wb_ack   = rt_sel && rt_ack;
  assign wb_err   = (rt_sel && rt_err) || dec_err_r;
  assign wb_dat_r = rt_sel ? rt_dat_r : 32'h0;

  ribbon_trace #(
      .DATA_W(RT_DATA_W),
      .ADDR_W(RT_ADDR_W),
      .DEPTH (RT_DEPTH)
  ) u_rt (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_bus_cs_n (host.cs_n),
      .i_bus_rd_n (host.rd_n),
      .i_bus_wr_n (host.wr_n),
      .i_bus_rdy_n(1'b0),
      .i_bus_addr (host.addr),
      .i_bus_data (bus_data),
      .i_trip     (1'b0),
      .i_wb_cyc   (wb_cyc),
      .i_wb_stb   (rt_stb),
      .i_wb_we    (wb_we),
      .i_wb_adr   (wb_adr[9:0]),
      .i_wb_sel   (wb_sel),
      .i_wb_dat   (wb_dat_w),
      .o_wb_dat   (rt_dat_r),
      .o_wb_ack   (rt_ack),
      .o_wb_err   (rt_err),
      .o_irq      (rt_irq),
      .o_trig     (rt_trig)
  );

  // ---------------------------------------------------------------- checking
  int unsigned n_checks;
  int unsigned n_fail;

  function automatic void fail(string what);
    n_fail++;
    $error("%s", what);
    if (n_fail >= ERROR_STOP) begin
      $display("TEST FAILED: sys, stopped after %0d mismatches", n_fail);
      $finish;
    end
  endfunction

  function automatic void chk(bit ok, string what);
    n_checks++;
    if (!ok) fail(what);
  endfunction

  // Close samples of ribbon_trace's phase model (doc/spec.rst, Bus phase
  // model) for nominal cycles with ready held low: a cycle opens at the
  // first sample with chip select or a strobe and closes at the first idle
  // sample. Also the request clock of the last CTRL write.
  longint unsigned close_q[$];
  bit open_r;
  bit req_prev;
  longint unsigned ctrl_req_clk;
  always @(negedge clk) begin
    bit cs;
    bit strobe;
    cs = !host.cs_n;
    strobe = !host.rd_n || !(&host.wr_n);
    if (!open_r && (cs || strobe)) open_r = 1'b1;
    else if (open_r && !cs && !strobe) begin
      close_q.push_back(line.clk_count + 1);
      open_r = 1'b0;
    end
    if (wb_cyc && wb_stb && !req_prev && wb_we && {wb_adr, 2'b00} == RT_CTRL) begin
      ctrl_req_clk = line.clk_count;
    end
    req_prev = wb_cyc && wb_stb;
  end

  // ---------------------------------------------------------------- the PC
  // One command and its response of rsp_len bytes; the response's CRC is
  // checked here. One process runs them all, so that the body exists once
  // (Verilator inlines a task at each of its calls).
  byte_q_t srv_frame;
  byte_q_t srv_rsp;
  int unsigned srv_len;
  mailbox #(bit) srv_go_mb = new();
  mailbox #(bit) srv_done_mb = new();

  initial begin
    forever begin
      bit go;
      send_byte_t q[$];
      longint unsigned guard;
      byte_q_t body;
      srv_go_mb.get(go);
      q.delete();
      foreach (srv_frame[i]) q.push_back('{srv_frame[i], SEND_NORMAL, 0, 0, 0, 0});
      line.recv_q.delete();
      line.send_all(q);
      line.send_done();
      guard = 0;
      while (line.recv_q.size() < srv_len && guard < longint'(srv_len + 4) * 20 * CLK_DIV + 4096) begin
        @(posedge clk);
        guard++;
      end
      // Nothing more may follow.
      repeat (30 * CLK_DIV) @(posedge clk);
      srv_rsp.delete();
      chk(line.recv_q.size() == srv_len, $sformatf(
          "command %h: %0d response bytes, expected %0d", srv_frame[0], line.recv_q.size(), srv_len
          ));
      foreach (line.recv_q[i]) begin
        srv_rsp.push_back(line.recv_q[i].data);
        chk(line.recv_q[i].stop_ok, "response byte with a low stop bit");
      end
      line.recv_q.delete();
      if (srv_rsp.size() >= 2) begin
        body = srv_rsp[0:srv_rsp.size()-2];
        chk(crc8(body) == srv_rsp[srv_rsp.size()-1], $sformatf(
            "response CRC %h, expected %h", srv_rsp[srv_rsp.size()-1], crc8(body)));
      end
      srv_done_mb.put(1'b1);
    end
  end

  task automatic pc_xfer(input byte_q_t f, input int unsigned rsp_len, output byte_q_t rsp);
    bit done;
    srv_frame = f;
    srv_len   = rsp_len;
    srv_go_mb.put(1'b1);
    srv_done_mb.get(done);
    rsp = srv_rsp;
  endtask

  task automatic pc_read(input logic [31:0] addr, input int unsigned n,
                         output logic [31:0] words[$], output logic [7:0] status,
                         output logic [7:0] index);
    byte_q_t rsp;
    pc_xfer(read_frame(4'hF, 1'b0, n, addr), 4 * n + 4, rsp);
    words.delete();
    status = 8'hFF;
    index  = 8'hFF;
    if (rsp.size() == 4 * n + 4) begin
      chk(rsp[0] == OP_READ, $sformatf("read response head %h", rsp[0]));
      for (int k = 0; k < int'(n); k++) begin
        words.push_back({rsp[1+4*k+3], rsp[1+4*k+2], rsp[1+4*k+1], rsp[1+4*k]});
      end
      status = rsp[4*n+1];
      index  = rsp[4*n+2];
    end
  endtask

  task automatic pc_write(input logic [31:0] addr, input logic [31:0] words[$],
                          output logic [7:0] status);
    byte_q_t rsp;
    pc_xfer(write_frame(4'hF, 1'b0, addr, words), 4, rsp);
    status = (rsp.size() == 4 && rsp[0] == OP_WRITE) ? rsp[1] : 8'hFF;
  endtask

  task automatic rt_write_ok(input logic [31:0] addr, input logic [31:0] value, input string what);
    logic [7:0] st;
    pc_write(addr, '{value}, st);
    chk(st == ST_OK, $sformatf("%s: write status %h", what, st));
  endtask

  // ---------------------------------------------------------------- run
  typedef struct {
    logic [2:0]  kind;
    logic [3:0]  be;
    logic [15:0] addr;
    logic [31:0] data;
  } rec_t;

  initial begin
    longint unsigned limit = 20_000_000;
    void'($value$plusargs("max_clocks=%d", limit));
    repeat (limit) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d clocks", limit);
  end

  initial begin
    byte_q_t rsp;
    logic [31:0] w[$];
    logic [7:0] st;
    logic [7:0] idx;
    rec_t cyc_q[$];
    longint unsigned arm_clk;
    int unsigned trig_at = 0;
    int unsigned writes = 0;
    int unsigned first;
    int unsigned held;
    int unsigned seed = 1;
    n_checks = 0;
    n_fail = 0;
    open_r = 1'b0;
    req_prev = 1'b0;
    ctrl_req_clk = 0;
    if ($value$plusargs("seed=%d", seed)) process::self().srandom(seed);
    rst_n = 1'b0;
    host.park();
    repeat (4) @(posedge clk);
    #2 rst_n = 1'b1;
    line.check_en = 1'b1;
    host.idle(4);
    // The port answers its ping, and ribbon_trace its ID.
    pc_xfer(ping_frame(), 12, rsp);
    chk(rsp.size() == 12 && {rsp[4], rsp[3], rsp[2], rsp[1]} == UD_ID && rsp[9] == ST_OK, $sformatf(
        "ping response %p", rsp));
    pc_read(RT_ID, 1, w, st, idx);
    chk(st == ST_OK && w.size() == 1 && w[0] == RT_ID_VALUE, $sformatf(
        "ribbon_trace ID %h status %h", w.size() > 0 ? w[0] : 0, st));
    // ERR through the port: an address outside ribbon_trace, and a write to
    // its read-only ID register.
    pc_read(32'h0000_1000, 2, w, st, idx);
    chk(st == ST_WB_ERR && idx == 0 && w.size() == 2 && w[0] == 0 && w[1] == 0, $sformatf(
        "read outside ribbon_trace: status %h index %h", st, idx));
    pc_write(RT_ID, '{32'h1}, st);
    chk(st == ST_WB_ERR, $sformatf("write to ribbon_trace's ID: status %h", st));
    // Trigger on the TRIG_NTH-th write with PRE pre-trigger records, then ARM.
    rt_write_ok(RT_TRIG_CTRL, TRIG_WRITES, "TRIG_CTRL");
    rt_write_ok(RT_PRE_DEPTH, PRE, "PRE_DEPTH");
    rt_write_ok(RT_CTRL, 32'h1, "ARM");
    // The ARM pulse comes two clocks after the CTRL write request.
    arm_clk = ctrl_req_clk + 2;
    close_q.delete();
    for (int i = 0; i < int'(N_CYCLES); i++) begin
      automatic hbus_cycle c = new();
      automatic bit write = $urandom_range(1);
      automatic rec_t r;
      c.nominal(write, 32'($urandom_range(15)), 32'($urandom));
      c.lanes = write ? 4'($urandom_range(1, 3)) : 4'h3;
      host.run_cycle(c);
      r.kind = write ? RT_K_WRITE : RT_K_READ;
      r.be   = write ? c.lanes[1:0] : 4'h3;
      r.addr = 16'(c.addr[RT_ADDR_W-1:0]);
      r.data = write ? 32'(c.data[RT_DATA_W-1:0]) : 32'(rd_value(c.addr[RT_ADDR_W-1:0]));
      if (!write)
        chk(c.rdata[RT_DATA_W-1:0] == rd_value(c.addr[RT_ADDR_W-1:0]),
            "host read data differs from the target's");
      if (write) begin
        writes++;
        if (writes == TRIG_NTH) trig_at = i;
      end
      cyc_q.push_back(r);
      // While capturing, between host cycles: the window and TRIG_CTRL
      // answer ERR. (Each command takes far less than the 2^16 - 1 clocks
      // that would make ribbon_trace write a TS_WRAP marker.)
      if (i == int'(N_CYCLES) / 2) begin
        pc_read(RT_WINDOW, 1, w, st, idx);
        chk(st == ST_WB_ERR && idx == 0, $sformatf("window read while capturing: status %h", st));
      end
      if (i == 3 * int'(N_CYCLES) / 4) begin
        pc_write(RT_TRIG_CTRL, '{32'h0}, st);
        chk(st == ST_WB_ERR, $sformatf("TRIG_CTRL write while capturing: status %h", st));
      end
    end
    host.idle(20);
    rt_write_ok(RT_CTRL, 32'h2, "STOP");
    pc_read(RT_STATUS, 1, w, st, idx);
    chk(writes >= TRIG_NTH, "too few host writes for the trigger");
    first = (trig_at >= PRE) ? trig_at - PRE : 0;
    held  = N_CYCLES - first;
    chk(
        st == ST_OK && w.size() == 1 && w[0][2:0] == RT_S_STOPPED && w[0][3] &&
            w[0][15:8] == held && w[0][23:16] == trig_at - first,
        $sformatf(
        "STATUS %h (status %h), expected STOPPED, TRIGGERED, %0d held, trigger index %0d",
        w.size() > 0 ? w[0] : 0,
        st,
        held,
        trig_at - first
        ));
    pc_read(RT_STAT_CYCLES, 1, w, st, idx);
    chk(st == ST_OK && w.size() == 1 && w[0] == N_CYCLES, $sformatf(
        "STAT_CYCLES %0d, expected %0d", w.size() > 0 ? w[0] : 0, N_CYCLES));
    chk(close_q.size() == N_CYCLES, $sformatf(
        "%0d cycle closes for %0d cycles", close_q.size(), N_CYCLES));
    // Every record through the port in one burst of 4 x held words.
    pc_read(RT_WINDOW, 4 * held, w, st, idx);
    chk(st == ST_OK && idx == 4 * held - 1 && w.size() == 4 * held, $sformatf(
        "window burst: status %h index %0d, %0d words", st, idx, w.size()));
    for (int i = 0; i < int'(held) && 4 * i + 3 < w.size() && first + i < close_q.size(); i++) begin
      automatic int unsigned k = first + i;
      automatic rec_t e = cyc_q[k];
      automatic
      longint unsigned
      delta = (k == 0) ? close_q[0] + 3 - arm_clk : close_q[k] - close_q[k-1];
      chk(
          w[4*i] == e.data && w[4*i+1][15:0] == e.addr && w[4*i+1][19:16] == e.be &&
              w[4*i+1][26:24] == e.kind && w[4*i+1][31] == (k == trig_at) &&
              w[4*i+2][23:0] == 24'(delta) && w[4*i+3][8:0] == 9'h0,
          $sformatf(
          "record %0d: data %h word1 %h delta %0d viol %h; expected data %h addr %h be %b kind %0d mark %b delta %0d",
          i,
          w[4*i],
          w[4*i+1],
          w[4*i+2],
          w[4*i+3],
          e.data,
          e.addr,
          e.be,
          e.kind,
          k == trig_at,
          delta
          ));
    end
    $display("system: %0d host cycles, %0d records read back through the UART, trigger record %0d",
             N_CYCLES, held, trig_at - first);
    $display("checks: %0d", n_checks);
    if (n_checks == 0) fail("no checks ran");
    if (n_fail == 0) $display("TEST PASSED: sys, %0d checks", n_checks);
    else $display("TEST FAILED: sys, %0d mismatch(es)", n_fail);
    $finish;
  end

endmodule
