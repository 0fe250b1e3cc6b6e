// Drive system test: the host model drives hb_bridge, whose Wishbone master
// reaches pw_pwm, ot_trip and as_adc_seq through a bench address decoder; the
// blocks are wired as the drive wires them, SPI ADC models answer the chip
// selects, and ribbon_trace watches the host bus. Expected figures come from
// the five specifications (the comments name the sections).
module tb_drive_sys;
  import hbus_host_pkg::*;
  /* verilator lint_off BLKSEQ */
  localparam int unsigned HALF = 10;
  localparam int unsigned ERROR_STOP = 20;
  localparam longint unsigned WATCHDOG_CLOCKS = 200_000;
  // hb_bridge: 32-bit host words, 12 word-address bits (16 KiB of Wishbone
  // byte addresses from WB_BASE 0: the three 4 KiB windows and an unmapped
  // one); posted writes at the default depth (hb_bridge specification,
  // Parameters; Address and lane steering: badr = WB_BASE + 4 x address).
  localparam int unsigned DATA_W = 32;
  localparam int unsigned ADDR_W = 12;
  localparam logic [31:0] ERR_VALUE = 32'hDEAD_BEEF;
  localparam logic [7:0] WB_TIMEOUT = 8'd16;
  // Bench address map: word-address bases of the windows.
  localparam int unsigned PW_WORD = 'h000;
  localparam int unsigned OT_WORD = 'h400;
  localparam int unsigned AS_WORD = 'h800;
  localparam int unsigned NONE_WORD = 'hC00;
  localparam int unsigned RT_DEPTH = 64;
  localparam int unsigned CS_N = 4;
  localparam int unsigned SEQ_LEN = 4;

  // pw_pwm (pw_pwm specification, Registers): up-down, P = 250, PSC 0, so a
  // period of 2 x P = 500 clocks; compares 60, 125, 190, dead times 3.
  localparam logic [11:0] PW_ID = 12'h000;
  localparam logic [11:0] PW_CTRL = 12'h004;
  localparam logic [11:0] PW_OUTEN = 12'h008;
  localparam logic [11:0] PW_CFG = 12'h00C;
  localparam logic [11:0] PW_POL = 12'h010;
  localparam logic [11:0] PW_STATUS = 12'h014;
  localparam logic [11:0] PW_PERIOD = 12'h044;
  localparam logic [11:0] PW_CMP_U = 12'h048;
  localparam logic [11:0] PW_CMP_V = 12'h04C;
  localparam logic [11:0] PW_CMP_W = 12'h050;
  localparam logic [11:0] PW_DT_RISE = 12'h054;
  localparam logic [11:0] PW_DT_FALL = 12'h058;
  localparam int unsigned PWM_PERIOD = 500;
  // Polarity: high side V and low side W active low.
  localparam logic [2:0] POL_H = 3'b010;
  localparam logic [2:0] POL_L = 3'b100;
  // ot_trip (ot_trip specification, Register map).
  localparam logic [11:0] OT_ID = 12'h000;
  localparam logic [11:0] OT_CTRL = 12'h004;
  localparam logic [11:0] OT_IRQ_EN = 12'h008;
  localparam logic [11:0] OT_STATUS = 12'h010;
  localparam logic [11:0] OT_CAUSE = 12'h014;
  localparam logic [11:0] OT_LIVE = 12'h018;
  localparam logic [11:0] OT_FIRST = 12'h01C;
  localparam logic [11:0] OT_TRIP_CNT = 12'h020;
  // as_adc_seq (as_adc_seq specification, Registers).
  localparam logic [11:0] AS_ID = 12'h000;
  localparam logic [11:0] AS_CTRL = 12'h004;
  localparam logic [11:0] AS_STATUS = 12'h00C;
  localparam logic [11:0] AS_IRQ_EN = 12'h010;
  localparam logic [11:0] AS_SEQ_CFG = 12'h014;
  localparam logic [11:0] AS_SPI_CFG = 12'h018;
  localparam logic [11:0] AS_SPI_TIME = 12'h01C;
  localparam logic [11:0] AS_DELAY = 12'h020;
  localparam logic [11:0] AS_FORMAT = 12'h024;
  localparam logic [11:0] AS_SEQ_COUNT = 12'h028;
  localparam logic [11:0] AS_OVR_COUNT = 12'h02C;
  localparam logic [11:0] AS_LIMIT_FLAGS = 12'h030;
  localparam logic [11:0] AS_ENTRY = 12'h100;
  localparam logic [11:0] AS_RESULT = 12'h200;
  // SPI: mode 0, DIV 1, 16-bit frames, SETUP = HOLD = QUIET = 1, DELAY 10.
  // H = 2, SU = HD = Q = 2, N = 16 (SPI master, Frame).
  localparam int unsigned DIV = 1;
  localparam int unsigned SETUP = 1;
  localparam int unsigned HOLD = 1;
  localparam int unsigned QUIET = 1;
  localparam int unsigned FRAME_BITS = 16;
  localparam int unsigned SEQ_DELAY = 10;
  localparam int unsigned H = DIV + 1;
  localparam int unsigned SU = SETUP + 1;
  localparam int unsigned HD = HOLD + 1;
  localparam int unsigned Q = QUIET + 1;
  // T_frame = SU + (2N - 1) x H + HD + Q (SPI master, Frame).
  localparam int unsigned T_FRAME = SU + (2 * FRAME_BITS - 1) * H + HD + Q;
  // Trigger in clock t: first CS fall in t + 3 + DELAY (Trigger to first CS
  // edge).
  localparam int unsigned LOCK = 3 + SEQ_DELAY;
  // Receive word complete F = C + SU + (2N - 1) x H + 2 in CPHA 0, o_limit
  // from F + 3 (Sequence timing; Result path).
  localparam int unsigned CS_TO_LIMIT = SU + (2 * FRAME_BITS - 1) * H + 2 + 3;
  // o_limit (i_ext) high in clock k: o_trip in k + 1 (ot_trip, Other
  // latencies); i_kill high in clock n: all six outputs inactive in n + 1
  // (pw_pwm, Latencies).
  localparam int unsigned LIMIT_TO_TRIP = 1;
  localparam int unsigned TRIP_TO_PINS = 1;
  // Results: 12-bit codes in frame bits 11:0, the channel in 15:12 (the ADC
  // model's command layout); windows LO 0x100, HI 0xE00.
  localparam logic [15:0] WIN_LO = 16'h0100;
  localparam logic [15:0] WIN_HI = 16'h0E00;
  localparam logic [11:0] BAD_VALUE = 12'hF3C;
  localparam int unsigned BAD_ENTRY = 1;
  // ribbon_trace (ribbon-trace specification, Registers).
  localparam logic [11:0] RT_CTRL = 12'h010;
  localparam logic [11:0] RT_STATUS = 12'h014;
  localparam logic [11:0] RT_STAT_CYCLES = 12'h060;
  localparam logic [11:0] RT_STAT_VIOL_CYCLES = 12'h064;
  localparam logic [11:0] RT_STAT_VIOL_OR = 12'h068;
  localparam logic [11:0] RT_WINDOW = 12'h800;
  localparam logic [2:0] RT_K_READ = 3'd0;
  localparam logic [2:0] RT_K_WRITE = 3'd1;
  localparam logic [2:0] RT_S_STOPPED = 3'd4;
  localparam int unsigned RT_L_TO = 64;

  // ---------------------------------------------------------------- clock, pins
  logic clk;
  initial clk = 1'b0;
  always #(HALF) clk = ~clk;

  logic              rst_n;
  logic              hb_rdy_n;
  logic [DATA_W-1:0] hb_data_out;
  logic              hb_data_oe;
  logic [DATA_W-1:0] bus_data;
  logic [DATA_W-1:0] float_data;
  logic [       3:0] err_cause;
  logic [      31:0] err_addr;
  logic [      15:0] bad_cycles;
  logic              hb_irq;

  logic              m_cyc;
  logic              m_stb;
  logic              m_we;
  logic [      29:0] m_adr;
  logic [       3:0] m_sel;
  logic [      31:0] m_dat_w;
  logic [      31:0] m_dat_r;
  logic              m_ack;
  logic              m_err;

  logic [       2:0] pwm_h;
  logic [       2:0] pwm_l;
  logic              sync_zero;
  logic              sync_peak;
  logic [       2:0] pw_edge;
  logic              pw_irq;
  logic              trip;
  logic              ot_irq;
  logic              spi_sclk;
  logic              spi_mosi;
  logic [  CS_N-1:0] spi_cs_n;
  logic              spi_miso;
  logic              limit;
  logic              as_irq;

  hbus_host_if #(
      .ADDR_W(ADDR_W),
      .DATA_W(DATA_W)
  ) host (
      .i_clk  (clk),
      .i_rdy_n(hb_rdy_n),
      .i_data (bus_data)
  );
  rt_wb_if rtw (.clk(clk));

  assign bus_data = host.data_oe ? host.data : (hb_data_oe ? hb_data_out : float_data);
  always @(posedge clk) float_data <= DATA_W'($urandom);

  hb_bridge #(
      .DATA_W   (DATA_W),
      .ADDR_W   (ADDR_W),
      .WB_BASE  (32'h0000_0000),
      .ERR_VALUE(ERR_VALUE)
  ) u_hb (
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
      .o_wb_cyc    (m_cyc),
      .o_wb_stb    (m_stb),
      .o_wb_we     (m_we),
      .o_wb_adr    (m_adr),
      .o_wb_sel    (m_sel),
      .o_wb_dat    (m_dat_w),
      .i_wb_dat    (m_dat_r),
      .i_wb_ack    (m_ack),
      .i_wb_err    (m_err),
      .i_wb_timeout(WB_TIMEOUT),
      .o_err_cause (err_cause),
      .o_err_addr  (err_addr),
      .o_bad_cycles(bad_cycles),
      .o_irq       (hb_irq),
      .i_err_clr   (1'b0)
  );

  // ---------------------------------------------------------------- address decoder
  // Byte address bits 31:12 pick the window; unmapped windows get ERR in the
  // clock after the request, one per strobe, as the slaves answer.
  logic [19:0] region;
  logic        sel_pw;
  logic        sel_ot;
  logic        sel_as;
  logic        dec_err_r;
  logic [31:0] pw_dat;
  logic [31:0] ot_dat;
  logic [31:0] as_dat;
  logic        pw_ack;
  logic        ot_ack;
  logic        as_ack;
  logic        pw_err;
  logic        ot_err;
  logic        as_err;
  assign region = m_adr[29:10];
  assign sel_pw = (region == 20'd0);
  assign sel_ot = (region == 20'd1);
  assign sel_as = (region == 20'd2);
  always_ff @(posedge clk) begin
    if (!rst_n) dec_err_r <= 1'b0;
    else dec_err_r <= m_cyc && m_stb && !(sel_pw || sel_ot || sel_as) && !dec_err_r;
  end
  assign m_dat_r = sel_pw ? pw_dat : (sel_ot ? ot_dat : (sel_as ? as_dat : 32'h0));
  assign m_ack   = pw_ack || ot_ack || as_ack;
  assign m_err   = pw_err || ot_err || as_err || dec_err_r;

  pw_pwm u_pw (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_wb_cyc   (m_cyc && sel_pw),
      .i_wb_stb   (m_stb && sel_pw),
      .i_wb_we    (m_we),
      .i_wb_adr   (m_adr[9:0]),
      .i_wb_sel   (m_sel),
      .i_wb_dat   (m_dat_w),
      .o_wb_dat   (pw_dat),
      .o_wb_ack   (pw_ack),
      .o_wb_err   (pw_err),
      .o_pwm_h    (pwm_h),
      .o_pwm_l    (pwm_l),
      .o_sync_zero(sync_zero),
      .o_sync_peak(sync_peak),
      .o_edge     (pw_edge),
      .o_irq      (pw_irq),
      .i_kill     (trip),
      .i_sync_in  (1'b0)
  );

  ot_trip u_ot (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_cmp   (4'b0000),
      .i_blank (pw_edge),
      .i_cycle (sync_zero),
      .i_ext   (limit),
      .o_trip  (trip),
      .o_irq   (ot_irq),
      .i_wb_cyc(m_cyc && sel_ot),
      .i_wb_stb(m_stb && sel_ot),
      .i_wb_we (m_we),
      .i_wb_adr(m_adr[9:0]),
      .i_wb_sel(m_sel),
      .i_wb_dat(m_dat_w),
      .o_wb_dat(ot_dat),
      .o_wb_ack(ot_ack),
      .o_wb_err(ot_err)
  );

  as_adc_seq u_as (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_wb_cyc   (m_cyc && sel_as),
      .i_wb_stb   (m_stb && sel_as),
      .i_wb_we    (m_we),
      .i_wb_adr   (m_adr[9:0]),
      .i_wb_sel   (m_sel),
      .i_wb_dat   (m_dat_w),
      .o_wb_dat   (as_dat),
      .o_wb_ack   (as_ack),
      .o_wb_err   (as_err),
      .i_trig_zero(sync_zero),
      .i_trig_peak(sync_peak),
      .o_spi_sclk (spi_sclk),
      .o_spi_mosi (spi_mosi),
      .o_spi_cs_n (spi_cs_n),
      .i_spi_miso (spi_miso),
      .o_limit    (limit),
      .o_irq      (as_irq)
  );

  // One converter per chip select; the selected one drives MISO.
  longint unsigned ck;  // clock number: during clock n it reads n
  logic [CS_N-1:0] adc_miso;
  logic [CS_N-1:0] adc_drive;
  for (genvar g = 0; g < int'(CS_N); g++) begin : g_adc
    as_adc_model u_adc (
        .i_clk  (clk),
        .i_now  (ck),
        .i_cs_n (spi_cs_n[g]),
        .i_sclk (spi_sclk),
        .i_mosi (spi_mosi),
        .o_miso (adc_miso[g]),
        .o_drive(adc_drive[g])
    );
  end
  always_comb begin
    spi_miso = 1'b0;
    for (int k = 0; k < int'(CS_N); k++) if (adc_drive[k]) spi_miso = adc_miso[k];
  end

  logic rt_irq;
  logic rt_trig;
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

  rt_wb_checker u_chk_pw (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_cyc  (m_cyc && sel_pw),
      .i_stb  (m_stb && sel_pw),
      .i_we   (m_we),
      .i_adr  (m_adr[9:0]),
      .i_sel  (m_sel),
      .i_dat_w(m_dat_w),
      .i_dat_r(pw_dat),
      .i_ack  (pw_ack),
      .i_err  (pw_err)
  );
  rt_wb_checker u_chk_ot (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_cyc  (m_cyc && sel_ot),
      .i_stb  (m_stb && sel_ot),
      .i_we   (m_we),
      .i_adr  (m_adr[9:0]),
      .i_sel  (m_sel),
      .i_dat_w(m_dat_w),
      .i_dat_r(ot_dat),
      .i_ack  (ot_ack),
      .i_err  (ot_err)
  );
  rt_wb_checker u_chk_as (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_cyc  (m_cyc && sel_as),
      .i_stb  (m_stb && sel_as),
      .i_we   (m_we),
      .i_adr  (m_adr[9:0]),
      .i_sel  (m_sel),
      .i_dat_w(m_dat_w),
      .i_dat_r(as_dat),
      .i_ack  (as_ack),
      .i_err  (as_err)
  );

  // ---------------------------------------------------------------- logs
  initial ck = 0;
  always @(posedge clk) ck <= ck + 1;

  // Per clock (index = clock number), taken in the middle of the clock.
  bit active_log[$];  // some gate output active
  bit trip_log[$];
  bit limit_log[$];
  longint unsigned zero_q[$];  // clocks with o_sync_zero high
  typedef struct {
    longint unsigned clk;
    int unsigned     cs;
  } cs_fall_t;
  cs_fall_t cs_fall_q[$];
  logic [CS_N-1:0] cs_prev;
  // Wishbone requests of the bridge (request clock) to the as_adc_seq CTRL.
  typedef struct {
    longint unsigned clk;
    logic [31:0]     dat;
  } ctrl_wr_t;
  ctrl_wr_t as_ctrl_q[$];
  bit m_req_prev;
  longint unsigned rt_req_clk;
  bit rt_req_prev;

  // ribbon_trace's cycle closes (ribbon-trace specification, Bus phase
  // model), for cycles without a second strobe under a held chip select.
  // After a ready timeout, RESYNC lasts until a sample with chip select
  // inactive, whatever the strobes do; a strobe still active then opens a
  // cycle from IDLE in the next sample, with its own wait run.
  typedef struct {
    longint unsigned clk;
    bit              timeout;
  } rt_close_t;
  rt_close_t   rt_close_q                            [$];
  int unsigned rt_state;  // 0 idle, 1 open, 2 resync
  int unsigned rt_run;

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

  initial begin
    cs_prev = '1;
    m_req_prev = 1'b0;
    rt_req_clk = 0;
    rt_req_prev = 1'b0;
    rt_state = 0;
    rt_run = 0;
  end

  always @(negedge clk) begin
    logic [2:0] act_h;
    logic [2:0] act_l;
    act_h = pwm_h ^ POL_H;
    act_l = pwm_l ^ POL_L;
    while (active_log.size() < ck) begin
      active_log.push_back(1'b0);
      trip_log.push_back(1'b0);
      limit_log.push_back(1'b0);
    end
    active_log.push_back(rst_n === 1'b1 && ((act_h != 3'b000) || (act_l != 3'b000)));
    trip_log.push_back(trip === 1'b1);
    limit_log.push_back(limit === 1'b1);
    if (rst_n === 1'b1 && sync_zero === 1'b1) zero_q.push_back(ck);
    for (int k = 0; k < int'(CS_N); k++) begin
      if (rst_n === 1'b1 && cs_prev[k] === 1'b1 && spi_cs_n[k] === 1'b0)
        cs_fall_q.push_back('{ck, k});
    end
    cs_prev = spi_cs_n;
    if (m_cyc && m_stb && !m_req_prev && sel_as && m_we && m_adr[9:0] == 10'(AS_CTRL >> 2))
      as_ctrl_q.push_back('{ck, m_dat_w});
    m_req_prev = m_cyc && m_stb && !m_ack && !m_err;
    if (rtw.cyc && rtw.stb && !rt_req_prev) rt_req_clk = ck;
    rt_req_prev = rtw.cyc && rtw.stb && !rtw.ack && !rtw.err;
    rt_watch(!host.cs_n, !host.rd_n || !(&host.wr_n), hb_rdy_n, ck + 1);
  end

  // ---------------------------------------------------------------- checks
  int unsigned n_checks;
  int unsigned n_fail;
  int unsigned target_misses;

  function automatic void fail(string what);
    n_fail++;
    $error("%s", what);
    if (n_fail >= ERROR_STOP) begin
      $display("TEST FAILED: drive system, stopped after %0d mismatches", n_fail);
      $finish;
    end
  endfunction

  function automatic void chk(bit ok, string what);
    n_checks++;
    if (!ok) fail(what);
  endfunction

  function automatic void target_line(input bit ok, input string line);
    if (ok) $display("TARGET %s", line);
    else $display("TARGET %s MISSED", line);
    n_checks++;
    if (!ok) begin
      target_misses++;
      fail($sformatf("target missed: %s", line));
    end
  endfunction

  task automatic clocks(input int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  // ---------------------------------------------------------------- host cycles
  // The host cycles of the run, in order, as ribbon_trace must record them.
  typedef struct {
    bit          write;
    logic [15:0] addr;
    logic [31:0] data;
  } host_rec_t;
  host_rec_t host_q[$];

  // One process runs every host cycle, so that run_cycle's body exists once
  // (Verilator inlines a task at each of its calls).
  mailbox #(hbus_cycle) srv_req_mb = new();
  mailbox #(bit) srv_done_mb = new();
  initial begin
    forever begin
      hbus_cycle c;
      srv_req_mb.get(c);
      host.run_cycle(c);
      host_q.push_back('{c.is_write, 16'(c.addr[ADDR_W-1:0]),
                       c.is_write ? 32'(c.data) : 32'(c.rdata)});
      srv_done_mb.put(1'b1);
    end
  end

  task automatic host_run(input bit write, input int unsigned word, input logic [31:0] value,
                          output logic [31:0] rdata);
    hbus_cycle c = new();
    bit done;
    c.nominal(write, 32'(word), value);
    c.lanes = 4'hF;
    srv_req_mb.put(c);
    srv_done_mb.get(done);
    rdata = 32'(c.rdata);
  endtask

  task automatic reg_wr(input int unsigned base, input logic [11:0] off, input logic [31:0] value);
    logic [31:0] unused;
    host_run(1'b1, base + int'(off >> 2), value, unused);
  endtask

  task automatic reg_rd(input int unsigned base, input logic [11:0] off, output logic [31:0] value);
    host_run(1'b0, base + int'(off >> 2), '0, value);
  endtask

  task automatic reg_chk(input int unsigned base, input logic [11:0] off, input logic [31:0] mask,
                         input logic [31:0] expected, input string what);
    logic [31:0] value;
    reg_rd(base, off, value);
    chk((value & mask) == expected, $sformatf(
        "%s (word 0x%03h): read %h, expected %h under mask %h",
        what,
        base + int'(off >> 2),
        value,
        expected,
        mask
        ));
  endtask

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

  // ---------------------------------------------------------------- the run
  logic [11:0] adc_value[SEQ_LEN];
  int unsigned adc_channel[SEQ_LEN];

  function automatic void set_adc(input int unsigned entry, input logic [11:0] value);
    adc_value[entry] = value;
    g_adc[0].u_adc.values[adc_channel[entry]] = 32'(value);
    g_adc[1].u_adc.values[adc_channel[entry]] = 32'(value);
    g_adc[2].u_adc.values[adc_channel[entry]] = 32'(value);
    g_adc[3].u_adc.values[adc_channel[entry]] = 32'(value);
  endfunction

  task automatic setup();
    logic [31:0] v;
    reg_chk(PW_WORD, PW_ID, '1, 32'h5057_0100, "pw_pwm ID");
    reg_chk(OT_WORD, OT_ID, '1, 32'h4F54_0100, "ot_trip ID");
    reg_chk(AS_WORD, AS_ID, '1, 32'h4153_0100, "as_adc_seq ID");
    // An unmapped window: ERR, so the read returns ERR_VALUE (hb_bridge,
    // Read data and output enable).
    reg_rd(NONE_WORD, 12'h000, v);
    chk(v == ERR_VALUE, $sformatf("unmapped read returned %h, expected ERR_VALUE %h", v, ERR_VALUE
        ));
    // PWM, outputs enabled last (polarity only while MOE is 0).
    reg_wr(PW_WORD, PW_CFG, 32'h1);
    reg_wr(PW_WORD, PW_PERIOD, 32'(PWM_PERIOD / 2));
    reg_wr(PW_WORD, PW_CMP_U, 32'd60);
    reg_wr(PW_WORD, PW_CMP_V, 32'd125);
    reg_wr(PW_WORD, PW_CMP_W, 32'd190);
    reg_wr(PW_WORD, PW_DT_RISE, 32'd3);
    reg_wr(PW_WORD, PW_DT_FALL, 32'd3);
    reg_wr(PW_WORD, PW_POL, 32'(POL_H) | (32'(POL_L) << 4));
    reg_wr(PW_WORD, PW_CTRL, 32'h1);
    reg_wr(PW_WORD, PW_OUTEN, 32'h1);
    // Trip latch: i_ext a cause, latched; its interrupt enabled.
    reg_wr(OT_WORD, OT_CTRL, 32'h1);
    reg_wr(OT_WORD, OT_IRQ_EN, 32'h100);
    // Sequencer: entry k on chip select k, a window per entry.
    reg_wr(AS_WORD, AS_SPI_CFG, 32'(DIV) | (32'(FRAME_BITS) << 8));
    reg_wr(AS_WORD, AS_SPI_TIME, 32'(SETUP) | (32'(HOLD) << 8) | (32'(QUIET) << 16));
    reg_wr(AS_WORD, AS_DELAY, 32'(SEQ_DELAY));
    reg_wr(AS_WORD, AS_FORMAT, 32'h0000_0B00);
    reg_wr(AS_WORD, AS_SEQ_CFG, 32'(SEQ_LEN - 1));
    for (int k = 0; k < int'(SEQ_LEN); k++) begin
      reg_wr(AS_WORD, AS_ENTRY + 12'(16 * k), 32'(adc_channel[k]) << 12);
      reg_wr(AS_WORD, AS_ENTRY + 12'(16 * k + 4), 32'(k));
      reg_wr(AS_WORD, AS_ENTRY + 12'(16 * k + 8), {WIN_HI, WIN_LO});
    end
    reg_wr(AS_WORD, AS_IRQ_EN, 32'h4);
    reg_wr(AS_WORD, AS_CTRL, 32'h1);
  endtask

  task automatic wait_zeros(input int unsigned n);
    int unsigned seen = zero_q.size();
    while (zero_q.size() < seen + n) clocks(1);
  endtask

  // The sequences from the triggers, against the chip-select falls seen.
  task automatic check_lock(input longint unsigned w_on, input longint unsigned w_off,
                            input longint unsigned last, output int unsigned n_seq);
    cs_fall_t exp_q[$];
    int unsigned good = 0;
    int unsigned first_ok = 0;
    n_seq = 0;
    // A trigger in clock t is evaluated in t + 1; a CTRL write requested in
    // clock w acts from w + 1, so the triggers taken are w_on <= t < w_off.
    foreach (zero_q[i]) begin
      longint unsigned t = zero_q[i];
      if (t < w_on || t >= w_off) continue;
      n_seq++;
      for (int k = 0; k < int'(SEQ_LEN); k++) begin
        longint unsigned c = t + LOCK + longint'(k) * T_FRAME;
        if (c <= last) exp_q.push_back('{c, k});
      end
    end
    chk(exp_q.size() == cs_fall_q.size(), $sformatf(
        "%0d chip-select falls seen, %0d expected from %0d triggers",
        cs_fall_q.size(),
        exp_q.size(),
        n_seq
        ));
    for (int i = 0; i < exp_q.size() && i < cs_fall_q.size(); i++) begin
      bit ok = cs_fall_q[i].clk == exp_q[i].clk && cs_fall_q[i].cs == exp_q[i].cs;
      if (ok) good++;
      if (ok && exp_q[i].cs == 0) first_ok++;
      chk(ok, $sformatf(
          "chip-select fall %0d: CS%0d in clock %0d, expected CS%0d in clock %0d",
          i,
          cs_fall_q[i].cs,
          cs_fall_q[i].clk,
          exp_q[i].cs,
          exp_q[i].clk
          ));
    end
    target_line(good == exp_q.size() && good == cs_fall_q.size() && n_seq >= 6, $sformatf(
                "drive_sys_lock: first CS fall at o_sync_zero + %0d in %0d/%0d sequences, all %0d/%0d frames at + %0d + %0d k on chip select k (target + 3 + DELAY = %0d, T_frame %0d)",
                LOCK,
                first_ok,
                n_seq,
                good,
                exp_q.size(),
                LOCK,
                T_FRAME,
                LOCK,
                T_FRAME
                ));
  endtask

  initial begin
    repeat (WATCHDOG_CLOCKS) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d clocks", WATCHDOG_CLOCKS);
  end

  initial begin
    int unsigned seed;
    int unsigned problems;
    int unsigned n_seq;
    longint unsigned arm_clk;
    longint unsigned change_clk;
    longint unsigned w_on;
    longint unsigned w_off;
    longint unsigned t_bad;
    longint unsigned c_bad;
    longint unsigned l_rise;
    longint unsigned last;
    longint unsigned quiet_to;
    bit limit_ok;
    bit trip_ok;
    bit pins_ok;
    bit before_ok;
    logic [31:0] v;
    logic [31:0] st;
    int unsigned held;
    int unsigned rec_good;
    logic [31:0] viol_cycles;
    seed = 1;
    n_checks = 0;
    n_fail = 0;
    target_misses = 0;
    if ($value$plusargs("seed=%d", seed)) process::self().srandom(seed);
    for (int k = 0; k < int'(SEQ_LEN); k++) adc_channel[k] = k + 1;
    set_adc(0, 12'h400);
    set_adc(1, 12'h5A5);
    set_adc(2, 12'h6C3);
    set_adc(3, 12'h9E1);
    rst_n = 1'b0;
    host.park();
    repeat (4) @(posedge clk);
    #2 rst_n = 1'b1;
    host.idle(3);
    // ribbon_trace armed before the first host cycle; ARM pulses two clocks
    // after the CTRL request (ribbon-trace specification, Registers).
    rt_wr(RT_CTRL, 32'h1);
    arm_clk = rt_req_clk + 2;
    clocks(4);

    setup();
    // Locked sampling over several periods, then a value outside its window
    // for the next sequence (set after the last sequence has ended).
    wait_zeros(7);
    change_clk = zero_q[zero_q.size()-1] + 300;
    while (ck < change_clk) clocks(1);
    set_adc(BAD_ENTRY, BAD_VALUE);
    wait_zeros(2);
    // Triggers off, the last sequence ends; then the status through the bridge.
    reg_wr(AS_WORD, AS_CTRL, 32'h0);
    clocks(PWM_PERIOD + 100);
    last = ck - 1;

    // Lock and the trip latency, from the logs.
    chk(as_ctrl_q.size() == 2, $sformatf("%0d as_adc_seq CTRL writes seen", as_ctrl_q.size()));
    w_on  = as_ctrl_q[0].clk;
    w_off = as_ctrl_q[as_ctrl_q.size()-1].clk;
    check_lock(w_on, w_off, last, n_seq);
    t_bad = 0;
    foreach (zero_q[i]) if (t_bad == 0 && zero_q[i] > change_clk) t_bad = zero_q[i];
    c_bad = t_bad + LOCK + BAD_ENTRY * T_FRAME;
    l_rise = c_bad + CS_TO_LIMIT;
    before_ok = 1'b1;
    for (longint unsigned k = w_on; k < l_rise; k++)
    if (limit_log[k] || trip_log[k]) before_ok = 1'b0;
    limit_ok = !limit_log[l_rise-1] && limit_log[l_rise];
    trip_ok  = !trip_log[l_rise+LIMIT_TO_TRIP-1] && trip_log[l_rise+LIMIT_TO_TRIP];
    quiet_to = l_rise + LIMIT_TO_TRIP + TRIP_TO_PINS;
    pins_ok  = active_log[quiet_to-1];
    for (longint unsigned k = quiet_to; k <= last; k++) if (active_log[k]) pins_ok = 1'b0;
    for (longint unsigned k = l_rise; k <= last; k++)
    if (!limit_log[k] || (k > l_rise && !trip_log[k])) pins_ok = 1'b0;
    chk(before_ok, "o_limit or o_trip high before the out-of-window result");
    target_line(limit_ok && trip_ok && pins_ok && before_ok && t_bad != 0, $sformatf(
                "drive_sys_trip: entry %0d out of window (0x%03h > HI 0x%03h), CS fall in clock %0d; o_limit at CS fall + %0d (%s), o_trip at + %0d (%s), all six outputs inactive from + %0d to the end, some active at + %0d (%s); o_sync_zero to pins %0d clocks (target o_limit at F + 3 = CS fall + %0d, o_trip + %0d, pins + %0d: o_limit + %0d)",
                BAD_ENTRY,
                BAD_VALUE,
                WIN_HI,
                c_bad,
                CS_TO_LIMIT,
                limit_ok ? "yes" : "no",
                CS_TO_LIMIT + LIMIT_TO_TRIP,
                trip_ok ? "yes" : "no",
                CS_TO_LIMIT + LIMIT_TO_TRIP + TRIP_TO_PINS,
                CS_TO_LIMIT + LIMIT_TO_TRIP,
                pins_ok ? "yes" : "no",
                quiet_to - t_bad,
                CS_TO_LIMIT,
                CS_TO_LIMIT + LIMIT_TO_TRIP,
                CS_TO_LIMIT + LIMIT_TO_TRIP + TRIP_TO_PINS,
                LIMIT_TO_TRIP + TRIP_TO_PINS
                ));

    // Status read back through the bridge (the three specifications'
    // register maps).
    begin
      int unsigned fails_before;
      fails_before = n_fail;
      // pw_pwm STATUS: KILL set, REFUSED clear, KILL_IN = i_kill (UPD not
      // looked at); OUTEN.MOE cleared by the kill.
      reg_chk(PW_WORD, PW_STATUS, 32'h0000_0106, 32'h0000_0102, "pw_pwm STATUS");
      reg_chk(PW_WORD, PW_OUTEN, '1, 32'h0, "pw_pwm OUTEN");
      // ot_trip: TRIP, LATCHED, ACTIVE (i_ext still high), no CBC, no refused
      // clear, no window open; cause and live i_ext; first cause 9; one trip.
      reg_chk(OT_WORD, OT_STATUS, '1, 32'h0000_000B, "ot_trip STATUS");
      reg_chk(OT_WORD, OT_CAUSE, '1, 32'h0000_0100, "ot_trip CAUSE");
      reg_chk(OT_WORD, OT_LIVE, '1, 32'h0000_0100, "ot_trip LIVE");
      reg_chk(OT_WORD, OT_FIRST, '1, 32'h0000_0009, "ot_trip FIRST");
      reg_chk(OT_WORD, OT_TRIP_CNT, '1, 32'h0000_0001, "ot_trip TRIP_CNT");
      // as_adc_seq: DONE, LIMIT, no overrun, idle; the entry's flag; one
      // sequence per trigger taken; the last set's results.
      reg_chk(AS_WORD, AS_STATUS, '1, 32'h0000_0005, "as_adc_seq STATUS");
      reg_chk(AS_WORD, AS_LIMIT_FLAGS, '1, 32'(1) << BAD_ENTRY, "as_adc_seq LIMIT_FLAGS");
      reg_chk(AS_WORD, AS_SEQ_COUNT, '1, 32'(n_seq), "as_adc_seq SEQ_COUNT");
      reg_chk(AS_WORD, AS_OVR_COUNT, '1, 32'h0, "as_adc_seq OVR_COUNT");
      for (int k = 0; k < int'(SEQ_LEN); k++)
      reg_chk(AS_WORD, AS_RESULT + 12'(4 * k), '1, 32'(adc_value[k]), $sformatf(
              "as_adc_seq RESULT[%0d]", k));
      chk(ot_irq === 1'b1 && as_irq === 1'b1, $sformatf(
          "interrupts: ot_trip %b, as_adc_seq %b, expected 1 and 1", ot_irq, as_irq));
      // hb_bridge status pins: only the unmapped read failed.
      chk(
          err_cause === 4'b0010 && err_addr === 32'h0000_3000 && bad_cycles === 16'd0 &&
              hb_irq === 1'b1,
          $sformatf(
          "hb_bridge status: cause %b addr %h bad %0d irq %b; expected 0010, 00003000, 0, 1",
          err_cause,
          err_addr,
          bad_cycles,
          hb_irq
          ));
      target_line(n_fail == fails_before, $sformatf(
                  "drive_sys_status: pw_pwm, ot_trip, as_adc_seq and hb_bridge status after the trip as the specifications state (%s), SEQ_COUNT %0d",
                  (n_fail == fails_before) ? "yes" : "no",
                  n_seq
                  ));
    end

    // Every host cycle as a ribbon_trace record, none flagged.
    host.idle(2);
    clocks(16);
    rt_wr(RT_CTRL, 32'h2);
    clocks(4);
    rt_rd(RT_STATUS, st);
    held = st[15:8];
    chk(st[2:0] == RT_S_STOPPED, $sformatf("ribbon_trace state %0d, expected STOPPED", st[2:0]));
    chk(host_q.size() <= RT_DEPTH, $sformatf(
        "%0d host cycles do not fit ribbon_trace's %0d records", host_q.size(), RT_DEPTH));
    chk(held == host_q.size() && rt_close_q.size() == host_q.size(), $sformatf(
        "ribbon_trace holds %0d records; %0d host cycles, %0d closes",
        held,
        host_q.size(),
        rt_close_q.size()
        ));
    rt_rd(RT_STAT_CYCLES, v);
    chk(v == host_q.size(), $sformatf("STAT_CYCLES %0d, expected %0d", v, host_q.size()));
    rt_rd(RT_STAT_VIOL_CYCLES, viol_cycles);
    chk(viol_cycles == 0, $sformatf("STAT_VIOL_CYCLES %0d, expected 0", viol_cycles));
    rt_rd(RT_STAT_VIOL_OR, v);
    chk(v[8:0] == 9'h0, $sformatf("STAT_VIOL_OR %03h, expected 0", v[8:0]));
    rec_good = 0;
    for (int i = 0; i < int'(held) && i < host_q.size() && i < rt_close_q.size(); i++) begin
      logic [31:0] w[4];
      bit ok;
      // Delta: the first record's stamping clock (close sample + 3) minus
      // the ARM clock, then the distance between closes (Timestamps).
      longint unsigned exp_delta;
      exp_delta = (i == 0) ? rt_close_q[0].clk + 3 - arm_clk :
          rt_close_q[i].clk - rt_close_q[i-1].clk;
      for (int k = 0; k < 4; k++) rt_rd(RT_WINDOW + 12'(16 * i + 4 * k), w[k]);
      ok = w[1][26:24] == (host_q[i].write ? RT_K_WRITE : RT_K_READ) && w[1][19:16] == 4'hF &&
          w[1][15:0] == host_q[i].addr && !w[1][31] && w[0] == host_q[i].data &&
          w[3][8:0] == 9'h0 && w[2][23:0] == 24'(exp_delta) && !rt_close_q[i].timeout;
      if (ok) rec_good++;
      chk(ok, $sformatf(
          "record %0d: kind %0d be %b addr %h data %h viol %03h delta %0d mark %b; expected kind %0d be 1111 addr %h data %h viol 000 delta %0d",
          i,
          w[1][26:24],
          w[1][19:16],
          w[1][15:0],
          w[0],
          w[3][8:0],
          w[2][23:0],
          w[1][31],
          host_q[i].write ? RT_K_WRITE : RT_K_READ,
          host_q[i].addr,
          host_q[i].data,
          exp_delta
          ));
    end
    target_line(
        rec_good == host_q.size() && held == host_q.size() && viol_cycles == 0 && v[8:0] == 0,
        $sformatf(
        "drive_sys_trace: %0d/%0d host cycles recorded by ribbon_trace with kind, lanes, address, data and delta, %0d with a violation flag at the default limits, STAT_VIOL_OR 0x%03h (target %0d/%0d, 0)",
        rec_good,
        host_q.size(),
        viol_cycles,
        v[8:0],
        host_q.size(),
        host_q.size()
        ));

    problems = u_chk_pw.report() + u_chk_ot.report() + u_chk_as.report();
    chk(problems == 0, "Wishbone protocol checkers found problems");
    chk(
        g_adc[0].u_adc.config_errors == 0 && g_adc[1].u_adc.config_errors == 0 &&
            g_adc[2].u_adc.config_errors == 0 && g_adc[3].u_adc.config_errors == 0,
        "ADC model: a data field before its channel");
    $display("targets: %0d missed", target_misses);
    if (n_fail == 0) $display("TEST PASSED: drive system, %0d checks", n_checks);
    else $display("TEST FAILED: drive system, %0d mismatch(es) in %0d checks", n_fail, n_checks);
    $finish;
  end

endmodule
