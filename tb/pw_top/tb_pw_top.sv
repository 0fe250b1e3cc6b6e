// Top-level bench of pw_pwm: the reference model of pw_top_pkg compared with
// every output in every clock, the gate-signal monitor at the six pins,
// period and on-time figures from the register values, and a Wishbone master
// writing at random clocks with kills and sync pulses beside it. +test=NAME.
module tb_pw_top
  import pw_top_pkg::*;
  import pw_mon_pkg::*;
#(
    parameter int unsigned CNT_W = 16,
    parameter int unsigned DT_W  = 10
);
  // The model and the monitor run at the falling edge in program order.
  /* verilator lint_off BLKSEQ */
  localparam int unsigned HALF = 10;
  localparam int unsigned ERROR_STOP = 30;
  localparam int unsigned CNT_MAX = (1 << CNT_W) - 1;
  localparam int unsigned DT_MAX = (1 << DT_W) - 1;

  typedef pw_model#(CNT_W, DT_W) model_t;

  // ---------------------------------------------------------------- clock, DUT
  logic clk;
  initial clk = 1'b0;
  always #(HALF) clk = ~clk;

  logic       rst_n;
  logic [2:0] pwm_h;
  logic [2:0] pwm_l;
  logic       sync_zero;
  logic       sync_peak;
  logic [2:0] edge_pulse;
  logic       irq;

  rt_wb_if wb (.clk(clk));
  pw_ctl_if ctl (.clk(clk));

  rt_wb_checker u_wb_checker (
      .i_clk  (clk),
      .i_rst_n(rst_n),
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

  // A synthesized netlist has no parameters: its test defines PW_GATE_LEVEL.
`ifndef PW_GATE_LEVEL
  pw_pwm #(
      .CNT_W(CNT_W),
      .DT_W (DT_W)
  ) dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_wb_cyc   (wb.cyc),
      .i_wb_stb   (wb.stb),
      .i_wb_we    (wb.we),
      .i_wb_adr   (wb.adr),
      .i_wb_sel   (wb.sel),
      .i_wb_dat   (wb.dat_w),
      .o_wb_dat   (wb.dat_r),
      .o_wb_ack   (wb.ack),
      .o_wb_err   (wb.err),
      .o_pwm_h    (pwm_h),
      .o_pwm_l    (pwm_l),
      .o_sync_zero(sync_zero),
      .o_sync_peak(sync_peak),
      .o_edge     (edge_pulse),
      .o_irq      (irq),
      .i_kill     (ctl.kill),
      .i_sync_in  (ctl.sync_in)
  );
`else
  pw_pwm dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_wb_cyc   (wb.cyc),
      .i_wb_stb   (wb.stb),
      .i_wb_we    (wb.we),
      .i_wb_adr   (wb.adr),
      .i_wb_sel   (wb.sel),
      .i_wb_dat   (wb.dat_w),
      .o_wb_dat   (wb.dat_r),
      .o_wb_ack   (wb.ack),
      .o_wb_err   (wb.err),
      .o_pwm_h    (pwm_h),
      .o_pwm_l    (pwm_l),
      .o_sync_zero(sync_zero),
      .o_sync_peak(sync_peak),
      .o_edge     (edge_pulse),
      .o_irq      (irq),
      .i_kill     (ctl.kill),
      .i_sync_in  (ctl.sync_in)
  );
`endif

  // ---------------------------------------------------------------- checking
  model_t          mdl;
  pw_gate_mon      mon;
  string           test_name;
  int unsigned     n_checks;
  longint unsigned n_clock_checks;
  int unsigned     n_fail;
  longint unsigned trace_from;
  longint unsigned trace_to;
  bit              kill_prev;  // i_kill in the clock before
  // Kill figures.
  longint unsigned n_kill_clocks;
  longint unsigned n_kill_active;  // kill clocks with an output active in them
  longint unsigned n_kill_viol;
  // Period figures: each half-period between sync pulses against the
  // register values active at its start.
  longint unsigned last_pulse_clk;
  bit              last_pulse_zero;
  bit              half_clean;  // no load, stop or sync since the last pulse
  longint unsigned half_expect;
  longint unsigned full_start_clk;  // clock of the zero pulse that began the period
  longint unsigned full_expect;
  bit              full_clean;
  longint unsigned n_halves;
  longint unsigned n_half_bad;
  longint unsigned n_periods;
  longint unsigned n_period_bad;
  // Figures of each counter mode (index CFG.MODE of the clock).
  typedef enum int {
    F_CLOCKS,
    F_OVERLAP,
    F_GAPS,
    F_GAP_SHORT,
    F_TIMED,
    F_DT_BAD,
    F_SUPPRESSED,
    F_PIN_BAD,
    F_HALVES,
    F_HALF_BAD,
    F_PERIODS,
    F_PERIOD_BAD,
    F_WIDTHS,
    F_WIDTH_BAD,
    F_ACT_READS,
    F_ACT_BAD,
    F_KILLS,
    F_KILL_BAD,
    F_UPD,
    F_COUNT
  } fig_e;
  longint unsigned fig[2][F_COUNT];
  // Clock-by-clock comparison counts.
  longint unsigned n_pin_mismatch;
  longint unsigned n_wb_mismatch;
  // Active-copy reads and writes while running.
  longint unsigned n_act_reads;
  longint unsigned n_act_bad;
  longint unsigned n_shadow_wr_running;
  longint unsigned n_upd_events;
  longint unsigned n_wr_random;
  longint unsigned n_rd_random;
  longint unsigned n_err_random;
  longint unsigned n_resets;
  // The pins of every clock while logging, indexed from log_base, to check
  // the specification's timing diagrams and latencies on the pins alone.
  typedef struct packed {
    logic [2:0] h;
    logic [2:0] l;
    logic [2:0] edg;
    logic       zero;
    logic       peak;
    logic       kill;
  } pins_t;
  pins_t                  pin_log                                                [$];
  longint unsigned        log_base;
  bit                     log_on;
  bit                     upd_next;  // the model's next clock is an update event
  longint unsigned        n_formula;
  longint unsigned        n_formula_bad;
  longint unsigned        n_diagram_clocks;
  longint unsigned        drift_max;
  longint unsigned        drift_periods;

  logic                   resp_err_g;
  // Last Wishbone request seen by the checker process: its offset and kind.
  logic            [11:0] req_adr;
  bit                     req_we;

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

  function automatic bit is_act(logic [11:0] adr);
    return adr >= A_PSC_ACT && adr <= A_FORCE_ACT;
  endfunction

  // Every clock, at the falling edge: the outputs of this clock against the
  // model, the monitor, then the model steps with the inputs the next edge samples.
  always @(negedge clk) begin
    if (mdl != null) begin
      in_t in;
      if (mdl.valid) begin
        clock_check();
        monitor_clock();
      end
      in.rst_n = rst_n;
      in.cyc = wb.cyc;
      in.stb = wb.stb;
      in.we = wb.we;
      in.adr = {wb.adr, 2'b00};
      in.sel = wb.sel;
      in.dat = wb.dat_w;
      in.kill = ctl.kill;
      in.sync_in = ctl.sync_in;
      if (mdl.clk >= trace_from && mdl.clk <= trace_to) begin
        $display(
            "clk %0d rst_n=%b cnt=%0d dir=%b psc_cnt=%0d rep_cnt=%0d run=%b moe=%b dem=%0d%0d%0d eff=%0d%0d%0d h=%b(exp %b) l=%b(exp %b) zero=%b peak=%b kill=%b",
            mdl.clk, rst_n, mdl.cnt, mdl.dir, mdl.psc_cnt, mdl.rep_cnt, mdl.run, mdl.moe,
            mdl.dem[0], mdl.dem[1], mdl.dem[2], mdl.eff[0], mdl.eff[1], mdl.eff[2], pwm_h,
            mdl.pwm_h, pwm_l, mdl.pwm_l, sync_zero, sync_peak, ctl.kill);
      end
      if (wb.cyc && wb.stb && !(mdl.ack || mdl.err)) begin
        req_adr = in.adr;
        req_we  = wb.we;
      end
      if (in.rst_n && mdl.valid && mdl.run && wb.cyc && wb.stb && wb.we &&
          !(mdl.ack || mdl.err) && in.adr >= A_PSC && in.adr <= A_FORCE)
        n_shadow_wr_running++;
      mdl.step(in);
      upd_next = mdl.valid && mdl.upd_now();
      if (!in.rst_n) begin
        mon.reset_history();
        half_clean = 1'b0;
        full_clean = 1'b0;
      end
      if (mdl.ev.upd_event) n_upd_events++;
    end
  end

  function automatic void clock_check();
    bit ok = 1'b1;
    string what = "";
    n_clock_checks++;
    if (pwm_h !== mdl.pwm_h || pwm_l !== mdl.pwm_l) begin
      ok = 1'b0;
      n_pin_mismatch++;
      fig[mdl.mode_ud][F_PIN_BAD]++;
      what = {
        what, $sformatf(" pwm_h=%b exp %b pwm_l=%b exp %b", pwm_h, mdl.pwm_h, pwm_l, mdl.pwm_l)
      };
    end
    if (edge_pulse !== mdl.edge_out || sync_zero !== mdl.sync_zero ||
        sync_peak !== mdl.sync_peak) begin
      ok = 1'b0;
      n_pin_mismatch++;
      fig[mdl.mode_ud][F_PIN_BAD]++;
      what = {
        what,
        $sformatf(
            " edge=%b exp %b zero=%b exp %b peak=%b exp %b",
            edge_pulse,
            mdl.edge_out,
            sync_zero,
            mdl.sync_zero,
            sync_peak,
            mdl.sync_peak
        )
      };
    end
    if (irq !== mdl.irq) begin
      ok = 1'b0;
      what = {
        what,
        $sformatf(" irq=%b exp %b (status %b enable %b)", irq, mdl.irq, mdl.status, mdl.irq_en)
      };
    end
    if (wb.ack !== mdl.ack || wb.err !== mdl.err) begin
      ok = 1'b0;
      n_wb_mismatch++;
      what = {
        what,
        $sformatf(
            " ack=%b exp %b err=%b exp %b (offset %03h)", wb.ack, mdl.ack, wb.err, mdl.err, req_adr
        )
      };
    end
    if (mdl.rdata_valid && wb.ack === 1'b1) begin
      if (wb.dat_r !== mdl.rdata) begin
        ok = 1'b0;
        n_wb_mismatch++;
        if (is_act(req_adr)) begin
          n_act_bad++;
          fig[mdl.mode_ud][F_ACT_BAD]++;
        end
        what = {what, $sformatf(" read %03h = %08h exp %08h", req_adr, wb.dat_r, mdl.rdata)};
      end
      if (is_act(req_adr)) begin
        n_act_reads++;
        fig[mdl.mode_ud][F_ACT_READS]++;
      end
    end
    if (!ok) fail($sformatf("clock %0d:%s", mdl.clk, what));
  endfunction

  // The monitor, the kill check and the period figures of this clock.
  function automatic void monitor_clock();
    mon_in_t mi;
    bit any_active;
    bit pulse;
    longint unsigned mon_prev[8];
    for (int ph = 0; ph < PHASES; ph++) begin
      // Active level: the pin differs from its polarity bit.
      mi.pin[ph][SIDE_H] = (pwm_h[ph] !== mdl.pol_h[ph]);
      mi.pin[ph][SIDE_L] = (pwm_l[ph] !== mdl.pol_l[ph]);
      // The effective demand of the clock before, aligned to the pins, and
      // the delay of its run.
      mi.want[ph][SIDE_H] = (mdl.eff[ph] == DEM_HIGH);
      mi.want[ph][SIDE_L] = (mdl.eff[ph] == DEM_LOW);
      mi.dt[ph][SIDE_H] = mdl.run_d[ph];
      mi.dt[ph][SIDE_L] = mdl.run_d[ph];
      mi.judged[ph] = 1'b1;
    end
    mon_prev[0] = mon.n_overlap;
    mon_prev[1] = mon.n_gaps;
    mon_prev[2] = mon.n_gap_short;
    mon_prev[3] = mon.n_timed_on;
    mon_prev[4] = mon.n_wrong_on + mon.n_missing + mon.n_wrong_off;
    mon_prev[5] = mon.n_suppressed;
    mon_prev[6] = mon.n_width_ok + mon.n_width_bad;
    mon_prev[7] = mon.n_width_bad;
    mon.sample(mdl.clk, mi);
    fig[mdl.mode_ud][F_CLOCKS]++;
    fig[mdl.mode_ud][F_OVERLAP] += mon.n_overlap - mon_prev[0];
    fig[mdl.mode_ud][F_GAPS] += mon.n_gaps - mon_prev[1];
    fig[mdl.mode_ud][F_GAP_SHORT] += mon.n_gap_short - mon_prev[2];
    fig[mdl.mode_ud][F_TIMED] += mon.n_timed_on - mon_prev[3];
    fig[mdl.mode_ud][F_DT_BAD] += mon.n_wrong_on + mon.n_missing + mon.n_wrong_off - mon_prev[4];
    fig[mdl.mode_ud][F_SUPPRESSED] += mon.n_suppressed - mon_prev[5];
    fig[mdl.mode_ud][F_WIDTHS] += mon.n_width_ok + mon.n_width_bad - mon_prev[6];
    fig[mdl.mode_ud][F_WIDTH_BAD] += mon.n_width_bad - mon_prev[7];
    if (mdl.ev.upd_event) fig[mdl.mode_ud][F_UPD]++;
    // Kill: every output inactive in the clock after i_kill was high.
    if (kill_prev) begin
      n_kill_clocks++;
      fig[mdl.mode_ud][F_KILLS]++;
      any_active = 1'b0;
      for (int ph = 0; ph < PHASES; ph++)
      if (mi.pin[ph][SIDE_H] || mi.pin[ph][SIDE_L]) any_active = 1'b1;
      if (any_active) begin
        n_kill_viol++;
        fig[mdl.mode_ud][F_KILL_BAD]++;
        fail($sformatf("clock %0d: an output active in the clock after i_kill", mdl.clk));
      end
    end
    kill_prev = ctl.kill;
    // Half-periods between sync pulses, against the register values active
    // at the pulse that began them (Time base, Counter modes).
    pulse = (sync_zero === 1'b1) || (sync_peak === 1'b1);
    if (!mdl.run || mdl.ev.sync_load || mdl.cnt > mdl.period) begin
      half_clean = 1'b0;
      full_clean = 1'b0;
    end
    if (pulse && mdl.run) begin
      if (half_clean) begin
        n_halves++;
        fig[mdl.mode_ud][F_HALVES]++;
        if (mdl.clk - last_pulse_clk != half_expect) begin
          n_half_bad++;
          fig[mdl.mode_ud][F_HALF_BAD]++;
          fail($sformatf(
               "clock %0d: half-period of %0d clocks, expected %0d",
               mdl.clk,
               mdl.clk - last_pulse_clk,
               half_expect
               ));
        end
      end
      if (sync_zero === 1'b1) begin
        if (full_clean) begin
          n_periods++;
          fig[mdl.mode_ud][F_PERIODS]++;
          if (mdl.clk - full_start_clk != full_expect) begin
            n_period_bad++;
            fig[mdl.mode_ud][F_PERIOD_BAD]++;
            fail($sformatf(
                 "clock %0d: period of %0d clocks, expected %0d",
                 mdl.clk,
                 mdl.clk - full_start_clk,
                 full_expect
                 ));
          end
        end
        full_start_clk = mdl.clk;
        full_expect = 0;
        full_clean = 1'b1;
      end
      // The next half with the values active now.
      if (!mdl.mode_ud)
        half_expect = (sync_zero === 1'b1) ?
          longint'(mdl.period) * (mdl.psc + 1) : longint'(mdl.psc + 1);
      else half_expect = longint'(mdl.period) * (mdl.psc + 1);
      full_expect += half_expect;
      last_pulse_clk = mdl.clk;
      half_clean = 1'b1;
    end
  endfunction

  // ---------------------------------------------------------------- bus helpers
  // One process runs every Wishbone transfer of the tests, in order, and
  // checks its answer: the transfer and its checks are then built once, and
  // each call of the tests only queues its request and waits for it.
  localparam int unsigned K_PLAIN = 0;  // no check here (the model checks it)
  localparam int unsigned K_WRITE = 1;  // a write; ACK or ERR as expected
  localparam int unsigned K_EXPECT = 2;  // a read; ACK and the value under the mask
  typedef struct {
    int unsigned kind;
    bit          we;
    logic [11:0] adr;
    logic [31:0] dat;
    logic [3:0]  sel;
    bit          expect_err;
    logic [31:0] mask;
    string       what;
  } bus_op_t;
  bus_op_t                bus_q      [$];
  event                   bus_kick;
  longint unsigned        bus_issued;
  longint unsigned        bus_done;
  logic            [31:0] bus_rdata;
  logic                   bus_err;

  initial begin
    bus_issued = 0;
    bus_done   = 0;
    forever begin
      bus_op_t op;
      if (bus_q.size() == 0) @(bus_kick);
      if (bus_q.size() != 0) begin
        op = bus_q.pop_front();
        wb.wb_xfer(op.we, op.adr, op.dat, op.sel, 1'b0, bus_rdata, bus_err);
        if (op.kind == K_WRITE) begin
          chk(bus_err === op.expect_err, $sformatf(
              "write %03h = %08h: %s, expected %s",
              op.adr,
              op.dat,
              bus_err ? "ERR" : "ACK",
              op.expect_err ? "ERR" : "ACK"
              ));
        end else if (op.kind == K_EXPECT) begin
          chk(!bus_err && (bus_rdata & op.mask) === op.dat, $sformatf(
              "%s: read %03h = %08h (%s), expected %08h in %08h",
              op.what,
              op.adr,
              bus_rdata,
              bus_err ? "ERR" : "ACK",
              op.dat,
              op.mask
              ));
        end else begin
          n_checks++;
        end
        bus_done++;
      end
    end
  end

  // A transfer started in the clock of the call (or at the next edge when
  // called in the low half), returning just after the edge that ends it.
  task automatic bus_run(input bus_op_t op, output logic [31:0] rdata, output logic err);
    longint unsigned ticket = bus_issued;
    bus_issued++;
    bus_q.push_back(op);
    ->bus_kick;
    wait (bus_done > ticket);
    rdata = bus_rdata;
    err   = bus_err;
  endtask

  task automatic bus_xfer(input bit we, input logic [11:0] adr, input logic [31:0] data,
                          input logic [3:0] sel, output logic [31:0] rdata, output logic err);
    bus_run('{K_PLAIN, we, adr, data, sel, 1'b0, '0, ""}, rdata, err);
  endtask

  task automatic reg_write(input logic [11:0] adr, input logic [31:0] data,
                           input bit expect_err = 1'b0, input logic [3:0] sel = 4'hF);
    logic [31:0] unused_rdata;
    logic unused_err;
    bus_run('{K_WRITE, 1'b1, adr, data, sel, expect_err, '0, ""}, unused_rdata, unused_err);
  endtask

  // Read and compare with a value typed from the specification.
  task automatic reg_expect(input logic [11:0] adr, input logic [31:0] value, input string what,
                            input logic [31:0] mask = 32'hFFFF_FFFF);
    logic [31:0] unused_rdata;
    logic unused_err;
    bus_run('{K_EXPECT, 1'b0, adr, value, 4'hF, 1'b0, mask, what}, unused_rdata, unused_err);
  endtask

  task automatic do_reset(input int unsigned clocks);
    @(posedge clk);
    #1 rst_n = 1'b0;
    repeat (clocks) @(posedge clk);
    #1 rst_n = 1'b1;
    n_resets++;
    @(posedge clk);
  endtask

  // A reset of one clock with a read whose request is in the first clock
  // after it, compared with a value typed from the specification. The read
  // is started in the reset clock: a strobe in a reset clock gets no answer,
  // so the strobe held into the first clock after reset is the request.
  task automatic reset_read(input logic [11:0] adr, input logic [31:0] value);
    longint unsigned ticket;
    @(posedge clk);
    #1 rst_n = 1'b0;
    ticket = bus_issued;
    fork
      reg_expect(adr, value, "reset value in the first clock after reset");
    join_none
    @(posedge clk);
    #1 rst_n = 1'b1;
    n_resets++;
    @(negedge clk);
    chk(
        wb.cyc === 1'b1 && wb.stb === 1'b1 && wb.we === 1'b0 && {wb.adr, 2'b00} === adr &&
        wb.ack === 1'b0 && wb.err === 1'b0,
        $sformatf("read of %03h: no request in the first clock after reset", adr));
    wait (bus_done > ticket);
  endtask

  // Stop, program and start: mode, update select, prescaler, period, the
  // three compares, dead times, force, repetition; enable the outputs.
  task automatic setup(
      input bit updown, input int unsigned upd, input int unsigned psc, input int unsigned period,
      input int unsigned cmp_u, input int unsigned cmp_v, input int unsigned cmp_w,
      input int unsigned dt_rise, input int unsigned dt_fall, input int unsigned rep = 0,
      input int unsigned force_val = 0, input bit sync_en = 1'b0);
    logic [11:0] adr[15] = '{
        A_CTRL,
        A_OUTEN,
        A_CFG,
        A_PSC,
        A_PERIOD,
        A_CMP_U,
        A_CMP_V,
        A_CMP_W,
        A_DT_RISE,
        A_DT_FALL,
        A_FORCE,
        A_REP,
        A_CNT,
        A_OUTEN,
        A_CTRL
    };
    logic [31:0] value[15] = '{
        32'h0,
        32'h0,
        32'(updown) | (32'(upd) << 1) | (32'(sync_en) << 4),
        32'(psc),
        32'(period),
        32'(cmp_u),
        32'(cmp_v),
        32'(cmp_w),
        32'(dt_rise),
        32'(dt_fall),
        32'(force_val),
        32'(rep),
        32'h0,
        32'h1,
        32'h1
    };
    // One call site: every call of a task is built into the bench on its own.
    foreach (adr[k]) reg_write(adr[k], value[k]);
  endtask

  // ---------------------------------------------------------------- pin log
  always @(negedge clk) begin
    if (log_on) pin_log.push_back('{pwm_h, pwm_l, edge_pulse, sync_zero, sync_peak, ctl.kill});
  end

  // Logging starts with the next clock.
  task automatic log_start();
    @(negedge clk);
    #1;
    pin_log.delete();
    log_base = wb.clk_count + 1;
    log_on   = 1'b1;
  endtask

  function automatic pins_t pins_at(longint unsigned clock);
    if (clock < log_base || clock - log_base >= pin_log.size()) begin
      fail($sformatf("pin log has no clock %0d", clock));
      return '0;
    end
    return pin_log[clock-log_base];
  endfunction

  // First logged clock from 'from' on with a zero pulse.
  function automatic longint unsigned next_zero(longint unsigned from);
    for (longint unsigned k = from; k < log_base + pin_log.size(); k++)
    if (pins_at(k).zero) return k;
    fail("no zero pulse in the pin log");
    return from;
  endfunction

  // Rows of a timing diagram of the specification, from a clock with a zero
  // pulse, for every phase (all three have the same compare): one period of
  // each row, checked over several periods.
  task automatic check_diagram(input string name, input string h_row, input string l_row,
                               input string zero_row, input string peak_row, input string edge_row);
    longint unsigned start;
    int unsigned len = h_row.len();
    int unsigned bad = 0;
    pins_t p;
    log_start();
    wb.wb_wait(6 * len + 20);
    start = next_zero(log_base + 2 * len);
    for (int unsigned k = 0; k < 3 * len; k++) begin
      p = pins_at(start + k);
      for (int ph = 0; ph < PHASES; ph++) begin
        if (p.h[ph] !== (h_row[k%len] == "1") || p.l[ph] !== (l_row[k%len] == "1")) bad++;
        if (edge_row != "" && p.edg[ph] !== (edge_row[k%len] == "1")) bad++;
      end
      if (p.zero !== (zero_row[k%len] == "1") || p.peak !== (peak_row[k%len] == "1")) bad++;
      n_diagram_clocks++;
    end
    log_on = 1'b0;
    chk(bad == 0, $sformatf("diagram %s: %0d pin value(s) differ from the specification", name, bad
        ));
    $display("diagram %s: %0d clocks from clock %0d against the specification, %0d difference(s)",
             name, 3 * len, start, bad);
  endtask

  // ---------------------------------------------------------------- directed
  // The specification's timing diagrams, typed in from their steady periods.
  task automatic t_diagrams();
    // Up mode, P = 4, PSC = 0, C = 2, DT_RISE = DT_FALL = 1.
    setup(0, 0, 0, 4, 2, 2, 2, 1, 1);
    check_diagram("up P4 C2 DT1/1", "00010", "11000", "10000", "00001", "10010");
    // Up-down mode, P = 4, C = 2, DT_RISE = DT_FALL = 1.
    setup(1, 0, 0, 4, 2, 2, 2, 1, 1);
    check_diagram("up-down P4 C2 DT1/1", "01110000", "00000111", "10000000", "00001000",
                  "01000100");
    // Up-down, C = 1, DT_RISE = 2, DT_FALL = 1: the short high-side pulse.
    setup(1, 0, 0, 4, 1, 1, 1, 2, 1);
    check_diagram("up-down P4 C1 DT2/1", "00000000", "10001111", "10000000", "00001000",
                  "00001000");
    // Up mode with prescaler, P = 3, PSC = 1, C = 2, DT_RISE = 1, DT_FALL = 2.
    setup(0, 0, 1, 3, 2, 2, 2, 1, 2);
    check_diagram("up P3 PSC1 C2 DT1/2", "00011100", "11000000", "10000000", "00000010", "");
  endtask

  // Kill and enable (Output stage diagram): DT_RISE 2, the high side forced on.
  task automatic t_kill_enable();
    longint unsigned n;
    longint unsigned w;
    pins_t p;
    setup(0, 0, 0, 20, 5, 5, 5, 2, 3, 0, 32'h0000_0222);
    wb.wb_wait(10);
    log_start();
    wb.wb_wait(4);
    ctl.kill_level(1);
    wb.wb_wait(4);
    n = 0;
    for (longint unsigned k = log_base; k < log_base + pin_log.size(); k++)
      if (pins_at(k).kill) begin
        n = k;
        break;
      end
    chk(n != 0 && pins_at(n).h == 3'b111 && pins_at(n + 1).h == 3'b000 && pins_at(n + 1
        ).l == 3'b000, "kill: high sides not inactive in the clock after i_kill");
    reg_expect(A_OUTEN, 32'h0, "kill clears OUTEN.MOE");
    reg_expect(A_STATUS, 32'h2, "kill sets STATUS.KILL", 32'h0000_0106);
    reg_write(A_OUTEN, 32'h1);
    w = wb.last_req_clk;
    wb.wb_wait(6);
    chk(pins_at(w + 1).h == 3'b000 && pins_at(w + 2).h == 3'b000 && pins_at(w + 3).h == 3'b111,
        $sformatf(
        "enable: high sides %b %b %b in clocks w+1..w+3, expected 000 000 111",
        pins_at(
            w + 1
        ).h,
        pins_at(
            w + 2
        ).h,
        pins_at(
            w + 3
        ).h
        ));
    // Kill while a dead time runs, a kill of several clocks and an enable
    // write in a kill clock (refused).
    fork
      ctl.kill_level(12);
    join_none
    wb.wb_wait(3);
    reg_write(A_OUTEN, 32'h1);
    reg_expect(A_OUTEN, 32'h0, "an enable set while i_kill is high is refused");
    wb.wb_wait(12);
    reg_expect(A_STATUS, 32'h6, "STATUS.KILL and STATUS.REFUSED", 32'h0000_0106);
    reg_write(A_STATUS, 32'h6);
    reg_expect(A_STATUS, 32'h0, "STATUS cleared", 32'h0000_0106);
    reg_write(A_OUTEN, 32'h1);
    log_on = 1'b0;
  endtask

  // Register map: reset values, fields, ERR rules, byte lanes, W1C, irq.
  task automatic t_regs();
    logic [31:0] cmp_mask = (CNT_W == 16) ? 32'h1_FFFF : ((32'h1 << (CNT_W + 1)) - 1);
    logic [11:0] unmapped[8] = '{
        12'h024,
        12'h03C,
        12'h064,
        12'h07C,
        12'h0A4,
        12'h100,
        12'h800,
        12'hFFC
    };
    logic [31:0] data;
    // Reset values (Registers).
    do_reset(2);
    begin
      logic [31:0] reset_value[27] = '{
          32'h5057_0100,
          0,
          0,
          0,
          0,
          0,
          0,
          0,
          0,
          0,
          CNT_MAX,
          0,
          0,
          0,
          0,
          0,
          0,
          0,
          0,
          CNT_MAX,
          0,
          0,
          0,
          0,
          0,
          0,
          0
      };
      // MAPPED lists the offsets in the order of the register table.
      foreach (MAPPED[k]) reg_expect(MAPPED[k], reset_value[k], "reset value");
      // The same values in the first clock after reset, before the first
      // load of the active copies: one read there after each reset.
      foreach (MAPPED[k]) reset_read(MAPPED[k], reset_value[k]);
    end
    // Unmapped offsets: ERR for reads and writes.
    foreach (unmapped[k]) begin
      bus_xfer(1'b0, unmapped[k], '0, 4'hF, data, resp_err_g);
      chk(resp_err_g === 1'b1 && data === 32'h0, $sformatf(
          "read of unmapped %03h not ERR", unmapped[k]));
      reg_write(unmapped[k], 32'hFFFF_FFFF, 1'b1);
    end
    // Read-only registers: a write is ERR and changes nothing.
    reg_write(A_ID, 32'h0, 1'b1);
    for (logic [11:0] a = A_PSC_ACT; a <= A_REP_CNT; a += 12'h004)
      reg_write(a, 32'hFFFF_FFFF, 1'b1);
    reg_expect(A_ID, 32'h5057_0100, "ID after a write");
    reg_expect(A_PERIOD_ACT, CNT_MAX, "PERIOD_ACT after a write");
    // Fields: all ones, read back through each register's mask.
    reg_write(A_CFG, 32'hFFFF_FFFF, 1'b1);  // UPD = 3
    reg_write(A_CFG, 32'hFFFF_FFFB);
    reg_expect(A_CFG, 32'h13, "CFG fields");
    reg_write(A_CFG, 32'h0000_0004);
    reg_expect(A_CFG, 32'h04, "CFG UPD = 2");
    begin
      logic [11:0] field_adr[12] = '{
          A_POL,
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
          A_FORCE
      };
      logic [31:0] field_mask[12] = '{
          32'h77,
          32'h7,
          32'h8000_0000 | CNT_MAX,
          32'h8000_0000 | CNT_MAX,
          32'hFF,
          CNT_MAX,
          cmp_mask,
          cmp_mask,
          cmp_mask,
          DT_MAX,
          DT_MAX,
          32'h333
      };
      foreach (field_adr[k]) begin
        reg_write(field_adr[k], 32'hFFFF_FFFF);
        reg_expect(field_adr[k], field_mask[k], "fields read back through the register's mask");
      end
    end
    reg_write(A_REP, 32'hFFFF_FFFF);
    reg_expect(A_REP, 32'hFF, "REP fields");
    // Stopped: the active copies follow their shadows.
    reg_expect(A_PSC_ACT, 32'hFF, "PSC_ACT stopped");
    reg_expect(A_CMP_W_ACT, cmp_mask, "CMP_W_ACT stopped");
    reg_expect(A_DT_FALL_ACT, DT_MAX, "DT_FALL_ACT stopped");
    reg_expect(A_FORCE_ACT, 32'h333, "FORCE_ACT stopped");
    reg_expect(A_REP_CNT, 32'hFF, "REP_CNT copies REP while stopped");
    // Byte lanes and the PERIOD rule after the merge.
    reg_write(A_PERIOD, 32'h0000_0012, 1'b0, 4'b0001);
    reg_expect(A_PERIOD, (CNT_MAX & 32'hFF00) | 32'h12, "PERIOD low byte");
    reg_write(A_PERIOD, 32'h0000_0000, 1'b0, 4'b0000);
    reg_write(A_PERIOD, 32'h0000_0000, (CNT_W == 8), 4'b0001);
    reg_write(A_PERIOD, 32'h0000_0012);
    reg_write(A_PERIOD, 32'h0000_0000, 1'b1, 4'b0001);
    reg_write(A_PERIOD, 32'hFFFF_0000, 1'b1);
    reg_expect(A_PERIOD, 32'h12, "PERIOD after refused writes");
    reg_write(A_CMP_U, 32'h00AB_CD00, 1'b0, 4'b0110);
    reg_expect(A_CMP_U, (cmp_mask & 32'hFF) | (32'h00AB_CD00 & cmp_mask), "CMP_U middle lanes");
    reg_write(A_FORCE, 32'h0000_0100, 1'b0, 4'b0010);
    reg_expect(A_FORCE, 32'h133, "FORCE byte 1");
    // Running: CFG and CNT are ERR, and CFG UPD = 3 always; POL with MOE.
    reg_write(A_FORCE, 32'h0);
    reg_write(A_CTRL, 32'h1);
    reg_write(A_CFG, 32'h0, 1'b1);
    reg_write(A_CNT, 32'h5, 1'b1);
    reg_write(A_CTRL, 32'h0);
    reg_write(A_CFG, 32'h6, 1'b1);
    reg_write(A_OUTEN, 32'h1);
    reg_write(A_POL, 32'h0, 1'b1);
    reg_expect(A_POL, 32'h77, "POL after a refused write");
    reg_write(A_OUTEN, 32'h0, 1'b0, 4'b1110);
    reg_expect(A_OUTEN, 32'h1, "OUTEN write without byte 0");
    reg_write(A_OUTEN, 32'h0);
    reg_write(A_POL, 32'h0);
    // Status: W1C, KILL_IN, the clear losing against a present event, irq.
    reg_write(A_IRQ_EN, 32'h7);
    fork
      ctl.kill_level(30);
    join_none
    wb.wb_wait(4);
    reg_expect(A_STATUS, 32'h102, "STATUS.KILL and KILL_IN while i_kill is high");
    reg_write(A_STATUS, 32'h2);
    reg_expect(A_STATUS, 32'h102, "STATUS.KILL not cleared while i_kill is high");
    chk(irq === 1'b1, "o_irq with STATUS.KILL enabled");
    reg_write(A_OUTEN, 32'h1);
    wb.wb_wait(30);
    reg_expect(A_STATUS, 32'h6, "STATUS after the kill");
    reg_write(A_STATUS, 32'h6, 1'b0, 4'b1110);
    reg_expect(A_STATUS, 32'h6, "STATUS write without byte 0");
    reg_write(A_STATUS, 32'h4);
    reg_expect(A_STATUS, 32'h2, "STATUS.REFUSED cleared");
    reg_write(A_IRQ_EN, 32'h1);
    wb.wb_wait(1);
    chk(irq === 1'b0, "o_irq with STATUS.KILL not enabled");
    reg_write(A_STATUS, 32'h7);
    reg_expect(A_STATUS, 32'h0, "STATUS cleared");
    // Update events set STATUS.UPD.
    setup(0, 0, 0, 5, 2, 3, 4, 1, 1, 2);
    wb.wb_wait(40);
    reg_expect(A_STATUS, 32'h1, "STATUS.UPD after update events");
    chk(irq === 1'b1, "o_irq with STATUS.UPD enabled");
    reg_write(A_IRQ_EN, 32'h0);
    wb.wb_wait(1);
    chk(irq === 1'b0, "o_irq after the enable is cleared");
  endtask


  // Sync loads, forces, stop and CNT loads, loads above the period, updates
  // at zero, peak and both with a repetition count, writes in the update
  // event clock, and reset while running.
  task automatic t_loads_updates();
    // Sync load while running and stopped, PHASE with each direction.
    for (int ud = 0; ud < 2; ud++) begin
      setup(ud, 0, 2, 9, 3, 5, 7, 2, 1);
      reg_write(A_CFG, 32'h0, 1'b1);  // running
      reg_write(A_CTRL, 32'h0);
      reg_write(A_CFG, 32'(ud) | 32'h10);
      reg_write(A_PHASE, 32'h8000_0004);
      reg_write(A_CTRL, 32'h1);
      repeat (6) begin
        wb.wb_wait($urandom_range(40, 3));
        ctl.sync_pulse();
      end
      reg_write(A_PHASE, 32'h0000_0020);  // above the period
      ctl.sync_pulse();
      wb.wb_wait(60);
      reg_write(A_PHASE, 32'h8000_0020);
      ctl.sync_pulse();
      wb.wb_wait(60);
      reg_write(A_CTRL, 32'h0);
      ctl.sync_pulse();
      wb.wb_wait(3);
      reg_write(A_CNT, 32'h0000_0030);  // above the period, up
      reg_write(A_CTRL, 32'h1);
      wb.wb_wait(80);
      reg_write(A_CTRL, 32'h0);
      reg_write(A_CNT, 32'h8000_0030);  // above the period, down
      reg_write(A_CTRL, 32'h1);
      wb.wb_wait(200);
    end
    // A sync pulse in tick clocks (PSC 0: every clock is a tick).
    setup(1, 2, 0, 6, 2, 3, 4, 1, 1);
    reg_write(A_CTRL, 32'h0);
    reg_write(A_CFG, 32'h15);
    reg_write(A_PHASE, 32'h0000_0001);
    reg_write(A_CTRL, 32'h1);
    repeat (20) begin
      wb.wb_wait($urandom_range(9, 1));
      ctl.sync_pulse();
    end
    // Forces: each value and each change while running.
    setup(1, 0, 0, 12, 4, 6, 8, 3, 2);
    for (int from = 0; from < 4; from ++) begin
      for (int to = 0; to < 4; to++) begin
        reg_write(A_FORCE, 32'(from) | (32'(to) << 4) | (32'((from + to) % 4) << 8));
        wb.wb_wait(30);
        reg_write(A_FORCE, 32'(to) | (32'(from) << 4) | (32'((to + 1) % 4) << 8));
        wb.wb_wait(30);
      end
    end
    // Updates: each selection with REP, PERIOD larger and smaller, the write
    // in the update event clock itself.
    for (int mode_upd = 0; mode_upd < 4; mode_upd++) begin
      setup(mode_upd != 0, (mode_upd == 0) ? 0 : mode_upd - 1, 1, 6, 2, 3, 7, 1, 2, mode_upd % 3);
      for (int k = 0; k < 6; k++) begin
        reg_write(A_PERIOD, 32'((k % 2) ? 3 + k : 9 + k));
        reg_write(A_CMP_V, 32'(k + 1));
        wait_upd_next();
        reg_write(A_CMP_U, 32'(k + 2));
        reg_write(A_PSC, 32'(k % 3));
        wb.wb_wait($urandom_range(30, 1));
      end
      wb.wb_wait(80);
    end
    // 0 % and 100 % in both modes: steady outputs, no edge.
    for (int ud = 0; ud < 2; ud++) begin
      setup(ud, 0, 0, 8, 0, 8, 9, 2, 2);
      wb.wb_wait(60);
      setup(ud, 0, 3, 8, 200, 0, 8, 2, 2);
      wb.wb_wait(100);
    end
    // Reset while running with outputs active.
    setup(0, 0, 0, 10, 4, 5, 6, 1, 1);
    wb.wb_wait(17);
    do_reset(1);
    setup(1, 1, 0, 10, 4, 5, 6, 1, 1);
    wb.wb_wait(23);
    do_reset(3);
  endtask

  // Wait until the model's next clock is an update event; the request of
  // the next bus call is then in that clock.
  task automatic wait_upd_next();
    int unsigned waited = 0;
    do begin
      @(negedge clk);
      #1;
      waited++;
    end while (!upd_next && waited < 100000);
    chk(upd_next, "no update event came");
  endtask

  task automatic t_directed();
    t_diagrams();
    t_kill_enable();
    t_regs();
    t_loads_updates();
  endtask

  // ---------------------------------------------------------------- sweep
  // Steady runs at several periods, prescalers, compares and dead times in
  // both modes: pulse widths against the specification's formulas (Compare
  // and reference, Dead-time generator), on the pins.
  task automatic sweep_point(input bit updown, input int unsigned psc, input int unsigned period,
                             input int unsigned cmp, input int unsigned dt_rise,
                             input int unsigned dt_fall);
    longint unsigned t_clocks;
    longint unsigned ref_high;
    longint unsigned h_expect;
    longint unsigned l_expect;
    longint unsigned start;
    int unsigned bad = 0;
    int unsigned cmp_v;
    setup(updown, 0, psc, period, cmp, cmp, cmp, dt_rise, dt_fall);
    t_clocks = updown ? 2 * longint'(period) * (psc + 1) : (longint'(period) + 1) * (psc + 1);
    if (updown) ref_high = 2 * longint'((cmp < period) ? cmp : period) * (psc + 1);
    else ref_high = longint'((cmp < period + 1) ? cmp : period + 1) * (psc + 1);
    h_expect = (ref_high > dt_rise) ? ref_high - dt_rise : 0;
    l_expect = (t_clocks - ref_high > dt_fall) ? t_clocks - ref_high - dt_fall : 0;
    if (ref_high == t_clocks) h_expect = t_clocks;  // always on: no edge
    if (ref_high == 0) l_expect = t_clocks;
    log_start();
    wb.wb_wait(3 * t_clocks + 3 * (dt_rise + dt_fall) + 20);
    start = next_zero(log_base + t_clocks + dt_rise + dt_fall + 4);
    for (int ph = 0; ph < PHASES; ph++) begin
      longint unsigned h_on = 0;
      longint unsigned l_on = 0;
      int unsigned edges = 0;
      for (longint unsigned k = start; k < start + t_clocks; k++) begin
        pins_t pk = pins_at(k);
        if (pk.h[ph]) h_on++;
        if (pk.l[ph]) l_on++;
        if (pk.edg[ph]) edges++;
      end
      n_formula++;
      if (h_on != h_expect || l_on != l_expect ||
          ((ref_high == 0 || ref_high == t_clocks) && edges != 0)) begin
        n_formula_bad++;
        bad++;
        fail($sformatf(
             "sweep %s P %0d PSC %0d C %0d DT %0d/%0d phase %0d: high %0d low %0d clocks (%0d edges) in %0d, expected %0d and %0d",
             updown ? "up-down" : "up",
             period,
             psc,
             cmp,
             dt_rise,
             dt_fall,
             ph,
             h_on,
             l_on,
             edges,
             t_clocks,
             h_expect,
             l_expect
             ));
      end
    end
    log_on = 1'b0;
  endtask

  task automatic t_sweep();
    int unsigned pmax = (CNT_W >= 9) ? 300 : CNT_MAX;
    int unsigned periods[6] = '{1, 2, 5, 17, 64, pmax};
    int unsigned n_points = 0;
    for (int ud = 0; ud < 2; ud++) begin
      foreach (periods[pi]) begin
        int unsigned p = periods[pi];
        int unsigned cmps[6] = '{0, 1, p / 2, p, p + 1, (p > 2) ? p - 1 : 1};
        for (int ci = 0; ci < 6; ci++) begin
          int unsigned psc = (pi + ci) % 3;
          int unsigned dtr = (ci * 3 + pi) % 7;
          int unsigned dtf = (ci + 2 * pi) % 5;
          if (p == pmax && ci > 2) continue;
          sweep_point(ud, psc, p, cmps[ci], dtr, dtf);
          n_points++;
        end
      end
      // Dead time at and around the reference width.
      sweep_point(ud, 0, 10, 3, 6, 2);
      sweep_point(ud, 0, 10, 3, 5, 2);
      sweep_point(ud, 0, 10, 3, 7, 2);
      sweep_point(ud, 1, 10, 7, 2, 8);
      sweep_point(ud, 0, 40, 20, 39, 1);
      n_points += 5;
    end
    // The widest dead time.
    sweep_point(0, 0, (CNT_MAX < 2000) ? CNT_MAX : 2000, 1500 % CNT_MAX, DT_MAX, DT_MAX);
    $display("sweep: %0d points, %0d width checks, %0d mismatch(es)", n_points + 1, n_formula,
             n_formula_bad);
  endtask

  // ---------------------------------------------------------------- drift
  // 1,000 periods and more in each mode: every zero pulse exactly k periods
  // after the first, and every high-side turn-on of phase U too.
  task automatic drift_run(input bit updown, input int unsigned psc, input int unsigned period,
                           input int unsigned cmp, input int unsigned dt);
    longint unsigned t_clocks;
    longint unsigned first_zero;
    longint unsigned first_on;
    longint unsigned k_zero = 0;
    longint unsigned k_on = 0;
    longint unsigned dev;
    int unsigned bad = 0;
    setup(updown, 0, psc, period, cmp, cmp, cmp, dt, dt);
    t_clocks = updown ? 2 * longint'(period) * (psc + 1) : (longint'(period) + 1) * (psc + 1);
    wb.wb_wait(2 * t_clocks);
    log_start();
    wb.wb_wait(1005 * t_clocks);
    first_zero = 0;
    first_on   = 0;
    for (longint unsigned k = log_base + 1; k < log_base + pin_log.size(); k++) begin
      pins_t pk = pins_at(k);
      pins_t pk_prev = pins_at(k - 1);
      if (pk.zero) begin
        if (first_zero == 0) first_zero = k;
        dev = (k - first_zero > k_zero * t_clocks) ? k - first_zero - k_zero * t_clocks :
            k_zero * t_clocks - (k - first_zero);
        if (dev > drift_max) drift_max = dev;
        if (dev != 0) bad++;
        k_zero++;
      end
      if (pk.h[0] && !pk_prev.h[0]) begin
        if (first_on == 0) first_on = k;
        dev = (k - first_on > k_on * t_clocks) ? k - first_on - k_on * t_clocks :
            k_on * t_clocks - (k - first_on);
        if (dev > drift_max) drift_max = dev;
        if (dev != 0) bad++;
        k_on++;
      end
    end
    n_formula += 2;
    if (bad != 0 || k_zero < 1001 || k_on < 1001) begin
      n_formula_bad++;
      fail($sformatf(
           "drift %s: %0d zero pulses, %0d turn-ons, %0d off the period of %0d clocks",
           updown ? "up-down" : "up",
           k_zero,
           k_on,
           bad,
           t_clocks
           ));
    end
    drift_periods += (k_zero > 0) ? k_zero - 1 : 0;
    $display(
        "drift %s P %0d PSC %0d: %0d periods of %0d clocks, %0d turn-ons, largest deviation %0d clocks",
        updown ? "up-down" : "up", period, psc, (k_zero > 0) ? k_zero - 1 : 0, t_clocks, k_on,
        drift_max);
    log_on = 1'b0;
  endtask

  task automatic t_drift();
    drift_run(0, 1, 10, 4, 3);
    drift_run(1, 2, 7, 3, 2);
    drift_run(1, 0, 33, 20, 5);
    $display(
        "TARGET no drift over 1,000 periods (CNT_W %0d, DT_W %0d): %0d clocks largest deviation over %0d periods (target 0)",
        CNT_W, DT_W, drift_max, drift_periods);
  endtask

  // ---------------------------------------------------------------- random
  bit sync_random;

  initial begin
    sync_random = 1'b0;
    forever begin
      @(posedge clk);
      if (sync_random) begin
        repeat ($urandom_range(3000, 100)) @(posedge clk);
        if (sync_random) ctl.sync_pulse();
      end
    end
  end

  function automatic int unsigned rand_cmp(int unsigned p);
    case ($urandom_range(
        9
    ))
      0: return 0;
      1: return p;
      2: return p + 1;
      3: return $urandom_range(1 << (CNT_W + 1)) & ((1 << (CNT_W + 1)) - 1);
      4: return 1;
      default: return $urandom_range(p + 1);
    endcase
  endfunction

  function automatic int unsigned rand_period();
    case ($urandom_range(
        19
    ))
      0: return 1;
      1: return CNT_MAX;
      2, 3, 4, 5, 6: return $urandom_range(7, 2);
      default: return $urandom_range((CNT_MAX < 120) ? CNT_MAX : 120, 8);
    endcase
  endfunction

  function automatic int unsigned rand_dt();
    case ($urandom_range(
        9
    ))
      0: return 0;
      1: return $urandom_range(DT_MAX);
      2: return DT_MAX;
      default: return $urandom_range(12);
    endcase
  endfunction

  function automatic int unsigned rand_psc(int unsigned period);
    if (period > 1000) return 0;
    case ($urandom_range(
        9
    ))
      0: return 255;
      1, 2: return $urandom_range(4, 1);
      default: return 0;
    endcase
  endfunction

  function automatic logic [3:0] rand_sel();
    if ($urandom_range(9) != 0) return 4'hF;
    return 4'($urandom_range(15));
  endfunction

  // One random bus access; ERR or ACK is the model's to decide.
  task automatic rand_access(input int unsigned period);
    logic [11:0] adr;
    logic [31:0] data;
    logic [31:0] rdata;
    logic resp_err;
    bit write = 1'b1;
    int unsigned pick = $urandom_range(99);
    data = $urandom;
    if (pick < 30) begin
      adr  = (pick < 10) ? A_CMP_U : ((pick < 20) ? A_CMP_V : A_CMP_W);
      data = rand_cmp(mdl.period_sh);
    end else if (pick < 36) begin
      adr  = A_PERIOD;
      data = $urandom_range(9) == 0 ? 0 : rand_period();
    end else if (pick < 40) begin
      adr  = A_PSC;
      data = rand_psc(mdl.period_sh);
    end else if (pick < 46) begin
      adr  = ($urandom_range(1) != 0) ? A_DT_RISE : A_DT_FALL;
      data = rand_dt();
    end else if (pick < 50) begin
      adr  = A_FORCE;
      data = ($urandom_range(2) == 0) ? 0 : $urandom;
    end else if (pick < 52) begin
      adr  = A_REP;
      data = $urandom_range(3);
    end else if (pick < 64) begin
      write = 1'b0;
      adr   = MAPPED[$urandom_range(26)];
    end else if (pick < 68) begin
      adr  = A_STATUS;
      data = $urandom_range(7);
    end else if (pick < 70) begin
      adr = A_IRQ_EN;
    end else if (pick < 74) begin
      adr  = A_OUTEN;
      data = ($urandom_range(3) == 0) ? 0 : 1;
    end else if (pick < 76) begin
      adr = A_POL;
    end else if (pick < 79) begin
      adr  = A_CFG;
      data = $urandom_range(31);
    end else if (pick < 82) begin
      adr  = A_CNT;
      data = {1'($urandom_range(1)), 31'($urandom_range(period + 3))};
    end else if (pick < 85) begin
      adr  = A_PHASE;
      data = {1'($urandom_range(1)), 31'($urandom_range(period + 2))};
    end else if (pick < 90) begin
      adr  = A_CTRL;
      data = ($urandom_range(2) == 0) ? 0 : 1;
    end else if (pick < 95) begin
      adr   = 12'($urandom_range(4095)) & 12'hFFC;
      write = $urandom_range(1);
    end else begin
      adr = (pick < 97) ? A_ID : 12'h080 + 12'(4 * $urandom_range(8));
    end
    if (write) begin
      bus_xfer(1'b1, adr, data, rand_sel(), rdata, resp_err);
      n_wr_random++;
    end else begin
      bus_xfer(1'b0, adr, '0, 4'hF, rdata, resp_err);
      n_rd_random++;
    end
    if (resp_err) n_err_random++;
  endtask

  task automatic t_random();
    int unsigned rounds = 40;
    int unsigned period;
    void'($value$plusargs("rounds=%d", rounds));
    for (int unsigned r = 0; r < rounds; r++) begin
      int unsigned clocks;
      int unsigned gap_max;
      longint unsigned round_end;
      if ($urandom_range(7) == 0) do_reset($urandom_range(3, 1));
      period = rand_period();
      reg_write(A_OUTEN, 32'h0);
      reg_write(A_POL, $urandom);
      reg_write(A_IRQ_EN, $urandom);
      reg_write(A_PHASE, {1'($urandom_range(1)), 31'($urandom_range(period + 1))});
      setup($urandom_range(1), $urandom_range(2), rand_psc(period), period, rand_cmp(period),
            rand_cmp(period), rand_cmp(period), rand_dt(), rand_dt(), ($urandom_range(3
            ) == 0) ? $urandom_range(3) : 0, ($urandom_range(4) == 0) ? $urandom : 0,
            $urandom_range(1));
      if ($urandom_range(1) != 0) reg_write(A_CFG, 32'h0, 1'b1);
      ctl.random_kill = ($urandom_range(2) == 0);
      ctl.kill_gap_min = 300;
      ctl.kill_gap_max = 6000;
      ctl.kill_len_max = ($urandom_range(1) != 0) ? 1 : 40;
      sync_random = ($urandom_range(2) == 0);
      clocks = $urandom_range(30000, 3000);
      gap_max = ($urandom_range(1) != 0) ? 8 : 300;
      round_end = wb.clk_count + clocks;
      while (wb.clk_count < round_end) begin
        wb.wb_wait($urandom_range(gap_max));
        rand_access(period);
        // Enable the outputs again after a kill, now and then.
        if (!mdl.moe && $urandom_range(3) == 0) reg_write(A_OUTEN, 32'h1, 1'b0);
      end
      ctl.random_kill = 1'b0;
      sync_random = 1'b0;
    end
    $display("random: %0d rounds", rounds);
  endtask

  // ---------------------------------------------------------------- run
  initial begin
    longint unsigned limit = 4_000_000;
    void'($value$plusargs("max_clocks=%d", limit));
    repeat (limit) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d clocks", limit);
  end

  initial begin
    int unsigned seed = 1;
    n_checks = 0;
    n_clock_checks = 0;
    n_fail = 0;
    kill_prev = 1'b0;
    n_kill_clocks = 0;
    n_kill_active = 0;
    n_kill_viol = 0;
    half_clean = 1'b0;
    full_clean = 1'b0;
    n_halves = 0;
    n_half_bad = 0;
    n_periods = 0;
    n_period_bad = 0;
    n_pin_mismatch = 0;
    n_wb_mismatch = 0;
    n_act_reads = 0;
    n_act_bad = 0;
    n_shadow_wr_running = 0;
    n_upd_events = 0;
    n_wr_random = 0;
    n_rd_random = 0;
    n_err_random = 0;
    n_resets = 0;
    foreach (fig[m, f]) fig[m][f] = 0;
    log_on = 1'b0;
    log_base = 0;
    upd_next = 1'b0;
    n_formula = 0;
    n_formula_bad = 0;
    n_diagram_clocks = 0;
    drift_max = 0;
    drift_periods = 0;
    req_adr = '0;
    req_we = 1'b0;
    trace_from = 1;
    trace_to = 0;
    test_name = "directed";
    void'($value$plusargs("trace_from=%d", trace_from));
    void'($value$plusargs("trace_to=%d", trace_to));
    void'($value$plusargs("test=%s", test_name));
    if ($value$plusargs("seed=%d", seed)) process::self().srandom(seed);
    mon   = new("monitor");
    rst_n = 1'b0;
    mdl   = new();
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    @(posedge clk);
    case (test_name)
      "directed": t_directed();
      "diagrams": t_diagrams();
      "regs": t_regs();
      "sweep": t_sweep();
      "drift": t_drift();
      "random": t_random();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    ctl.random_kill = 1'b0;
    wb.wb_wait(8);
    report();
    $finish;
  end

  function automatic void report();
    int unsigned wb_problems;
    mon.print_figures();
    wb_problems = u_wb_checker.report();
    chk(wb_problems == 0, "Wishbone protocol checker found problems");
    $display(
        "checks: %0d clocks compared against the model, %0d pin mismatch(es), %0d bus mismatch(es); %0d resets",
        n_clock_checks, n_pin_mismatch, n_wb_mismatch, n_resets);
    $display("random bus: %0d writes, %0d reads, %0d ERR; %0d update events", n_wr_random,
             n_rd_random, n_err_random, n_upd_events);
    for (int m = 0; m < 2; m++) begin
      string mode_name = (m == 0) ? "up" : "up-down";
      $display(
          "TARGET no overlap (%s, %s mode, CNT_W %0d, DT_W %0d): %0d violation(s): %0d overlap(s), %0d gap(s) shorter than the dead time in %0d gaps, %0d clocks (target 0)",
          test_name, mode_name, CNT_W, DT_W, fig[m][F_OVERLAP] + fig[m][F_GAP_SHORT],
          fig[m][F_OVERLAP], fig[m][F_GAP_SHORT], fig[m][F_GAPS], fig[m][F_CLOCKS]);
      $display(
          "TARGET dead time exact (%s, %s mode, CNT_W %0d, DT_W %0d): %0d mismatch(es) in %0d turn-ons timed, %0d short runs suppressed (target 0)",
          test_name, mode_name, CNT_W, DT_W, fig[m][F_DT_BAD], fig[m][F_TIMED],
          fig[m][F_SUPPRESSED]);
      $display(
          "TARGET duty and period exact (%s, %s mode, CNT_W %0d, DT_W %0d): %0d mismatch(es): %0d pin clocks off the model, %0d of %0d half-periods and %0d of %0d periods off the specification's period, %0d of %0d pulse widths not the run minus its dead time (target 0)",
          test_name, mode_name, CNT_W, DT_W,
          fig[m][F_PIN_BAD] + fig[m][F_HALF_BAD] + fig[m][F_PERIOD_BAD] + fig[m][F_WIDTH_BAD],
          fig[m][F_PIN_BAD], fig[m][F_HALF_BAD], fig[m][F_HALVES], fig[m][F_PERIOD_BAD],
          fig[m][F_PERIODS], fig[m][F_WIDTH_BAD], fig[m][F_WIDTHS]);
      $display(
          "TARGET updates only at the update event (%s, %s mode, CNT_W %0d, DT_W %0d): %0d mid-period change(s) of an active copy in %0d active-copy reads, %0d update events (target 0)",
          test_name, mode_name, CNT_W, DT_W, fig[m][F_ACT_BAD], fig[m][F_ACT_READS], fig[m][F_UPD]);
      $display(
          "TARGET kill (%s, %s mode, CNT_W %0d, DT_W %0d): %0d clock(s) with an output active after i_kill in %0d kill clocks (target 0)",
          test_name, mode_name, CNT_W, DT_W, fig[m][F_KILL_BAD], fig[m][F_KILLS]);
    end
    if (n_formula != 0)
      $display(
          "TARGET on-time and period from the registers (%s, CNT_W %0d, DT_W %0d): %0d mismatch(es) in %0d steady checks (target 0)",
          test_name,
          CNT_W,
          DT_W,
          n_formula_bad,
          n_formula
      );
    $display("figures: %0d shadow writes while running", n_shadow_wr_running);
    chk(mon.problems() == 0, $sformatf("gate monitor: %0d problem(s)", mon.problems()));
    if (n_clock_checks == 0) fail("no checks ran");
    if (n_fail == 0) $display("TEST PASSED: %s, %0d checks", test_name, n_checks + n_clock_checks);
    else $display("TEST FAILED: %s, %0d mismatch(es)", test_name, n_fail);
  endfunction

endmodule
