// Top-level bench of hb_bridge: the host model (tb/common), the Wishbone
// memory model with wait states, ERR and no answer, and the reference model of
// hb_top_pkg compared with every output in every clock, every host cycle's
// wait states and read data, and every Wishbone access. +test=NAME.
module tb_hb_top
  import hbus_host_pkg::*;
  import hb_top_pkg::*;
#(
    parameter int unsigned        DATA_W     = 16,
    parameter int unsigned        ADDR_W     = 4,
    parameter logic        [31:0] WB_BASE    = 32'h0000_0000,
    parameter int unsigned        WBUF_DEPTH = 2,
    parameter logic        [31:0] ERR_VALUE  = 32'hDEAD_BEEF
);
  localparam int unsigned LANES = DATA_W / 8;
  localparam int unsigned HALF = 10;
  localparam int unsigned ERROR_STOP = 30;
  localparam int unsigned ENTRIES = (WBUF_DEPTH == 0) ? 1 : WBUF_DEPTH;
  localparam logic [31:0] DMASK = (DATA_W == 32) ? 32'hFFFF_FFFF : ((32'h1 << DATA_W) - 1);
  localparam int unsigned ADDR_SPAN = 1 << ADDR_W;

  typedef hb_model#(DATA_W, ADDR_W, WB_BASE, WBUF_DEPTH, ERR_VALUE) model_t;

  // ---------------------------------------------------------------- clock, pins, DUT
  logic clk;
  initial clk = 1'b0;
  always #(HALF) clk = ~clk;

  logic              rst_n;
  logic [       7:0] wb_timeout;
  logic              err_clr;
  logic              hb_rdy_n;
  logic [DATA_W-1:0] hb_data_out;
  logic              hb_data_oe;
  logic [DATA_W-1:0] bus_data;
  logic [DATA_W-1:0] float_data;
  logic [       3:0] err_cause;
  logic [      31:0] err_addr;
  logic [      15:0] bad_cycles;
  logic              irq;

  hbus_host_if #(
      .ADDR_W(ADDR_W),
      .DATA_W(DATA_W)
  ) host (
      .i_clk  (clk),
      .i_rdy_n(hb_rdy_n),
      .i_data (bus_data)
  );

  hb_wb_mem_if mem (
      .i_clk  (clk),
      .i_rst_n(rst_n)
  );

  // The data pins: the host drives them for a write, the bridge's pad for a
  // read; nobody otherwise (the bench shows changing junk).
  assign bus_data = host.data_oe ? host.data : (hb_data_oe ? hb_data_out : float_data);
  always @(posedge clk) float_data <= DATA_W'({$urandom, $urandom});

  // A synthesized netlist has no parameters: its test defines HB_GATE_LEVEL.
`ifndef HB_GATE_LEVEL
  hb_bridge #(
      .DATA_W    (DATA_W),
      .ADDR_W    (ADDR_W),
      .WB_BASE   (WB_BASE),
      .WBUF_DEPTH(WBUF_DEPTH),
      .ERR_VALUE (ERR_VALUE)
  ) dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_hb_cs_n   (host.cs_n),
      .i_hb_rd_n   (host.rd_n),
      .i_hb_wr_n   (host.wr_n),
      .i_hb_addr   (host.addr),
      .i_hb_data   (bus_data),
      .o_hb_rdy_n  (hb_rdy_n),
      .o_hb_data   (hb_data_out),
      .o_hb_data_oe(hb_data_oe),
      .o_wb_cyc    (mem.cyc),
      .o_wb_stb    (mem.stb),
      .o_wb_we     (mem.we),
      .o_wb_adr    (mem.adr),
      .o_wb_sel    (mem.sel),
      .o_wb_dat    (mem.dat_w),
      .i_wb_dat    (mem.dat_r),
      .i_wb_ack    (mem.ack),
      .i_wb_err    (mem.err),
      .i_wb_timeout(wb_timeout),
      .o_err_cause (err_cause),
      .o_err_addr  (err_addr),
      .o_bad_cycles(bad_cycles),
      .o_irq       (irq),
      .i_err_clr   (err_clr)
  );
`else
  hb_bridge dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_hb_cs_n   (host.cs_n),
      .i_hb_rd_n   (host.rd_n),
      .i_hb_wr_n   (host.wr_n),
      .i_hb_addr   (host.addr),
      .i_hb_data   (bus_data),
      .o_hb_rdy_n  (hb_rdy_n),
      .o_hb_data   (hb_data_out),
      .o_hb_data_oe(hb_data_oe),
      .o_wb_cyc    (mem.cyc),
      .o_wb_stb    (mem.stb),
      .o_wb_we     (mem.we),
      .o_wb_adr    (mem.adr),
      .o_wb_sel    (mem.sel),
      .o_wb_dat    (mem.dat_w),
      .i_wb_dat    (mem.dat_r),
      .i_wb_ack    (mem.ack),
      .i_wb_err    (mem.err),
      .i_wb_timeout(wb_timeout),
      .o_err_cause (err_cause),
      .o_err_addr  (err_addr),
      .o_bad_cycles(bad_cycles),
      .o_irq       (irq),
      .i_err_clr   (err_clr)
  );
`endif

`ifdef HB_SYS
  // ---------------------------------------------------------------- system test
  // ribbon_trace watches the same pins, the bridge's rdy_n included, and is
  // read out over its Wishbone slave.
  localparam int unsigned RT_DEPTH = 64;
  logic rt_irq;
  logic rt_trig;
  rt_wb_if rtw (.clk(clk));

  ribbon_trace #(
      .DATA_W(DATA_W),
      .ADDR_W(ADDR_W),
      .DEPTH (RT_DEPTH)
  ) u_rt (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_bus_cs_n (host.cs_n),
      .i_bus_rd_n (host.rd_n),
      .i_bus_wr_n (host.wr_n),
      .i_bus_rdy_n(hb_rdy_n),
      .i_bus_addr (host.addr),
      .i_bus_data (bus_data),
      .i_trip     (1'b0),
      .i_wb_cyc   (rtw.cyc),
      .i_wb_stb   (rtw.stb),
      .i_wb_we    (rtw.we),
      .i_wb_adr   (rtw.adr),
      .i_wb_sel   (rtw.sel),
      .i_wb_dat   (rtw.dat_w),
      .o_wb_dat   (rtw.dat_r),
      .o_wb_ack   (rtw.ack),
      .o_wb_err   (rtw.err),
      .o_irq      (rt_irq),
      .o_trig     (rt_trig)
  );
`endif

  // ---------------------------------------------------------------- checking
  longint unsigned rt_req_clk;  // clock of the last Wishbone request to ribbon_trace
  bit rt_req_prev;
  model_t mdl;
  int unsigned n_checks;
  longint unsigned n_clock_checks;
  int unsigned n_fail;
  string test_name;
  bit verbose;
  // +trace_from=N +trace_to=M print the pins, the bus and the model state.
  longint unsigned trace_from;
  longint unsigned trace_to;
  hbus_cycle host_done_q[$];  // host cycles run, in order
  int unsigned n_strobes_checked;
  int unsigned n_access_checked;
  int unsigned cov_waits_max;
  int unsigned cov_kind[4];
  int unsigned cov_result[4];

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

  // Every clock, at the falling edge: the outputs of this clock against the
  // model, then the model steps with the pins the next edge samples.
  always @(negedge clk) begin
    if (mdl != null) begin
      step_in_t in;
      if (mdl.clk >= trace_from && mdl.clk <= trace_to) begin
        $display(
            "clk %0d rst_n=%b pins cs_n=%b rd_n=%b wr_n=%b addr=%h data=%h | cyc=%b we=%b adr=%h sel=%b ack=%b err=%b | rdy_n=%b (exp %b) data=%h (exp %h) | host unit %0d queue %0d",
            mdl.clk, rst_n, host.cs_n, host.rd_n, host.wr_n, host.addr, bus_data, mem.cyc, mem.we,
            mem.adr, mem.sel, mem.ack, mem.err, hb_rdy_n, mdl.rdy_n, hb_data_out, mdl.hb_data,
            mdl.hstate, mdl.queue.size());
      end
      if (mdl.valid) clock_check();
      rt_watch(!host.cs_n, !host.rd_n || !(&host.wr_n), hb_rdy_n, mdl.clk + 1);
`ifdef HB_SYS
      // Request clock of ribbon_trace's Wishbone accesses, as the bus shows it.
      if (rtw.cyc && rtw.stb && !rt_req_prev) rt_req_clk = mdl.clk;
      rt_req_prev = rtw.cyc && rtw.stb && !rtw.ack && !rtw.err;
`endif
      in.rst_n = rst_n;
      in.cs_n = host.cs_n;
      in.rd_n = host.rd_n;
      in.wr_n = 4'hF;
      in.wr_n[LANES-1:0] = host.wr_n;
      in.addr = 16'(host.addr);
      in.data = 32'(bus_data);
      in.ack = mem.ack;
      in.err = mem.err;
      in.wb_dat = mem.dat_r;
      in.timeout = wb_timeout;
      in.err_clr = err_clr;
      mdl.step(in);
    end
  end

  function automatic void clock_check();
    bit ok = 1'b1;
    string what = "";
    req_t head;
    n_clock_checks++;
    if (mem.cyc !== mdl.access) begin
      ok   = 1'b0;
      what = {what, $sformatf(" cyc=%b exp %b", mem.cyc, mdl.access)};
    end
    if (mem.stb !== mem.cyc) begin
      ok   = 1'b0;
      what = {what, $sformatf(" stb=%b cyc=%b", mem.stb, mem.cyc)};
    end
    if (mdl.access) begin
      head = mdl.out_head();
      if (mem.we !== head.we || mem.adr !== head.badr[31:2] || mem.sel !== head.sel ||
          (head.we && mem.dat_w !== head.dat)) begin
        ok = 1'b0;
        what = {
          what,
          $sformatf(
              " access we=%b adr=%h sel=%b dat=%h exp we=%b adr=%h sel=%b dat=%h",
              mem.we,
              mem.adr,
              mem.sel,
              mem.dat_w,
              head.we,
              head.badr[31:2],
              head.sel,
              head.dat
          )
        };
      end
    end
    if (hb_rdy_n !== mdl.rdy_n) begin
      ok = 1'b0;
      what = {what, $sformatf(" rdy_n=%b exp %b (host unit %0d)", hb_rdy_n, mdl.rdy_n, mdl.hstate)};
    end
    if (mdl.hb_data_valid && 32'(hb_data_out) !== mdl.hb_data) begin
      ok   = 1'b0;
      what = {what, $sformatf(" hb_data=%h exp %h", hb_data_out, mdl.hb_data)};
    end
    if (hb_data_oe !== mdl.oe_of(
            host.cs_n, host.rd_n, 4'hF & {{(4 - LANES) {1'b1}}, host.wr_n}
        )) begin
      ok   = 1'b0;
      what = {what, $sformatf(" data_oe=%b", hb_data_oe)};
    end
    if (hb_data_oe === 1'b1 && host.data_oe === 1'b1) begin
      ok   = 1'b0;
      what = {what, " host and bridge both drive the data pins"};
    end
    if (err_cause !== mdl.cause || err_addr !== mdl.err_addr || 32'(bad_cycles) !== mdl.bad_cycles ||
        irq !== mdl.irq) begin
      ok = 1'b0;
      what = {
        what,
        $sformatf(
            " status cause=%b addr=%h bad=%0d irq=%b exp cause=%b addr=%h bad=%0d irq=%b",
            err_cause,
            err_addr,
            bad_cycles,
            irq,
            mdl.cause,
            mdl.err_addr,
            mdl.bad_cycles,
            mdl.irq
        )
      };
    end
    if (!ok) fail($sformatf("clock %0d:%s", mdl.clk, what));
  endfunction

  // Cycle closes as ribbon_trace's phase model makes them (ribbon-trace
  // specification, Bus phase model), for cycles without a second strobe under
  // a held chip select: the first idle sample after the cycle opened, or the
  // sample whose live wait run passes the timeout limit (64 after reset);
  // then RESYNC until a sample with chip select inactive, whatever the
  // strobes do. A strobe still active then opens a cycle from IDLE in the
  // next sample, with its own wait run. wait is the ready pin as the sample
  // sees it.
  localparam int unsigned RT_L_TO = 64;
  typedef struct {
    longint unsigned clk;
    bit              timeout;
  } rt_close_t;
  rt_close_t          rt_close_q                                                           [$];
  int unsigned        rt_state;  // 0 idle, 1 open, 2 resync
  int unsigned        rt_run;
  logic        [31:0] last_rdata;  // the model's read value of the last host cycle matched

  function automatic void rt_watch(bit cs, bit strobe, bit wait_state, longint unsigned sample);
    bit idle_sample = !cs && !strobe;
    case (rt_state)
      0: begin
        if (!idle_sample) begin
          rt_state = 1;
          rt_run   = (strobe && wait_state) ? 1 : 0;
        end
      end
      1: begin
        if (idle_sample) begin
          rt_close_q.push_back('{sample, 1'b0});
          rt_state = 0;
        end else if (strobe) begin
          rt_run = wait_state ? rt_run + 1 : 0;
          if (rt_run > RT_L_TO) begin
            rt_close_q.push_back('{sample, 1'b1});
            rt_state = 2;
          end
        end
      end
      // RESYNC: the host has given the timed-out cycle up once it releases
      // chip select; nothing opens in the sample that shows it.
      default: if (!cs) rt_state = 0;
    endcase
  endfunction

  // Host cycles against the model's strobes, in order; and the bound.
  function automatic void match_strobes();
    while (host_done_q.size() > 0 && mdl.strobe_q.size() > 0) begin
      hbus_cycle c = host_done_q.pop_front();
      strobe_t s = mdl.strobe_q.pop_front();
      int unsigned bound = mdl.w_max(s.n_ahead, (s.teff_max == 0) ? T_ZERO : s.teff_max);
      n_strobes_checked++;
      last_rdata = s.rdata;
      if (s.kind < 4) cov_kind[s.kind]++;
      if (c.waits_seen > cov_waits_max) cov_waits_max = c.waits_seen;
      chk(c.waits_seen == s.waits, $sformatf(
          "host cycle %s (clocks %0d-%0d): %0d wait states, expected %0d",
          c.sprint(),
          s.first_clk,
          s.last_clk,
          c.waits_seen,
          s.waits
          ));
      chk(s.reset_in || s.waits <= bound, $sformatf(
          "host cycle at clock %0d: %0d wait states above the bound %0d (N %0d)",
          s.first_clk,
          s.waits,
          bound,
          s.n_ahead
          ));
      // A read whose chip select dropped during the strobe is not driven.
      if (s.kind == K_READ && !c.is_write && !c.f_no_cs && !c.f_rw_both && c.f_cs_drop_at < 0) begin
        chk(s.answered && 32'(c.rdata) == s.rdata, $sformatf(
            "host read %s (clock %0d): data %h, expected %h%s",
            c.sprint(),
            s.first_clk,
            c.rdata,
            s.rdata,
            s.answered ? "" : " (no answer predicted)"
            ));
      end
    end
  endfunction

  // Wishbone accesses the memory saw against the model's, in order.
  function automatic void match_accesses();
    while (mem.log_q.size() > 0 && mdl.acc_q.size() > 0) begin
      mem_access_t got = mem.log_q.pop_front();
      acc_t exp = mdl.acc_q.pop_front();
      int unsigned exp_ans = (exp.result == R_ACK) ? ANS_ACK :
          ((exp.result == R_ERR) ? ANS_ERR : ANS_NONE);
      n_access_checked++;
      cov_result[exp.result]++;
      chk(
          got.we == exp.we && got.adr == exp.adr && got.sel == exp.sel &&
              (!exp.we || got.dat_w == exp.dat) && got.result == exp_ans &&
              got.start_clk == exp.start_clk && got.end_clk == exp.end_clk,
          $sformatf(
          "access: we=%b adr=%h sel=%b dat=%h ans=%0d clocks %0d-%0d, expected we=%b adr=%h sel=%b dat=%h ans=%0d clocks %0d-%0d",
          got.we,
          got.adr,
          got.sel,
          got.dat_w,
          got.result,
          got.start_clk,
          got.end_clk,
          exp.we,
          exp.adr,
          exp.sel,
          exp.dat,
          exp_ans,
          exp.start_clk,
          exp.end_clk
          ));
    end
  endfunction

  // ---------------------------------------------------------------- stimulus
  task automatic clocks(input int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  // Inputs change 2 time units after the rising edge, like the host's pins.
  task automatic set_timeout(input logic [7:0] value);
    @(posedge clk);
    #2 wb_timeout = value;
  endtask

  task automatic pulse_clr();
    @(posedge clk);
    #2 err_clr = 1'b1;
    @(posedge clk);
    #2 err_clr = 1'b0;
  endtask

  task automatic do_reset(input int unsigned n);
    @(posedge clk);
    #2 rst_n = 1'b0;
    repeat (n) @(posedge clk);
    #2 rst_n = 1'b1;
  endtask

  // Wait until the bridge has nothing in flight and the model agrees.
  task automatic drain();
    serve(SRV_DRAIN, null);
  endtask

  function automatic hbus_cycle new_cycle(bit write, int unsigned word, logic [31:0] value,
                                          logic [3:0] lanes = 4'hF);
    hbus_cycle c = new();
    c.nominal(write, 32'(word % ADDR_SPAN), value & DMASK);
    c.lanes = lanes & ((4'h1 << LANES) - 1);
    return c;
  endfunction

  // One process runs every host cycle and every drain, so that their bodies
  // exist once: Verilator inlines a task at each of its calls.
  typedef enum int {
    SRV_RUN,
    SRV_DRAIN
  } srv_op_e;
  mailbox #(hbus_cycle) srv_req_mb = new();
  mailbox #(srv_op_e) srv_op_mb = new();
  mailbox #(bit) srv_done_mb = new();

  task automatic serve_drain();
    int unsigned guard = 0;
    while ((mdl.queue.size() != 0 || mdl.access || mdl.hstate != H_IDLE) && guard < 20000) begin
      @(posedge clk);
      guard++;
    end
    if (guard >= 20000) fail("drain: the bridge did not go idle");
    clocks(2);
    match_strobes();
    match_accesses();
  endtask

  initial begin
    forever begin
      srv_op_e   op;
      hbus_cycle c;
      srv_op_mb.get(op);
      srv_req_mb.get(c);
      if (op == SRV_RUN) begin
        host.run_cycle(c);
        host_done_q.push_back(c);
        match_strobes();
        match_accesses();
      end else begin
        serve_drain();
      end
      srv_done_mb.put(1'b1);
    end
  end

  task automatic serve(input srv_op_e op, input hbus_cycle c);
    bit done;
    srv_op_mb.put(op);
    srv_req_mb.put(c);
    srv_done_mb.get(done);
  endtask

  task automatic run(input hbus_cycle c);
    serve(SRV_RUN, c);
  endtask


  task automatic host_write(input int unsigned word, input logic [31:0] value,
                            input logic [3:0] lanes = 4'hF);
    hbus_cycle c = new_cycle(1'b1, word, value, lanes);
    run(c);
  endtask

  task automatic host_read(input int unsigned word, output logic [31:0] value);
    hbus_cycle c = new_cycle(1'b0, word, '0);
    run(c);
    value = 32'(c.rdata);
  endtask

  // A strobe that ends after `clocks` samples whatever rdy_n does: a host that
  // does not honour ready (the cycle is abandoned if ready came too late).
  task automatic abandon_strobe(input bit write, input int unsigned word, input logic [31:0] value,
                                input int unsigned strobe_clocks);
    logic [ADDR_W-1:0] a = ADDR_W'(word % ADDR_SPAN);
    hbus_cycle c = new_cycle(write, word, value);
    host.drive(1'b1, 1'b1, '1, a, DATA_W'(value), write);
    host.drive(1'b0, 1'b1, '1, a, DATA_W'(value), write);
    for (int i = 0; i < int'(strobe_clocks); i++) begin
      host.drive(1'b0, write, write ? '0 : '1, a, DATA_W'(value), write);
      if (host.last_rdy_n === 1'b1) c.waits_seen++;
    end
    host.drive(1'b1, 1'b1, '1, a, DATA_W'(value), 1'b0);
    // Its strobe is compared like any other; the read data is not.
    c.is_write = 1'b1;
    host_done_q.push_back(c);
  endtask

  // Host-side shadow of the target: what a read must return, independent of
  // the model (bytes written through the bridge).
  logic [7:0] shadow[longint unsigned];

  function automatic void shadow_write(int unsigned word, logic [31:0] value, logic [3:0] lanes);
    logic [31:0] badr = WB_BASE + (32'(word % ADDR_SPAN) << $clog2(LANES));
    for (int b = 0; b < int'(LANES); b++) if (lanes[b]) shadow[longint'(badr)+b] = value[8*b+:8];
  endfunction

  function automatic logic [31:0] shadow_read(int unsigned word);
    logic [31:0] badr = WB_BASE + (32'(word % ADDR_SPAN) << $clog2(LANES));
    logic [31:0] v = '0;
    for (int b = 0; b < int'(LANES); b++) begin
      longint unsigned a = longint'(badr) + b;
      logic [31:0] w = mem.peek(30'((badr + b) >> 2));
      v[8*b+:8] = shadow.exists(a) ? shadow[a] : w[8*((badr+b)%4)+:8];
    end
    return v;
  endfunction

  // ---------------------------------------------------------------- cases
  // Writes through every lane set at every lane offset, read back.
  task automatic t_basic();
    logic [31:0] v;
    int unsigned words = (ADDR_SPAN < 16) ? ADDR_SPAN : 16;
    for (int i = 0; i < int'(words); i++) begin
      logic [31:0] d = $urandom;
      host_write(i, d);
      shadow_write(i, d, 4'hF);
    end
    for (int i = 0; i < int'(words); i++) begin
      host_read(i, v);
      chk((v & DMASK) == (shadow_read(i) & DMASK), $sformatf(
          "read back word %0d: %h, expected %h", i, v & DMASK, shadow_read(i) & DMASK));
    end
    // Every lane subset.
    for (int m = 1; m < (1 << LANES); m++) begin
      for (int i = 0; i < int'(words) && i < 8; i++) begin
        logic [31:0] d = $urandom;
        host_write(i, d, 4'(m));
        shadow_write(i, d, 4'(m));
        host_read(i, v);
        chk((v & DMASK) == (shadow_read(i) & DMASK), $sformatf(
            "read back word %0d after lanes %b: %h, expected %h",
            i,
            4'(m),
            v & DMASK,
            shadow_read(
                i
            ) & DMASK
            ));
      end
    end
    drain();
  endtask

  // Target wait states 0 to 6 on reads and writes: 3 + w and 2 wait states.
  task automatic t_waits();
    logic [31:0] v;
    for (int w = 0; w <= 6; w++) begin
      mem.max_wait = 0;
      for (int k = 0; k < 3; k++) mem.plan_q.push_back('{ANS_ACK, w});
      mem.replan();
      clocks(2);
      host_write(w, $urandom);
      drain();
      host_read(w, v);
      drain();
      host_read(w + 1, v);
      drain();
    end
  endtask

  // ERR on a posted write, a read and a non-posted write; ACK with ERR; no
  // answer; the first address is kept; clear.
  task automatic t_errors();
    logic [31:0] v;
    set_timeout(8'd5);
    mem.plan_q.push_back('{ANS_ERR, 1});
    mem.replan();
    clocks(2);
    host_write(3, 32'h1234_5678);
    drain();
    chk(err_cause[C_WR_ERR] && irq, "write ERR: cause [0] and o_irq expected");
    mem.plan_q.push_back('{ANS_ERR, 0});
    mem.replan();
    clocks(2);
    host_read(2, v);
    drain();
    chk((v & DMASK) == (ERR_VALUE & DMASK), $sformatf(
        "read ERR: host read %h, expected %h", v, ERR_VALUE & DMASK));
    pulse_clr();
    clocks(2);
    chk(err_cause == 0 && !irq && err_addr == 0, "clear: status expected clear");
    mem.plan_q.push_back('{ANS_NONE, 0});
    mem.replan();
    clocks(2);
    host_read(1, v);
    drain();
    chk((v & DMASK) == (ERR_VALUE & DMASK), "timeout read: ERR_VALUE expected");
    mem.plan_q.push_back('{ANS_NONE, 0});
    mem.plan_q.push_back('{ANS_BOTH, 2});
    mem.plan_q.push_back('{ANS_BOTH, 0});
    mem.replan();
    clocks(2);
    host_write(4, $urandom);
    host_write(5, $urandom);
    host_read(6, v);
    drain();
    pulse_clr();
    // The clear in the same clock as an event: the event stays.
    mem.plan_q.push_back('{ANS_ERR, 0});
    mem.replan();
    clocks(2);
    fork
      host_write(7, $urandom);
      begin
        wait (mem.err === 1'b1);
        #2 err_clr = 1'b1;
        @(posedge clk);
        #2 err_clr = 1'b0;
      end
    join
    drain();
    chk(err_cause[C_WR_ERR], "an ERR in the clear clock is kept");
    pulse_clr();
    drain();
  endtask

  // Timeouts of 1, 2, 17, 255 and 0 (256) on reads and writes.
  task automatic t_timeout();
    logic [31:0] v;
    logic [ 7:0] values[5] = '{8'd1, 8'd2, 8'd17, 8'd255, 8'd0};
    foreach (values[i]) begin
      set_timeout(values[i]);
      mem.plan_q.push_back('{ANS_NONE, 0});
      mem.plan_q.push_back('{ANS_NONE, 0});
      mem.plan_q.push_back('{ANS_NONE, 0});
      mem.replan();
      clocks(2);
      host_read(i, v);
      host_write(i, $urandom);
      host_read(i + 1, v);
      drain();
      // An answer in the last clock before the timeout is taken.
      mem.plan_q.push_back('{ANS_ACK, (values[i] == 0) ? 256 : int'(values[i])});
      mem.replan();
      clocks(2);
      host_read(i, v);
      drain();
      pulse_clr();
    end
  endtask

  // Bad host cycles: strobe without chip select, read and write together.
  task automatic t_bad();
    for (int i = 0; i < 12; i++) begin
      hbus_cycle c = new_cycle(i[0], i, $urandom);
      if (i % 3 == 0) c.f_no_cs = 1'b1;
      else c.f_rw_both = 1'b1;
      if (i % 4 == 3) begin
        c.f_no_cs   = 1'b1;
        c.f_rw_both = 1'b1;
      end
      run(c);
      if (i == 5) pulse_clr();
    end
    drain();
    chk(err_cause[C_BAD] && bad_cycles != 0, "bad cycles: cause [3] and a count expected");
  endtask

  // 65,540 bad cycles: the count stops at 65,535.
  task automatic t_bad_sat();
    hbus_cycle c = new_cycle(1'b0, 1, 0);
    c.f_no_cs = 1'b1;
    c.gap = 0;
    c.t_as = 0;
    c.t_cs = 0;
    c.t_st = 1;
    repeat (65540) begin
      host.run_cycle(c);
      host_done_q.push_back(c);
      c = new_cycle(1'b0, 1, 0);
      c.f_no_cs = 1'b1;
      c.gap = 0;
      c.t_as = 0;
      c.t_cs = 0;
      c.t_st = 1;
      match_strobes();
    end
    drain();
    chk(bad_cycles == 16'hFFFF, $sformatf("bad-cycle count %0d, expected 65535", bad_cycles));
    pulse_clr();
    clocks(2);
    chk(bad_cycles == 0, "bad-cycle count cleared");
  endtask

  // Posted writes behind a slow target fill the queue; a read waits for them.
  task automatic t_queue();
    logic [31:0] v;
    mem.max_wait = 0;
    for (int k = 0; k < 3 * int'(ENTRIES) + 6; k++) mem.plan_q.push_back('{ANS_ACK, 7});
    mem.replan();
    clocks(2);
    for (int k = 0; k < 3 * int'(ENTRIES) + 4; k++) begin
      hbus_cycle c = new_cycle(1'b1, k, $urandom);
      c.gap = 0;
      c.t_as = 0;
      c.t_cs = 0;
      c.t_st = 1;
      c.t_hold = 0;
      run(c);
    end
    host_read(0, v);
    drain();
    chk(mdl.max_n_ahead == ENTRIES || WBUF_DEPTH == 0 && mdl.max_n_ahead <= 1, $sformatf(
        "queue: %0d requests ahead at most, expected %0d", mdl.max_n_ahead, ENTRIES));
  endtask

  // The queue full of posted writes whose accesses time out (or end with
  // ACK or ERR): the next request is accepted in the clock after the head's
  // access ends (the entry is free from then).
  task automatic t_full_end();
    logic [31:0] v;
    int unsigned kinds[3] = '{ANS_NONE, ANS_ACK, ANS_ERR};
    set_timeout(8'd10);
    foreach (kinds[k]) begin
      for (int i = 0; i < 2 * int'(ENTRIES) + 3; i++) mem.plan_q.push_back('{kinds[k], 10});
      mem.replan();
      clocks(2);
      for (int i = 0; i < 2 * int'(ENTRIES) + 2; i++) begin
        hbus_cycle c = new_cycle(1'b1, i, $urandom);
        c.gap  = 0;
        c.t_as = 0;
        c.t_cs = 0;
        c.t_st = 1;
        run(c);
      end
      host_read(1, v);
      drain();
      pulse_clr();
    end
  endtask

  // Strobe, gap, strobe under one chip select: the fastest rate.
  task automatic t_chained();
    logic [31:0] v;
    for (int k = 0; k < 16; k++) begin
      hbus_cycle c = new_cycle(k % 3 != 0, k, $urandom);
      c.t_st = 1 + k % 2;
      c.t_hold = 1;
      c.chained = (k % 4) != 0;
      c.skip_finish = (k % 4) != 3;
      if (k == 15) c.skip_finish = 1'b0;
      run(c);
    end
    host_read(0, v);
    drain();
  endtask

  // Hosts that do not honour ready: strobes end before the answer.
  task automatic t_abandon();
    logic [31:0] v;
    set_timeout(8'd9);
    mem.max_wait = 4;
    mem.replan();
    clocks(2);
    for (int k = 0; k < 24; k++) begin
      abandon_strobe(k % 2 == 0, k, $urandom, 1 + k % 4);
      if (k % 3 == 0) host_read(k, v);
    end
    mem.none_pct = 30;
    mem.replan();
    for (int k = 0; k < 12; k++) abandon_strobe(k % 2 == 1, k, $urandom, 1 + k % 3);
    mem.none_pct = 0;
    mem.replan();
    clocks(40);
    drain();
    host_read(1, v);
    drain();
  endtask

  // Posted writes abandoned while the queue is full (Host cycle, Host-unit
  // FSM): the host unit holds each one in ISSUE with its strobe gone, offers
  // it until an entry frees, and on the accept goes to IDLE, not READY; the
  // write is still performed, in order. A read whose strobe begins while an
  // abandoned write is held is decoded only once the host unit is back in
  // IDLE (a unit wrongly in READY would release rdy_n to it at once) and
  // waits for every posted write. Round 0: a slow target that answers with
  // ACK; round 1: a target that never answers, every write times out.
  task automatic t_issue_abandon();
    // No access may end while the queue fills and the first abandoned strobe
    // runs: a posted write takes 4 clocks of host pins.
    int unsigned slow = 6 * ENTRIES + 8;
    int unsigned word_a = ENTRIES;
    int unsigned word_b = ENTRIES + 1;
    logic [31:0] badr_a = WB_BASE + (32'(word_a % ADDR_SPAN) << $clog2(LANES));
    logic [31:0] val_a;
    logic [31:0] val_b;
    logic [31:0] kept_a = '0;
    logic [31:0] kept_b = '0;
    logic [31:0] v;
    int unsigned guard;
    int unsigned abandoned_before;
    // With WBUF_DEPTH 0 nothing is posted: every request is waited on, so the
    // queue's one entry is free whenever the host unit is in IDLE and no
    // request is ever refused; ISSUE cannot be reached (Request queue).
    if (WBUF_DEPTH == 0) begin
      $display("issue_abandon: skipped, ISSUE cannot be reached with WBUF_DEPTH 0");
      return;
    end
    // The two abandoned writes' words must differ from each other and from
    // the other writes that fill the queue.
    if (ADDR_SPAN < ENTRIES + 2) begin
      fail($sformatf("issue_abandon: %0d host words, %0d needed", ADDR_SPAN, ENTRIES + 2));
      return;
    end
    drain();
    pulse_clr();
    mem.max_wait = 0;
    mem.err_pct  = 0;
    mem.none_pct = 0;
    for (int r = 0; r < 2; r++) begin
      bit timed_out = r == 1;
      set_timeout(timed_out ? 8'(slow) : 8'(slow + 16));
      // The queue's fill, then the two abandoned writes; then the two reads.
      for (int k = 0; k < int'(ENTRIES) + 2; k++) begin
        mem.plan_q.push_back('{timed_out ? ANS_NONE : ANS_ACK, slow});
      end
      mem.plan_q.push_back('{ANS_ACK, 1});
      mem.plan_q.push_back('{ANS_ACK, 1});
      mem.replan();
      clocks(2);
      abandoned_before = mdl.n_abandoned;
      val_a = $urandom;
      val_b = $urandom;
      // Fill the queue. The first two writes go to the abandoned writes'
      // words with other data, so that the reads show the order.
      for (int k = 0; k < int'(ENTRIES); k++) begin
        int unsigned word = (k == 0) ? word_a : ((k == 1) ? word_b : k);
        logic [31:0] value = (k == 0) ? ~val_a : ((k == 1) ? ~val_b : $urandom);
        hbus_cycle c = new_cycle(1'b1, word, value);
        c.gap = 0;
        c.t_as = 0;
        c.t_cs = 0;
        c.t_st = 1;
        c.t_hold = 0;
        run(c);
      end
      chk(mdl.queue.size() == ENTRIES, $sformatf(
          "issue_abandon round %0d: %0d requests queued before the abandoned write, expected %0d",
          r,
          mdl.queue.size(),
          ENTRIES
          ));
      // First abandoned write: refused, and its strobe ends before the accept.
      abandon_strobe(1'b1, word_a, val_a, 2);
      clocks(1);
      chk(mdl.hstate == H_ISSUE && mdl.abandoned, $sformatf(
          "issue_abandon round %0d: first write not held in ISSUE with its strobe gone (state %0d)",
          r,
          mdl.hstate
          ));
      guard = 0;
      while (mdl.hstate == H_ISSUE && guard < 8 * slow + 64) begin
        @(posedge clk);
        guard++;
      end
      chk(mdl.hstate == H_IDLE && mdl.queue.size() == ENTRIES, $sformatf(
          "issue_abandon round %0d: after the accept, state %0d with %0d queued, expected IDLE and %0d",
          r,
          mdl.hstate,
          mdl.queue.size(),
          ENTRIES
          ));
      // Second abandoned write right after: the accept filled the queue again.
      abandon_strobe(1'b1, word_b, val_b, 2);
      clocks(1);
      chk(mdl.hstate == H_ISSUE && mdl.abandoned, $sformatf(
          "issue_abandon round %0d: second write not held in ISSUE with its strobe gone (state %0d)",
          r,
          mdl.hstate
          ));
      // A read of the second write's word, its strobe begun while that write
      // is still held; it returns the write's data (or, when the writes
      // timed out, the word as round 0 left it).
      fork
        host_read(word_b, v);
        begin
          wait (host.rd_n === 1'b0);
          @(posedge clk);
          chk(mdl.hstate == H_ISSUE, $sformatf(
              "issue_abandon round %0d: the read's first strobe sample came in state %0d, not ISSUE",
              r,
              mdl.hstate
              ));
        end
      join
      chk((v & DMASK) == ((timed_out ? kept_b : val_b) & DMASK), $sformatf(
          "issue_abandon round %0d: read of word %0d returned %h, expected %h",
          r,
          word_b,
          v & DMASK,
          (timed_out ? kept_b : val_b) & DMASK
          ));
      drain();
      host_read(word_a, v);
      chk((v & DMASK) == ((timed_out ? kept_a : val_a) & DMASK), $sformatf(
          "issue_abandon round %0d: read of word %0d returned %h, expected %h",
          r,
          word_a,
          v & DMASK,
          (timed_out ? kept_a : val_a) & DMASK
          ));
      drain();
      chk(mdl.n_abandoned == abandoned_before + 2, $sformatf(
          "issue_abandon round %0d: %0d cycles abandoned, expected 2",
          r,
          mdl.n_abandoned - abandoned_before
          ));
      // Only timeouts fail, the first on the fill write to the first word.
      if (timed_out) begin
        chk(err_cause == (4'b1 << C_TIMEOUT) && irq && err_addr == badr_a, $sformatf(
            "issue_abandon: status cause=%b irq=%b addr=%h, expected cause=%b irq=1 addr=%h",
            err_cause,
            irq,
            err_addr,
            4'b1 << C_TIMEOUT,
            badr_a
            ));
      end else begin
        chk(err_cause == 0 && !irq, $sformatf(
            "issue_abandon: status cause=%b irq=%b after ACKed writes", err_cause, irq));
      end
      pulse_clr();
      kept_a = val_a;
      kept_b = val_b;
    end
  endtask

  // Reset at many points of reads and writes in flight.
  task automatic t_reset();
    logic [31:0] v;
    set_timeout(8'd6);
    for (int k = 0; k < 40; k++) begin
      mem.max_wait = k % 5;
      mem.none_pct = (k % 7 == 0) ? 50 : 0;
      mem.replan();
      fork
        begin
          host_write(k, $urandom);
          host_read(k + 1, v);
        end
        begin
          clocks(2 + k % 13);
          do_reset(1 + k % 3);
        end
      join
      drain();
    end
  endtask

  // Random rounds: random host timing, lanes, faults, target answers,
  // timeout values, clears and resets.
  task automatic t_random();
    int unsigned rounds = 100;
    void'($value$plusargs("rounds=%d", rounds));
    for (int r = 0; r < int'(rounds); r++) begin
      int unsigned n = 4 + $urandom_range(20);
      int unsigned flavour = $urandom_range(9);
      bit clr_on = $urandom_range(3) == 0;
      bit rst_on = $urandom_range(9) == 0;
      bit done = 1'b0;
      set_timeout((flavour == 0) ? 8'd0 : 8'($urandom_range(1, (flavour < 3) ? 3 : 30)));
      mem.max_wait = (flavour < 4) ? $urandom_range(2) : $urandom_range(12);
      mem.err_pct  = (flavour % 3 == 0) ? $urandom_range(30) : 0;
      mem.none_pct = (flavour % 4 == 1) ? $urandom_range(25) : 0;
      if (flavour == 0) mem.none_pct = $urandom_range(1);
      mem.replan();
      clocks(2);
      fork
        begin
          for (int i = 0; i < int'(n); i++) begin
            hbus_cycle c = new_cycle($urandom_range(1), $urandom, $urandom, 4'($urandom));
            if (c.is_write && c.lanes == 0) c.lanes = 4'h1;
            c.gap = $urandom_range(3);
            c.t_as = $urandom_range(2);
            c.t_cs = $urandom_range(2);
            c.t_st = $urandom_range(1, 4);
            c.t_hold = $urandom_range(2);
            if ($urandom_range(15) == 0) c.f_no_cs = 1'b1;
            if ($urandom_range(15) == 0) c.f_rw_both = 1'b1;
            if ($urandom_range(20) == 0) begin
              c.f_cs_drop_at  = $urandom_range(2);
              c.f_cs_drop_len = $urandom_range(1);
            end
            if ($urandom_range(9) == 0) begin
              abandon_strobe($urandom_range(1), $urandom, $urandom, $urandom_range(1, 4));
            end else begin
              run(c);
            end
          end
          done = 1'b1;
        end
        begin
          while (!done && (clr_on || rst_on)) begin
            clocks($urandom_range(5, 60));
            if (done) break;
            if (rst_on && $urandom_range(3) == 0) do_reset($urandom_range(1, 3));
            else if (clr_on) pulse_clr();
          end
        end
      join
      drain();
    end
  endtask

`ifdef HB_SYS
  // ribbon_trace on the bridge's pins: arm, run accesses (clean ones, then a
  // strobe without chip select for a read and a write, and a read that runs
  // past ribbon_trace's ready timeout), stop, and read every record back.
  localparam logic [11:0] RT_CTRL = 12'h010;
  localparam logic [11:0] RT_STATUS = 12'h014;
  localparam logic [11:0] RT_STAT_CYCLES = 12'h060;
  localparam logic [11:0] RT_STAT_VIOL_CYCLES = 12'h064;
  localparam logic [11:0] RT_STAT_VIOL_OR = 12'h068;
  localparam logic [11:0] RT_WINDOW = 12'h800;
  localparam logic [2:0] RT_K_READ = 3'd0;
  localparam logic [2:0] RT_K_WRITE = 3'd1;
  localparam logic [2:0] RT_S_STOPPED = 3'd4;
  localparam logic [8:0] RT_V_SHORT_CS = 9'h002;
  localparam logic [8:0] RT_V_SHORT_HOLD = 9'h008;
  localparam logic [8:0] RT_V_NO_CS = 9'h010;
  localparam logic [8:0] RT_V_TIMEOUT = 9'h100;

  typedef struct {
    logic [2:0]  kind;
    logic [3:0]  be;
    logic [15:0] addr;
    logic [31:0] data;
    bit          data_known;
    logic [8:0]  viol;
    string       what;
  } rt_rec_exp_t;

  task automatic rt_wr(input logic [11:0] a, input logic [31:0] d);
    logic e;
    rtw.wb_write(a, d, 4'hF, e);
    chk(!e, $sformatf("ribbon_trace write 0x%03h: ERR", a));
  endtask

  task automatic rt_rd(input logic [11:0] a, output logic [31:0] d);
    logic e;
    rtw.wb_read(a, d, e);
    chk(!e, $sformatf("ribbon_trace read 0x%03h: ERR", a));
  endtask

  task automatic t_sys();
    rt_rec_exp_t exp_q[$];
    longint unsigned arm_clk;
    logic [31:0] v;
    logic [31:0] st;
    int unsigned held;
    int unsigned n_clean = 48;
    int unsigned n_faults = 0;
    logic [8:0] viol_or = '0;
    logic [3:0] lane_all = 4'((5'h1 << LANES) - 1);
    set_timeout(8'd20);
    mem.max_wait = 6;
    mem.replan();
    rt_close_q.delete();
    rt_wr(RT_CTRL, 32'h1);
    // The ARM pulse comes two clocks after the CTRL write request.
    arm_clk = rt_req_clk + 2;
    clocks(4);
    rt_close_q.delete();
    for (int i = 0; i < int'(n_clean) + 6; i++) begin
      rt_rec_exp_t e;
      hbus_cycle c;
      bit write = $urandom_range(1);
      int unsigned fault = 0;
      if (i == 20) fault = 1;  // read without chip select
      if (i == 30) fault = 2;  // write without chip select
      if (i == 40) fault = 3;  // read that passes the 64-clock ready timeout
      if (fault == 1 || fault == 3) write = 1'b0;
      if (fault == 2) write = 1'b1;
      c = new_cycle(write, $urandom, $urandom, write ? 4'($urandom_range(1, 15)) : 4'hF);
      if (write && (c.lanes & lane_all) == 0) c.lanes = 4'h1;
      if (fault == 1 || fault == 2) c.f_no_cs = 1'b1;
      if (fault == 3) begin
        set_timeout(8'd70);
        mem.plan_q.push_back('{ANS_NONE, 0});
        mem.replan();
        clocks(2);
      end
      run(c);
      if (fault == 3) begin
        set_timeout(8'd20);
        clocks(2);
      end
      e.kind = write ? RT_K_WRITE : RT_K_READ;
      e.be = write ? (c.lanes & lane_all) : lane_all;
      e.addr = 16'(c.addr[ADDR_W-1:0]);
      e.data = write ? (c.data & DMASK) : (last_rdata & DMASK);
      // A read without chip select is not driven; a timeout record carries
      // the sample of the timeout clock, before the bridge has the answer.
      e.data_known = !(fault == 1 || fault == 3);
      e.viol = '0;
      if (fault == 1) e.viol = RT_V_NO_CS | RT_V_SHORT_CS;
      if (fault == 2) e.viol = RT_V_NO_CS | RT_V_SHORT_CS | RT_V_SHORT_HOLD;
      if (fault == 3) e.viol = RT_V_TIMEOUT;
      if (e.viol != 0) n_faults++;
      viol_or |= e.viol;
      e.what = c.sprint();
      exp_q.push_back(e);
    end
    drain();
    clocks(16);
    rt_wr(RT_CTRL, 32'h2);
    clocks(4);
    rt_rd(RT_STATUS, st);
    held = st[15:8];
    chk(st[2:0] == RT_S_STOPPED, $sformatf("ribbon_trace state %0d, expected STOPPED", st[2:0]));
    chk(held == exp_q.size() && rt_close_q.size() == exp_q.size(), $sformatf(
        "ribbon_trace holds %0d records; %0d host cycles, %0d closes",
        held,
        exp_q.size(),
        rt_close_q.size()
        ));
    rt_rd(RT_STAT_CYCLES, v);
    chk(v == exp_q.size(), $sformatf("STAT_CYCLES %0d, expected %0d", v, exp_q.size()));
    rt_rd(RT_STAT_VIOL_CYCLES, v);
    chk(v == n_faults, $sformatf("STAT_VIOL_CYCLES %0d, expected %0d", v, n_faults));
    rt_rd(RT_STAT_VIOL_OR, v);
    chk(v[8:0] == viol_or, $sformatf("STAT_VIOL_OR %03h, expected %03h", v[8:0], viol_or));
    for (int i = 0; i < int'(held) && i < exp_q.size() && i < rt_close_q.size(); i++) begin
      logic [31:0] w[4];
      longint unsigned exp_delta = (i == 0) ? rt_close_q[0].clk + 3 - arm_clk :
          rt_close_q[i].clk - rt_close_q[i-1].clk;
      for (int k = 0; k < 4; k++) rt_rd(RT_WINDOW + 12'(16 * i + 4 * k), w[k]);
      chk(
          w[1][26:24] == exp_q[i].kind && w[1][19:16] == exp_q[i].be &&
              w[1][15:0] == exp_q[i].addr && !w[1][31] &&
              (!exp_q[i].data_known || w[0] == exp_q[i].data) && w[3][8:0] == exp_q[i].viol &&
              w[2][23:0] == 24'(exp_delta) && rt_close_q[i].timeout == (exp_q[i].viol ==
                                                                             RT_V_TIMEOUT),
          $sformatf(
          "record %0d of %s: kind %0d be %b addr %h data %h viol %03h delta %0d mark %b; expected kind %0d be %b addr %h data %h%s viol %03h delta %0d",
          i,
          exp_q[i].what,
          w[1][26:24],
          w[1][19:16],
          w[1][15:0],
          w[0],
          w[3][8:0],
          w[2][23:0],
          w[1][31],
          exp_q[i].kind,
          exp_q[i].be,
          exp_q[i].addr,
          exp_q[i].data,
          exp_q[i].data_known ? "" : " (any)",
          exp_q[i].viol,
          exp_delta
          ));
    end
    $display("system: %0d records read back, %0d with an injected fault", held, n_faults);
  endtask
`endif

  // Every directed case in one run, in this order.
  localparam string DIRECTED[11] = '{
      "basic",
      "waits",
      "errors",
      "timeout",
      "bad",
      "queue",
      "full_end",
      "chained",
      "abandon",
      "issue_abandon",
      "reset"
  };

  // ---------------------------------------------------------------- run
  initial begin
    longint unsigned limit = 3_000_000;
    void'($value$plusargs("max_clocks=%d", limit));
    repeat (limit) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d clocks", limit);
  end

  initial begin
    int unsigned seed = 1;
    string run_list[$];
    n_checks = 0;
    rt_state = 0;
    rt_run = 0;
    rt_req_clk = 0;
    rt_req_prev = 1'b0;
    last_rdata = '0;
    n_clock_checks = 0;
    n_fail = 0;
    n_strobes_checked = 0;
    n_access_checked = 0;
    cov_waits_max = 0;
    foreach (cov_kind[i]) cov_kind[i] = 0;
    foreach (cov_result[i]) cov_result[i] = 0;
    test_name = "directed";
    verbose = $test$plusargs("verbose");
    trace_from = 1;
    trace_to = 0;
    void'($value$plusargs("trace_from=%d", trace_from));
    void'($value$plusargs("trace_to=%d", trace_to));
    void'($value$plusargs("test=%s", test_name));
    if ($value$plusargs("seed=%d", seed)) process::self().srandom(seed);
    rst_n = 1'b0;
    wb_timeout = 8'd16;
    err_clr = 1'b0;
    host.park();
    mdl = new();
    repeat (4) @(posedge clk);
    // What the memory saw before the first reset is random initial state.
    mem.log_q.delete();
    #2 rst_n = 1'b1;
    host.idle(3);
    // Each case is called from one place only: Verilator inlines every task
    // at each call, and the directed run would otherwise hold two copies.
    if (test_name == "directed") foreach (DIRECTED[k]) run_list.push_back(DIRECTED[k]);
    else run_list.push_back(test_name);
    foreach (run_list[k]) begin
      case (run_list[k])
        "basic": t_basic();
        "waits": t_waits();
        "errors": t_errors();
        "timeout": t_timeout();
        "bad": t_bad();
        "bad_sat": t_bad_sat();
        "queue": t_queue();
        "full_end": t_full_end();
        "chained": t_chained();
        "abandon": t_abandon();
        "issue_abandon": t_issue_abandon();
        "reset": t_reset();
        "random": t_random();
`ifdef HB_SYS
"sys": t_sys();
`endif
        default: fail($sformatf("unknown test %s", run_list[k]));
      endcase
    end
    drain();
    host.idle(4);
    match_strobes();
    match_accesses();
    chk(host_done_q.size() == 0 && mdl.strobe_q.size() == 0, $sformatf(
        "unmatched host cycles: %0d run, %0d predicted", host_done_q.size(), mdl.strobe_q.size()));
    chk(mem.log_q.size() == 0 && mdl.acc_q.size() == 0, $sformatf(
        "unmatched accesses: %0d seen, %0d predicted", mem.log_q.size(), mdl.acc_q.size()));
    $display(
        "coverage: host cycles read %0d write %0d bad %0d undecoded %0d; accesses ACK %0d ERR %0d timeout %0d reset %0d; most wait states %0d; most requests ahead %0d; abandoned %0d",
        cov_kind[K_READ], cov_kind[K_WRITE], cov_kind[K_BAD], cov_kind[K_NONE], cov_result[R_ACK],
        cov_result[R_ERR], cov_result[R_TIMEOUT], cov_result[R_RESET], cov_waits_max,
        mdl.max_n_ahead, mdl.n_abandoned);
    $display("checks: %0d host cycles, %0d accesses, %0d clocks compared against the model",
             n_strobes_checked, n_access_checked, n_clock_checks);
    if (n_strobes_checked == 0 || n_clock_checks == 0) fail("no checks ran");
    if (n_fail == 0) $display("TEST PASSED: %s, %0d checks", test_name, n_checks + n_clock_checks);
    else $display("TEST FAILED: %s, %0d mismatch(es)", test_name, n_fail);
    $finish;
  end

endmodule
