// Unit bench of as_regs behind its Wishbone front end cm_wb_regif, wired as
// in the as_adc_seq top, against a register model typed from the as_adc_seq
// specification (Registers, Interrupt, Latencies, Unit ports). The offsets,
// reset values, writable fields and value checks are the bench's own
// constants. Directed: every register's reset value, every RW field written
// and read back by byte lane, read-only registers and fields, every unmapped
// offset, every value check with lane merges, the lock in busy and accept
// clocks, the sticky flags with their W1C rules (an event in the clock of its
// clear), the counts (SEQ_COUNT wrapping, OVR_COUNT saturating), the command
// pulses and each interrupt cause; then random traffic with random sequencer
// and result inputs, abandoned and back-to-back requests and resets in
// operation. Every output and every answer is compared in every clock.
module tb_as_regs #(
    parameter int unsigned SEQ_N = 8,
    parameter int unsigned CS_N  = 4
);
  /* verilator lint_off BLKSEQ */
  localparam int unsigned HALF = 10;
  localparam int unsigned ERROR_STOP = 30;

  // ---------------------------------------------------------------- register map (Registers)
  localparam logic [11:0] A_ID = 12'h000;
  localparam logic [11:0] A_CTRL = 12'h004;
  localparam logic [11:0] A_START = 12'h008;
  localparam logic [11:0] A_STATUS = 12'h00C;
  localparam logic [11:0] A_IRQ_EN = 12'h010;
  localparam logic [11:0] A_SEQ_CFG = 12'h014;
  localparam logic [11:0] A_SPI_CFG = 12'h018;
  localparam logic [11:0] A_SPI_TIME = 12'h01C;
  localparam logic [11:0] A_DELAY = 12'h020;
  localparam logic [11:0] A_FORMAT = 12'h024;
  localparam logic [11:0] A_SEQ_COUNT = 12'h028;
  localparam logic [11:0] A_OVR_COUNT = 12'h02C;
  localparam logic [11:0] A_LIMIT_FLAGS = 12'h030;
  localparam logic [11:0] A_CMD0 = 12'h100;  // CMD[k] at 0x100 + 16 k
  localparam logic [11:0] A_CSSEL0 = 12'h104;  // CSSEL[k] at 0x104 + 16 k
  localparam logic [11:0] A_WINDOW0 = 12'h108;  // WINDOW[k] at 0x108 + 16 k
  localparam logic [11:0] A_RESULT0 = 12'h200;  // RESULT[k] at 0x200 + 4 k

  localparam logic [31:0] ID_VALUE = 32'h4153_0100;
  localparam logic [31:0] R_CTRL = 32'h0000_0000;
  localparam logic [31:0] R_STATUS = 32'h0000_0000;
  localparam logic [31:0] R_IRQ_EN = 32'h0000_0000;
  localparam logic [31:0] R_SEQ_CFG = 32'h0000_0000;
  localparam logic [31:0] R_SPI_CFG = 32'h0000_1000;
  localparam logic [31:0] R_SPI_TIME = 32'h0000_0000;
  localparam logic [31:0] R_DELAY = 32'h0000_0000;
  localparam logic [31:0] R_FORMAT = 32'h0000_0F00;
  localparam logic [31:0] R_CMD = 32'h0000_0000;
  localparam logic [31:0] R_CSSEL = 32'h0000_0000;
  localparam logic [31:0] R_WINDOW = 32'hFFFF_0000;

  // Writable bits of the RW registers (the listed fields).
  localparam logic [31:0] M_CTRL = 32'h0000_FF03;  // [1:0] TRIG_SEL, [15:8] PRESCALE
  localparam logic [31:0] M_IRQ_EN = 32'h0000_0007;  // [0] DONE, [1] OVR, [2] LIMIT
  localparam logic [31:0] M_SEQ_CFG = 32'h0000_010F;  // [3:0] LEN_M1, [8] PIPE
  localparam logic [31:0] M_SPI_CFG = 32'h0003_3FFF;  // DIV, FRAME_BITS, CPOL, CPHA
  localparam logic [31:0] M_SPI_TIME = 32'h00FF_FFFF;  // SETUP, HOLD, QUIET
  localparam logic [31:0] M_DELAY = 32'h0000_FFFF;
  localparam logic [31:0] M_FORMAT = 32'h0000_0F1F;  // [4:0] SHIFT, [11:8] WIDTH_M1
  localparam logic [31:0] M_CMD = 32'hFFFF_FFFF;
  localparam logic [31:0] M_CSSEL = 32'h0000_0003;
  localparam logic [31:0] M_WINDOW = 32'hFFFF_FFFF;

  // ---------------------------------------------------------------- clock, DUT
  logic clk;
  initial clk = 1'b0;
  always #(HALF) clk = ~clk;

  longint unsigned now;
  initial now = 0;
  always @(posedge clk) now <= now + 1;

  logic                          rst_n;
  logic                          st_busy;
  logic                          st_accept;
  logic                          st_overrun;
  logic                          st_seq_end;
  logic        [SEQ_N-1:0][15:0] st_result;
  logic        [SEQ_N-1:0]       st_flags;
  // The sequencer inputs as the unit sees them: the bench's level, or (for
  // the tests of one clock) high exactly in the request clocks of the bus, or
  // in every clock but those.
  logic                          in_accept;
  logic                          in_overrun;
  logic                          in_seq_end;
  int unsigned                   acc_mode;
  int unsigned                   end_mode;
  int unsigned                   ovr_mode;

  logic                          req_valid;
  logic                          req_we;
  logic        [     11:2]       req_adr;
  logic        [      3:0]       req_sel;
  logic        [     31:0]       req_dat;
  logic                          req_err;
  logic        [     31:0]       req_rdata;
  logic                          wr_valid;
  logic                          rd_valid;

  logic        [      1:0]       trig_sel;
  logic        [      7:0]       prescale;
  logic                          prescale_clr;
  logic                          sw_start;
  logic        [     15:0]       delay;
  logic        [      3:0]       len_m1;
  logic                          pipe;
  logic        [      7:0]       div;
  logic        [      5:0]       frame_bits;
  logic                          cpol;
  logic                          cpha;
  logic        [      7:0]       setup;
  logic        [      7:0]       hold;
  logic        [      7:0]       quiet;
  logic        [      4:0]       shift;
  logic        [      3:0]       width_m1;
  logic        [SEQ_N-1:0][31:0] tab_cmd;
  logic        [SEQ_N-1:0][ 1:0] tab_cs;
  logic        [SEQ_N-1:0][31:0] win;
  logic        [SEQ_N-1:0]       limit_clr;
  logic                          irq;

  rt_wb_if wb (.clk(clk));

  function automatic logic on_req(input int unsigned mode, input logic level, input logic rq);
    return (mode == 1) ? rq : (mode == 2) ? !rq : level;
  endfunction
  assign in_accept  = on_req(acc_mode, st_accept, req_valid);
  assign in_overrun = on_req(ovr_mode, st_overrun, req_valid);
  assign in_seq_end = on_req(end_mode, st_seq_end, req_valid);

  rt_wb_checker u_wb_chk (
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

  cm_wb_regif u_regif (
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
      .o_req_valid(req_valid),
      .o_req_we   (req_we),
      .o_req_adr  (req_adr),
      .o_req_sel  (req_sel),
      .o_req_dat  (req_dat),
      .i_req_err  (req_err),
      .i_req_rdata(req_rdata),
      .o_wr_valid (wr_valid),
      .o_rd_valid (rd_valid)
  );

  as_regs #(
      .SEQ_N(SEQ_N),
      .CS_N (CS_N)
  ) u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_req_valid   (req_valid),
      .i_req_we      (req_we),
      .i_req_adr     (req_adr),
      .i_req_sel     (req_sel),
      .i_req_dat     (req_dat),
      .o_req_err     (req_err),
      .o_req_rdata   (req_rdata),
      .i_wr_valid    (wr_valid),
      .i_busy        (st_busy),
      .i_accept      (in_accept),
      .i_overrun     (in_overrun),
      .i_seq_end     (in_seq_end),
      .i_result      (st_result),
      .i_limit_flags (st_flags),
      .o_trig_sel    (trig_sel),
      .o_prescale    (prescale),
      .o_prescale_clr(prescale_clr),
      .o_sw_start    (sw_start),
      .o_delay       (delay),
      .o_len_m1      (len_m1),
      .o_pipe        (pipe),
      .o_div         (div),
      .o_frame_bits  (frame_bits),
      .o_cpol        (cpol),
      .o_cpha        (cpha),
      .o_setup       (setup),
      .o_hold        (hold),
      .o_quiet       (quiet),
      .o_shift       (shift),
      .o_width_m1    (width_m1),
      .o_tab_cmd     (tab_cmd),
      .o_tab_cs      (tab_cs),
      .o_win         (win),
      .o_limit_clr   (limit_clr),
      .o_irq         (irq)
  );

  clocking cb_s @(posedge clk);
    default input #1step;
    input rst_n;
    input cyc = wb.cyc;
    input stb = wb.stb;
    input we = wb.we;
    input adr = wb.adr;
    input sel = wb.sel;
    input dat_w = wb.dat_w;
    input dat_r = wb.dat_r;
    input ack = wb.ack;
    input err = wb.err;
    input st_busy;
    input st_accept = in_accept;
    input st_overrun = in_overrun;
    input st_seq_end = in_seq_end;
    input st_result;
    input st_flags;
    input trig_sel;
    input prescale;
    input prescale_clr;
    input sw_start;
    input delay;
    input len_m1;
    input pipe;
    input div;
    input frame_bits;
    input cpol;
    input cpha;
    input setup;
    input hold;
    input quiet;
    input shift;
    input width_m1;
    input tab_cmd;
    input tab_cs;
    input win;
    input limit_clr;
    input irq;
  endclocking

  // ---------------------------------------------------------------- model
  // Register images (unlisted bits 0), sticky flags, counts, the interrupt
  // flop and the front end's answer of the last request.
  logic [31:0] m_ctrl;
  logic [31:0] m_irq_en;
  logic [31:0] m_seq_cfg;
  logic [31:0] m_spi_cfg;
  logic [31:0] m_spi_time;
  logic [31:0] m_delay;
  logic [31:0] m_format;
  logic [31:0] m_cmd[16];
  logic [31:0] m_cssel[16];
  logic [31:0] m_win[16];
  bit m_done;
  bit m_ovr;
  logic [15:0] m_seq_cnt;
  logic [15:0] m_ovr_cnt;
  bit m_irq;
  bit ack_r;
  bit err_r;
  bit read_r;
  logic [31:0] rdata_r;
  bit m_valid;

  int unsigned n_checks;
  longint unsigned n_clock_checks;
  int unsigned n_fail;
  longint unsigned n_err;
  longint unsigned n_err_lock;
  longint unsigned n_err_value;
  longint unsigned n_writes;
  longint unsigned n_reads;
  longint unsigned n_sw_start;
  longint unsigned n_prescale_clr;
  longint unsigned n_limit_clr;
  longint unsigned n_w1c_event;
  longint unsigned n_irq_rise;
  longint unsigned n_resets;
  bit prev_irq;
  bit prev_rst_n;
  string test_name;

  function automatic void fail(string what);
    n_fail++;
    $error("clock %0d: %s", now, what);
    if (n_fail >= ERROR_STOP) begin
      $display("TEST FAILED: %s, stopped after %0d mismatches", test_name, n_fail);
      $finish;
    end
  endfunction

  function automatic void chk(bit ok, string what);
    n_checks++;
    if (!ok) fail(what);
  endfunction

  function automatic void model_reset();
    m_ctrl     = R_CTRL;
    m_irq_en   = R_IRQ_EN;
    m_seq_cfg  = R_SEQ_CFG;
    m_spi_cfg  = R_SPI_CFG;
    m_spi_time = R_SPI_TIME;
    m_delay    = R_DELAY;
    m_format   = R_FORMAT;
    for (int k = 0; k < 16; k++) begin
      m_cmd[k]   = R_CMD;
      m_cssel[k] = R_CSSEL;
      m_win[k]   = R_WINDOW;
    end
    m_done    = 1'b0;
    m_ovr     = 1'b0;
    m_seq_cnt = '0;
    m_ovr_cnt = '0;
    m_irq     = 1'b0;
    ack_r     = 1'b0;
    err_r     = 1'b0;
    read_r    = 1'b0;
  endfunction

  function automatic logic [31:0] lanes(input logic [3:0] s);
    return {{8{s[3]}}, {8{s[2]}}, {8{s[1]}}, {8{s[0]}}};
  endfunction

  // Decoded offset: kind and entry index.
  typedef enum int {
    K_NONE,
    K_ID,
    K_CTRL,
    K_START,
    K_STATUS,
    K_IRQ_EN,
    K_SEQ_CFG,
    K_SPI_CFG,
    K_SPI_TIME,
    K_DELAY,
    K_FORMAT,
    K_SEQ_COUNT,
    K_OVR_COUNT,
    K_LIMIT_FLAGS,
    K_CMD,
    K_CSSEL,
    K_WINDOW,
    K_RESULT
  } kind_e;

  function automatic kind_e decode(input logic [11:0] a, output int unsigned k);
    k = 0;
    case (a)
      A_ID: return K_ID;
      A_CTRL: return K_CTRL;
      A_START: return K_START;
      A_STATUS: return K_STATUS;
      A_IRQ_EN: return K_IRQ_EN;
      A_SEQ_CFG: return K_SEQ_CFG;
      A_SPI_CFG: return K_SPI_CFG;
      A_SPI_TIME: return K_SPI_TIME;
      A_DELAY: return K_DELAY;
      A_FORMAT: return K_FORMAT;
      A_SEQ_COUNT: return K_SEQ_COUNT;
      A_OVR_COUNT: return K_OVR_COUNT;
      A_LIMIT_FLAGS: return K_LIMIT_FLAGS;
      default: ;
    endcase
    if (a >= A_CMD0 && a < A_CMD0 + 12'(16 * SEQ_N)) begin
      k = int'(a - A_CMD0) / 16;
      case (a - A_CMD0 - 12'(16 * k))
        12'h0:   return K_CMD;
        12'h4:   return K_CSSEL;
        12'h8:   return K_WINDOW;
        default: return K_NONE;  // 0x10C + 16 k
      endcase
    end
    if (a >= A_RESULT0 && a < A_RESULT0 + 12'(4 * SEQ_N)) begin
      k = int'(a - A_RESULT0) / 4;
      return K_RESULT;
    end
    return K_NONE;
  endfunction

  function automatic bit is_locked(input kind_e kd);
    return kd inside {K_SEQ_CFG, K_SPI_CFG, K_SPI_TIME, K_DELAY, K_FORMAT, K_CMD, K_CSSEL};
  endfunction

  function automatic bit is_ro(input kind_e kd);
    return kd inside {K_ID, K_SEQ_COUNT, K_OVR_COUNT, K_RESULT};
  endfunction

  // Read image of a register in this clock, from the model and the inputs.
  function automatic logic [31:0] image(input kind_e kd, input int unsigned k, input bit busy_in,
                                        input logic [SEQ_N-1:0] flags_in,
                                        input logic [SEQ_N-1:0][15:0] result_in);
    case (kd)
      K_ID: return ID_VALUE;
      K_CTRL: return m_ctrl;
      K_START: return 32'd0;
      K_STATUS: return {28'd0, busy_in, |flags_in, m_ovr, m_done};
      K_IRQ_EN: return m_irq_en;
      K_SEQ_CFG: return m_seq_cfg;
      K_SPI_CFG: return m_spi_cfg;
      K_SPI_TIME: return m_spi_time;
      K_DELAY: return m_delay;
      K_FORMAT: return m_format;
      K_SEQ_COUNT: return {16'd0, m_seq_cnt};
      K_OVR_COUNT: return {16'd0, m_ovr_cnt};
      K_LIMIT_FLAGS: return 32'(flags_in);
      K_CMD: return m_cmd[k];
      K_CSSEL: return m_cssel[k];
      K_WINDOW: return m_win[k];
      K_RESULT: return {16'd0, result_in[k]};
      default: return 32'd0;
    endcase
  endfunction

  function automatic logic [31:0] wmask(input kind_e kd);
    case (kd)
      K_CTRL: return M_CTRL;
      K_IRQ_EN: return M_IRQ_EN;
      K_SEQ_CFG: return M_SEQ_CFG;
      K_SPI_CFG: return M_SPI_CFG;
      K_SPI_TIME: return M_SPI_TIME;
      K_DELAY: return M_DELAY;
      K_FORMAT: return M_FORMAT;
      K_CMD: return M_CMD;
      K_CSSEL: return M_CSSEL;
      K_WINDOW: return M_WINDOW;
      default: return 32'd0;
    endcase
  endfunction

  // Value check of a merged register value: 1 when it fails.
  function automatic bit bad_value(input kind_e kd, input logic [31:0] v);
    case (kd)
      K_SEQ_CFG: return int'(v[3:0]) >= int'(SEQ_N);
      K_SPI_CFG: return int'(v[13:8]) < 8 || int'(v[13:8]) > 32;
      K_CSSEL:   return int'(v[1:0]) >= int'(CS_N);
      default:   return 1'b0;
    endcase
  endfunction

  // The ERR decision of a request in this clock, as the specification lists
  // it; lock_in is BUSY or an accepted trigger in the request clock.
  function automatic bit err_of(input bit we, input logic [11:0] a, input logic [3:0] s,
                                input logic [31:0] d, input bit lock_in, output bit by_lock,
                                output bit by_value);
    kind_e kd;
    int unsigned k;
    logic [31:0] merged;
    by_lock = 1'b0;
    by_value = 1'b0;
    kd = decode(a, k);
    if (kd == K_NONE) return 1'b1;
    if (!we) return 1'b0;
    if (is_ro(kd)) return 1'b1;
    merged = image(kd, k, 1'b0, '0, '0);
    merged = ((merged & ~lanes(s)) | (d & lanes(s))) & wmask(kd);
    if (bad_value(kd, merged)) begin
      by_value = 1'b1;
      return 1'b1;
    end
    if (is_locked(kd) && lock_in) begin
      by_lock = 1'b1;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  always @(cb_s) begin
    bit strobe;
    bit req;
    bit err;
    bit by_lock;
    bit by_value;
    logic [31:0] rd;
    logic [11:0] a;
    kind_e kd;
    int unsigned k;
    logic [31:0] lm;
    logic [31:0] merged;
    bit e_prescale_clr;
    bit e_sw_start;
    logic [SEQ_N-1:0] e_limit_clr;
    bit done_clr;
    bit ovr_clr;
    bit irq_nxt;
    logic [2:0] cause;
    string what;
    strobe = cb_s.cyc && cb_s.stb;
    a = {cb_s.adr, 2'b00};
    lm = lanes(cb_s.sel);
    req = strobe && !(ack_r || err_r);
    err = 1'b0;
    by_lock = 1'b0;
    by_value = 1'b0;
    rd = '0;
    kd = decode(a, k);
    if (req) begin
      err = err_of(cb_s.we, a, cb_s.sel, cb_s.dat_w, cb_s.st_busy || cb_s.st_accept, by_lock,
                   by_value);
      if (!err && !cb_s.we) rd = image(kd, k, cb_s.st_busy, cb_s.st_flags, cb_s.st_result);
    end
    // Pulses of this clock's request.
    e_prescale_clr = 1'b0;
    e_sw_start = 1'b0;
    e_limit_clr = '0;
    done_clr = 1'b0;
    ovr_clr = 1'b0;
    if (req && cb_s.we && !err) begin
      if (kd == K_CTRL) e_prescale_clr = 1'b1;
      if (kd == K_START) e_sw_start = cb_s.sel[0] && cb_s.dat_w[0];
      if (kd == K_LIMIT_FLAGS) e_limit_clr = SEQ_N'(cb_s.dat_w & lm);
      if (kd == K_STATUS) begin
        done_clr = cb_s.sel[0] && cb_s.dat_w[0];
        ovr_clr  = cb_s.sel[0] && cb_s.dat_w[1];
      end
    end
    cause   = {|cb_s.st_flags, m_ovr, m_done};
    irq_nxt = |(cause & m_irq_en[2:0]);
    if (m_valid && cb_s.rst_n === 1'b1) begin
      what = "";
      n_clock_checks++;
      if (cb_s.ack !== (ack_r && strobe) || cb_s.err !== (err_r && strobe))
        what = {
          what,
          $sformatf(
              " ack=%b err=%b exp %b %b", cb_s.ack, cb_s.err, ack_r && strobe, err_r && strobe
          )
        };
      if (ack_r && strobe && read_r && cb_s.dat_r !== rdata_r)
        what = {what, $sformatf(" read %h exp %h", cb_s.dat_r, rdata_r)};
      if (cb_s.trig_sel !== m_ctrl[1:0] || cb_s.prescale !== m_ctrl[15:8])
        what = {
          what, $sformatf(" CTRL outputs %b %h, exp %h", cb_s.trig_sel, cb_s.prescale, m_ctrl)
        };
      if (cb_s.len_m1 !== m_seq_cfg[3:0] || cb_s.pipe !== m_seq_cfg[8])
        what = {
          what, $sformatf(" SEQ_CFG outputs %h %b, exp %h", cb_s.len_m1, cb_s.pipe, m_seq_cfg)
        };
      if (cb_s.div !== m_spi_cfg[7:0] || cb_s.frame_bits !== m_spi_cfg[13:8] ||
          cb_s.cpol !== m_spi_cfg[16] || cb_s.cpha !== m_spi_cfg[17])
        what = {
          what,
          $sformatf(
              " SPI_CFG outputs %h %0d %b %b, exp %h",
              cb_s.div,
              cb_s.frame_bits,
              cb_s.cpol,
              cb_s.cpha,
              m_spi_cfg
          )
        };
      if (cb_s.setup !== m_spi_time[7:0] || cb_s.hold !== m_spi_time[15:8] ||
          cb_s.quiet !== m_spi_time[23:16])
        what = {
          what,
          $sformatf(
              " SPI_TIME outputs %h %h %h, exp %h", cb_s.setup, cb_s.hold, cb_s.quiet, m_spi_time
          )
        };
      if (cb_s.delay !== m_delay[15:0])
        what = {what, $sformatf(" o_delay %h exp %h", cb_s.delay, m_delay)};
      if (cb_s.shift !== m_format[4:0] || cb_s.width_m1 !== m_format[11:8])
        what = {
          what, $sformatf(" FORMAT outputs %0d %0d, exp %h", cb_s.shift, cb_s.width_m1, m_format)
        };
      for (int j = 0; j < int'(SEQ_N); j++) begin
        if (cb_s.tab_cmd[j] !== m_cmd[j])
          what = {what, $sformatf(" o_tab_cmd[%0d] %h exp %h", j, cb_s.tab_cmd[j], m_cmd[j])};
        if (cb_s.tab_cs[j] !== m_cssel[j][1:0])
          what = {what, $sformatf(" o_tab_cs[%0d] %0d exp %0d", j, cb_s.tab_cs[j], m_cssel[j])};
        if (cb_s.win[j] !== m_win[j])
          what = {what, $sformatf(" o_win[%0d] %h exp %h", j, cb_s.win[j], m_win[j])};
      end
      if (cb_s.prescale_clr !== e_prescale_clr || cb_s.sw_start !== e_sw_start ||
          cb_s.limit_clr !== e_limit_clr)
        what = {
          what,
          $sformatf(
              " pulses prescale_clr %b sw_start %b limit_clr %b, exp %b %b %b",
              cb_s.prescale_clr,
              cb_s.sw_start,
              cb_s.limit_clr,
              e_prescale_clr,
              e_sw_start,
              e_limit_clr
          )
        };
      if (cb_s.irq !== m_irq) what = {what, $sformatf(" o_irq %b exp %b", cb_s.irq, m_irq)};
      if (what != "") fail(what);
      if (e_prescale_clr) n_prescale_clr++;
      if (e_sw_start) n_sw_start++;
      if (e_limit_clr != '0) n_limit_clr++;
      if ((done_clr && cb_s.st_seq_end && m_done) || (ovr_clr && cb_s.st_overrun && m_ovr))
        n_w1c_event++;
      if (req) begin
        if (err) n_err++;
        if (by_lock) n_err_lock++;
        if (by_value) n_err_value++;
        if (cb_s.we) n_writes++;
        else n_reads++;
      end
      if (cb_s.irq && !prev_irq) n_irq_rise++;
      prev_irq = cb_s.irq;
    end
    // The edge.
    if (cb_s.rst_n !== 1'b1) begin
      if (m_valid && prev_rst_n) n_resets++;
      model_reset();
      m_valid  = 1'b1;
      prev_irq = 1'b0;
    end else begin
      if (req && cb_s.we && !err) begin
        merged = ((image(kd, k, 1'b0, '0, '0) & ~lm) | (cb_s.dat_w & lm)) & wmask(kd);
        case (kd)
          K_CTRL: m_ctrl = merged;
          K_IRQ_EN: m_irq_en = merged;
          K_SEQ_CFG: m_seq_cfg = merged;
          K_SPI_CFG: m_spi_cfg = merged;
          K_SPI_TIME: m_spi_time = merged;
          K_DELAY: m_delay = merged;
          K_FORMAT: m_format = merged;
          K_CMD: m_cmd[k] = merged;
          K_CSSEL: m_cssel[k] = merged;
          K_WINDOW: m_win[k] = merged;
          default: ;
        endcase
      end
      // Sticky flags: an event in the clock of its clear wins; the W1C of
      // OVR clears the count, to 1 with an overrun in the same clock.
      m_done = (m_done && !done_clr) || cb_s.st_seq_end;
      m_ovr  = (m_ovr && !ovr_clr) || cb_s.st_overrun;
      if (ovr_clr) m_ovr_cnt = cb_s.st_overrun ? 16'd1 : 16'd0;
      else if (cb_s.st_overrun && m_ovr_cnt != 16'hFFFF) m_ovr_cnt++;
      if (cb_s.st_seq_end) m_seq_cnt++;
      m_irq   = irq_nxt;
      ack_r   = req && !err;
      err_r   = req && err;
      read_r  = req && !cb_s.we;
      rdata_r = rd;
    end
    prev_rst_n = (cb_s.rst_n === 1'b1);
  end

  // ---------------------------------------------------------------- status inputs
  // Random mode: a sequencer-like busy level, accepts only while idle,
  // overruns and sequence ends only while busy, random results and flags,
  // changing one time unit after every edge. Directed mode: the test sets the
  // levels two time units after an edge, or the modes above.
  bit stim_random;
  always @(posedge clk) begin
    #1;
    if (stim_random) begin
      // Busy about a third of the clocks, in runs.
      if (st_busy ? ($urandom_range(14) == 0) : ($urandom_range(29) == 0)) st_busy = !st_busy;
      st_accept  = !st_busy && ($urandom_range(7) == 0);
      st_overrun = st_busy && ($urandom_range(5) == 0);
      st_seq_end = st_busy && ($urandom_range(11) == 0);
      if ($urandom_range(2) == 0)
        for (int j = 0; j < int'(SEQ_N); j++) st_result[j] = 16'($urandom);
      if ($urandom_range(9) == 0) st_flags = ($urandom_range(1) == 0) ? '0 : SEQ_N'($urandom);
    end
  end

  task automatic st_quiet();
    stim_random = 1'b0;
    acc_mode = 0;
    end_mode = 0;
    ovr_mode = 0;
    @(posedge clk);
    #2;
    st_busy    = 1'b0;
    st_accept  = 1'b0;
    st_overrun = 1'b0;
    st_seq_end = 1'b0;
    st_flags   = '0;
  endtask

  // ---------------------------------------------------------------- bus tasks
  // A write or read with the answer checked against the expectation.
  task automatic wr(input logic [11:0] a, input logic [31:0] d, input logic [3:0] s,
                    input bit exp_err, input string what);
    logic e;
    wb.wb_write(a, d, s, e);
    #2;
    chk(e === exp_err, $sformatf(
        "%s: write 0x%03h sel %b data %h: ERR %b, expected %b", what, a, s, d, e, exp_err));
  endtask

  task automatic rd(input logic [11:0] a, input logic [31:0] exp_val, input bit exp_err,
                    input string what);
    logic [31:0] v;
    logic e;
    wb.wb_read(a, v, e);
    #2;
    chk(e === exp_err && (exp_err || v === exp_val), $sformatf(
        "%s: read 0x%03h: %h ERR %b, expected %h ERR %b", what, a, v, e, exp_val, exp_err));
  endtask

  task automatic rd_val(input logic [11:0] a, output logic [31:0] v);
    logic e;
    wb.wb_read(a, v, e);
    #2;
    chk(e === 1'b0, $sformatf("read 0x%03h answered ERR", a));
  endtask

  task automatic do_reset(input int unsigned low);
    @(posedge clk);
    #2 rst_n = 1'b0;
    repeat (low) @(posedge clk);
    #2 rst_n = 1'b1;
    @(posedge clk);
    #2;
  endtask

  task automatic clk_n(input int unsigned n);
    repeat (n) @(posedge clk);
    #2;
  endtask

  function automatic logic [11:0] a_cmd(input int unsigned k);
    return A_CMD0 + 12'(16 * k);
  endfunction
  function automatic logic [11:0] a_cssel(input int unsigned k);
    return A_CSSEL0 + 12'(16 * k);
  endfunction
  function automatic logic [11:0] a_window(input int unsigned k);
    return A_WINDOW0 + 12'(16 * k);
  endfunction
  function automatic logic [11:0] a_result(input int unsigned k);
    return A_RESULT0 + 12'(4 * k);
  endfunction

  // A valid random value of an RW register (its checks passed).
  function automatic logic [31:0] valid_value(input logic [11:0] a);
    logic [31:0] v;
    v = $urandom;
    if (a == A_SEQ_CFG) v[3:0] = 4'($urandom_range(SEQ_N - 1));
    if (a == A_SPI_CFG) v[13:8] = 6'($urandom_range(8, 32));
    if (a >= A_CMD0 && a < 12'h200 && a[3:0] == 4'h4) v[1:0] = 2'($urandom_range(CS_N - 1));
    return v;
  endfunction

  // ---------------------------------------------------------------- directed tests
  // Reset values of every register and every configuration output.
  task automatic t_reset_values();
    st_quiet();
    for (int j = 0; j < int'(SEQ_N); j++) st_result[j] = '0;
    do_reset(2);
    chk(
        trig_sel === 2'd0 && prescale === 8'd0 && delay === 16'd0 && len_m1 === 4'd0 &&
            pipe === 1'b0 && div === 8'd0 && frame_bits === 6'd16 && cpol === 1'b0 &&
            cpha === 1'b0 && setup === 8'd0 && hold === 8'd0 && quiet === 8'd0 &&
            shift === 5'd0 && width_m1 === 4'd15 && irq === 1'b0,
        "configuration outputs after reset");
    for (int j = 0; j < int'(SEQ_N); j++)
      chk(tab_cmd[j] === 32'd0 && tab_cs[j] === 2'd0 && win[j] === 32'hFFFF_0000, $sformatf(
          "entry %0d outputs after reset", j));
    rd(A_ID, ID_VALUE, 1'b0, "ID");
    rd(A_CTRL, R_CTRL, 1'b0, "CTRL reset");
    rd(A_START, 32'd0, 1'b0, "START reads 0");
    rd(A_STATUS, R_STATUS, 1'b0, "STATUS reset");
    rd(A_IRQ_EN, R_IRQ_EN, 1'b0, "IRQ_EN reset");
    rd(A_SEQ_CFG, R_SEQ_CFG, 1'b0, "SEQ_CFG reset");
    rd(A_SPI_CFG, R_SPI_CFG, 1'b0, "SPI_CFG reset");
    rd(A_SPI_TIME, R_SPI_TIME, 1'b0, "SPI_TIME reset");
    rd(A_DELAY, R_DELAY, 1'b0, "DELAY reset");
    rd(A_FORMAT, R_FORMAT, 1'b0, "FORMAT reset");
    rd(A_SEQ_COUNT, 32'd0, 1'b0, "SEQ_COUNT reset");
    rd(A_OVR_COUNT, 32'd0, 1'b0, "OVR_COUNT reset");
    rd(A_LIMIT_FLAGS, 32'd0, 1'b0, "LIMIT_FLAGS reset");
    for (int j = 0; j < int'(SEQ_N); j++) begin
      rd(a_cmd(j), R_CMD, 1'b0, "CMD reset");
      rd(a_cssel(j), R_CSSEL, 1'b0, "CSSEL reset");
      rd(a_window(j), R_WINDOW, 1'b0, "WINDOW reset");
      rd(a_result(j), 32'd0, 1'b0, "RESULT with a zero input");
    end
  endtask

  // Every RW register: each byte lane alone, all lanes, no lane; the value
  // read back is the merge of the old value and the written lanes, with the
  // unlisted bits 0; the configuration outputs follow (compared every clock).
  task automatic t_rw();
    logic [11:0] regs[$];
    logic [31:0] m;
    st_quiet();
    regs.push_back(A_CTRL);
    regs.push_back(A_IRQ_EN);
    regs.push_back(A_SEQ_CFG);
    regs.push_back(A_SPI_CFG);
    regs.push_back(A_SPI_TIME);
    regs.push_back(A_DELAY);
    regs.push_back(A_FORMAT);
    for (int j = 0; j < int'(SEQ_N); j++) begin
      regs.push_back(a_cmd(j));
      regs.push_back(a_cssel(j));
      regs.push_back(a_window(j));
    end
    foreach (regs[i]) begin
      logic [31:0] old;
      logic [31:0] d;
      kind_e kd;
      int unsigned k;
      kd = decode(regs[i], k);
      m  = wmask(kd);
      for (int step = 0; step < 7; step++) begin
        logic [3:0] s;
        logic [31:0] exp_v;
        bit exp_err;
        s = (step < 4) ? 4'(1 << step) : (step == 4) ? 4'hF : (step == 5) ? 4'h0 : 4'($urandom);
        rd_val(regs[i], old);
        chk((old & ~m) == 32'd0, $sformatf("0x%03h: unlisted bits read %h", regs[i], old & ~m));
        d = (step == 4) ? ~old : $urandom;
        exp_v = ((old & ~lanes(s)) | (d & lanes(s))) & m;
        exp_err = bad_value(kd, exp_v);
        if (step == 4 && exp_err) begin
          // All lanes: a valid value with every field changed where it can.
          d = valid_value(regs[i]);
          exp_v = d & m;
          exp_err = 1'b0;
        end
        wr(regs[i], d, s, exp_err, "RW field write");
        rd(regs[i], exp_err ? old : exp_v, 1'b0, "RW field read back");
      end
      // Reads ignore the byte selects.
      for (int s = 0; s < 16; s += 5) begin
        logic [31:0] v;
        logic e;
        rd_val(regs[i], old);
        wb.wb_xfer(1'b0, regs[i], 32'd0, 4'(s), 1'b0, v, e);
        #2;
        chk(e === 1'b0 && v === old, $sformatf(
            "0x%03h read with sel %b: %h, expected %h", regs[i], 4'(s), v, old));
      end
      // Every writable bit set and cleared (where the checks allow it).
      d = m;
      if (!bad_value(kd, d)) begin
        wr(regs[i], 32'hFFFF_FFFF, 4'hF, 1'b0, "all ones");
        rd(regs[i], m, 1'b0, "all ones read back");
      end
      wr(regs[i], 32'd0, 4'hF, bad_value(kd, 32'd0), "all zeros");
    end
  endtask

  // Read-only registers and fields: writes to ID, SEQ_COUNT, OVR_COUNT and
  // RESULT[k] are ERR with no effect; STATUS's RO bits and the unlisted bits
  // of every register ignore writes.
  task automatic t_ro();
    st_quiet();
    for (int j = 0; j < int'(SEQ_N); j++) st_result[j] = 16'($urandom);
    wr(A_ID, $urandom, 4'hF, 1'b1, "write to ID");
    wr(A_ID, 32'd0, 4'h0, 1'b1, "write to ID, no lanes");
    rd(A_ID, ID_VALUE, 1'b0, "ID after writes");
    wr(A_SEQ_COUNT, 32'hFFFF_FFFF, 4'hF, 1'b1, "write to SEQ_COUNT");
    rd(A_SEQ_COUNT, 32'd0, 1'b0, "SEQ_COUNT after the write");
    wr(A_OVR_COUNT, 32'hFFFF_FFFF, 4'hF, 1'b1, "write to OVR_COUNT");
    rd(A_OVR_COUNT, 32'd0, 1'b0, "OVR_COUNT after the write");
    for (int j = 0; j < int'(SEQ_N); j++) begin
      wr(a_result(j), $urandom, 4'hF, 1'b1, "write to RESULT");
      rd(a_result(j), {16'd0, st_result[j]}, 1'b0, "RESULT after the write");
    end
    // STATUS: BUSY and LIMIT follow the inputs and ignore writes.
    st_busy  = 1'b1;
    st_flags = SEQ_N'(1);
    wr(A_STATUS, 32'hFFFF_FFF0, 4'hF, 1'b0, "write of STATUS's RO and unlisted bits");
    rd(A_STATUS, 32'h0000_000C, 1'b0, "STATUS with BUSY and LIMIT inputs");
    wr(A_STATUS, 32'hFFFF_FFFF, 4'hF, 1'b0, "W1C of STATUS while busy");
    rd(A_STATUS, 32'h0000_000C, 1'b0, "STATUS BUSY and LIMIT not cleared");
    st_busy  = 1'b0;
    st_flags = '0;
    rd(A_STATUS, 32'h0000_0000, 1'b0, "STATUS with inputs low");
    // LIMIT_FLAGS reads the flags, zero above SEQ_N-1.
    st_flags = '1;
    rd(A_LIMIT_FLAGS, 32'((33'd1 << SEQ_N) - 33'd1), 1'b0, "LIMIT_FLAGS all set");
    st_flags = '0;
    // START: reads 0, before and after a write.
    wr(A_START, 32'hFFFF_FFFE, 4'hF, 1'b0, "START write without bit 0");
    rd(A_START, 32'd0, 1'b0, "START reads 0");
  endtask

  // Every word offset of the 4 KiB window: mapped or ERR, read and write.
  task automatic t_unmapped();
    st_quiet();
    for (int off = 0; off < 4096; off += 4) begin
      kind_e kd;
      int unsigned k;
      logic [31:0] v;
      logic e;
      kd = decode(12'(off), k);
      wb.wb_read(12'(off), v, e);
      #2;
      chk(e === (kd == K_NONE), $sformatf(
          "read of 0x%03h: ERR %b, expected %b", off, e, kd == K_NONE));
      if (kd == K_NONE) begin
        wb.wb_write(12'(off), $urandom, 4'($urandom), e);
        #2;
        chk(e === 1'b1, $sformatf("write of unmapped 0x%03h not ERR", off));
      end
    end
    // Nothing changed: every register still at the value the model holds
    // (compared on every read answer).
    for (int off = 0; off < 12'h240; off += 4) begin
      kind_e kd;
      int unsigned k;
      logic [31:0] v;
      logic e;
      kd = decode(12'(off), k);
      if (kd != K_NONE) wb.wb_read(12'(off), v, e);
    end
  endtask

  // Value checks on the merged value, with partial lanes; ERR has no effect.
  task automatic t_values();
    logic [31:0] old;
    logic [31:0] d;
    st_quiet();
    // SEQ_CFG.LEN_M1: every value.
    for (int v = 0; v < 16; v++) begin
      rd_val(A_SEQ_CFG, old);
      d = ($urandom & ~32'hF) | 32'(v);
      wr(A_SEQ_CFG, d, 4'hF, v >= int'(SEQ_N), "LEN_M1 check");
      rd(A_SEQ_CFG, (v >= int'(SEQ_N)) ? old : (d & M_SEQ_CFG), 1'b0, "SEQ_CFG after the check");
      // Without lane 0 the field keeps its old, valid value: no ERR.
      wr(A_SEQ_CFG, d, 4'b1110, 1'b0, "LEN_M1 lane not written");
    end
    // SPI_CFG.FRAME_BITS: every 6-bit value; lane 1 alone, and lanes without
    // lane 1 carrying a bad value.
    for (int v = 0; v < 64; v++) begin
      bit bad;
      bad = (v < 8) || (v > 32);
      rd_val(A_SPI_CFG, old);
      d = $urandom;
      d[13:8] = 6'(v);
      wr(A_SPI_CFG, d, 4'b0010, bad, "FRAME_BITS check, lane 1");
      rd(A_SPI_CFG, bad ? old : ((old & ~32'h0000_FF00) | (d & 32'h0000_FF00)) & M_SPI_CFG, 1'b0,
         "SPI_CFG after the check");
      rd_val(A_SPI_CFG, old);
      wr(A_SPI_CFG, d, 4'b1101, 1'b0, "FRAME_BITS lane not written");
      rd(A_SPI_CFG, ((old & ~32'hFFFF_00FF) | (d & 32'hFFFF_00FF)) & M_SPI_CFG, 1'b0,
         "SPI_CFG other lanes");
      wr(A_SPI_CFG, d, 4'hF, bad, "FRAME_BITS check, all lanes");
    end
    // CSSEL[k]: every 2-bit value.
    for (int j = 0; j < int'(SEQ_N); j++) begin
      for (int v = 0; v < 4; v++) begin
        bit bad;
        bad = v >= int'(CS_N);
        rd_val(a_cssel(j), old);
        d = ($urandom & ~32'h3) | 32'(v);
        wr(a_cssel(j), d, 4'hF, bad, "CSSEL check");
        rd(a_cssel(j), bad ? old : 32'(v), 1'b0, "CSSEL after the check");
        wr(a_cssel(j), d, 4'b1110, 1'b0, "CSSEL lane 0 not written");
      end
    end
  endtask

  // The lock: locked registers ERR with no effect while busy and in an
  // accept clock; the others write normally; the accept of another clock
  // does not lock.
  task automatic t_lock();
    logic [11:0] locked[$];
    logic [11:0] free  [$];
    logic [31:0] old;
    st_quiet();
    locked.push_back(A_SEQ_CFG);
    locked.push_back(A_SPI_CFG);
    locked.push_back(A_SPI_TIME);
    locked.push_back(A_DELAY);
    locked.push_back(A_FORMAT);
    for (int j = 0; j < int'(SEQ_N); j++) begin
      locked.push_back(a_cmd(j));
      locked.push_back(a_cssel(j));
    end
    free.push_back(A_CTRL);
    free.push_back(A_START);
    free.push_back(A_STATUS);
    free.push_back(A_IRQ_EN);
    free.push_back(A_LIMIT_FLAGS);
    for (int j = 0; j < int'(SEQ_N); j++) free.push_back(a_window(j));
    for (int mode = 0; mode < 3; mode++) begin
      // 0: busy level; 1: accept in the request clock only; 2: busy and
      // accept in the request clock.
      foreach (locked[i]) begin
        logic [31:0] d;
        d = valid_value(locked[i]);
        rd_val(locked[i], old);
        if (mode != 1) st_busy = 1'b1;
        if (mode != 0) acc_mode = 1;
        wr(locked[i], d, 4'hF, 1'b1, $sformatf("locked write (mode %0d)", mode));
        wr(locked[i], d, 4'h0, 1'b1, $sformatf("locked write, no lanes (mode %0d)", mode));
        st_busy  = 1'b0;
        acc_mode = 0;
        rd(locked[i], old, 1'b0, "locked register unchanged");
      end
      foreach (free[i]) begin
        logic [31:0] d;
        d = (free[i] == A_STATUS) ? 32'd0 : valid_value(free[i]);
        if (mode != 1) st_busy = 1'b1;
        if (mode != 0) acc_mode = 1;
        wr(free[i], d, 4'hF, 1'b0, $sformatf("write never locked (mode %0d)", mode));
        st_busy  = 1'b0;
        acc_mode = 0;
      end
    end
    // An accept in the clocks around the request does not lock: the accept
    // is high in every clock but the request clock.
    foreach (locked[i]) begin
      logic [31:0] d;
      int unsigned k;
      d = valid_value(locked[i]);
      acc_mode = 2;
      clk_n(2);
      wr(locked[i], d, 4'hF, 1'b0, "write with accept outside the request clock");
      acc_mode = 0;
      rd(locked[i], d & wmask(decode(locked[i], k)), 1'b0, "write outside the lock");
    end
  endtask

  // Sticky DONE and OVR, their W1C by lane, an event in the clock of its
  // clear, the counts: SEQ_COUNT wrapping, OVR_COUNT saturating and cleared.
  task automatic t_status();
    logic [31:0] c0;
    st_quiet();
    wr(A_IRQ_EN, 32'd0, 4'hF, 1'b0, "IRQ_EN off");
    // DONE from a sequence end: set in the next clock, sticky; no interrupt
    // with its enable off.
    rd_val(A_SEQ_COUNT, c0);
    st_seq_end = 1'b1;
    @(posedge clk);
    #2 st_seq_end = 1'b0;
    clk_n(2);
    chk(irq === 1'b0, "o_irq with IRQ_EN 0");
    rd(A_STATUS, 32'h1, 1'b0, "DONE after a sequence end");
    rd(A_SEQ_COUNT, (c0 + 1) & 32'hFFFF, 1'b0, "SEQ_COUNT after a sequence end");
    wr(A_STATUS, 32'h1, 4'b1110, 1'b0, "W1C of DONE without lane 0");
    rd(A_STATUS, 32'h1, 1'b0, "DONE kept without lane 0");
    wr(A_STATUS, 32'h2, 4'hF, 1'b0, "W1C of OVR only");
    rd(A_STATUS, 32'h1, 1'b0, "DONE kept by a W1C of OVR");
    wr(A_STATUS, 32'h1, 4'h1, 1'b0, "W1C of DONE");
    rd(A_STATUS, 32'h0, 1'b0, "DONE cleared");
    // A sequence end in the clock of the clear: DONE stays set.
    st_seq_end = 1'b1;
    @(posedge clk);
    #2 st_seq_end = 1'b0;
    end_mode = 1;
    wr(A_STATUS, 32'h1, 4'h1, 1'b0, "W1C of DONE with a sequence end");
    end_mode = 0;
    rd(A_STATUS, 32'h1, 1'b0, "DONE kept by the event of its clear clock");
    wr(A_STATUS, 32'h1, 4'h1, 1'b0, "W1C of DONE");
    // OVR and OVR_COUNT.
    st_busy = 1'b1;
    repeat (3) begin
      st_overrun = 1'b1;
      clk_n(1);
      st_overrun = 1'b0;
      clk_n(1);
    end
    rd(A_STATUS, 32'hA, 1'b0, "OVR after overruns (BUSY set)");
    rd(A_OVR_COUNT, 32'd3, 1'b0, "OVR_COUNT after 3 overruns");
    wr(A_STATUS, 32'h2, 4'b1110, 1'b0, "W1C of OVR without lane 0");
    rd(A_OVR_COUNT, 32'd3, 1'b0, "OVR_COUNT kept without lane 0");
    ovr_mode = 1;
    wr(A_STATUS, 32'h2, 4'h1, 1'b0, "W1C of OVR with an overrun");
    ovr_mode = 0;
    rd(A_STATUS, 32'hA, 1'b0, "OVR kept by the event of its clear clock");
    rd(A_OVR_COUNT, 32'd1, 1'b0, "OVR_COUNT 1 after a clear with an overrun");
    // Saturation: 65,540 overruns in a row.
    st_overrun = 1'b1;
    repeat (65540) @(posedge clk);
    #2 st_overrun = 1'b0;
    rd(A_OVR_COUNT, 32'h0000_FFFF, 1'b0, "OVR_COUNT saturated");
    st_overrun = 1'b1;
    repeat (5) @(posedge clk);
    #2 st_overrun = 1'b0;
    rd(A_OVR_COUNT, 32'h0000_FFFF, 1'b0, "OVR_COUNT stays at 0xFFFF");
    wr(A_STATUS, 32'h2, 4'h1, 1'b0, "W1C of OVR");
    rd(A_OVR_COUNT, 32'd0, 1'b0, "OVR_COUNT cleared with OVR");
    rd(A_STATUS, 32'h8, 1'b0, "OVR cleared");
    st_busy = 1'b0;
    // SEQ_COUNT wraps: 65,536 sequence ends bring it back.
    rd_val(A_SEQ_COUNT, c0);
    st_seq_end = 1'b1;
    repeat (65536 + 2) @(posedge clk);
    #2 st_seq_end = 1'b0;
    rd(A_SEQ_COUNT, (c0 + 2) & 32'hFFFF, 1'b0, "SEQ_COUNT wrapped");
    wr(A_STATUS, 32'h3, 4'h1, 1'b0, "W1C of DONE and OVR");
  endtask

  // Each interrupt cause raising o_irq when enabled, and masked; o_irq low
  // again once the cause is cleared or disabled (timing compared every clock).
  task automatic t_irq();
    st_quiet();
    wr(A_STATUS, 32'h3, 4'h1, 1'b0, "clear");
    for (int c = 0; c < 3; c++) begin
      for (int en = 0; en < 2; en++) begin
        wr(A_IRQ_EN, en ? 32'(1 << c) : 32'(7 & ~(1 << c)), 4'hF, 1'b0, "IRQ_EN");
        if (c == 0) st_seq_end = 1'b1;
        if (c == 1) begin
          st_busy = 1'b1;
          st_overrun = 1'b1;
        end
        if (c == 2) st_flags = SEQ_N'(1) << (SEQ_N - 1);
        @(posedge clk);
        #2;
        st_seq_end = 1'b0;
        st_overrun = 1'b0;
        st_busy = 1'b0;
        repeat (2) @(posedge clk);
        #2;
        chk(irq === 1'(en), $sformatf("o_irq %b for cause %0d with enable %0d", irq, c, en));
        if (en) begin
          // Disable: low two clocks after the write's request clock.
          wr(A_IRQ_EN, 32'd0, 4'hF, 1'b0, "IRQ_EN off");
          chk(irq === 1'b0, "o_irq after the cause was disabled");
          wr(A_IRQ_EN, 32'(1 << c), 4'hF, 1'b0, "IRQ_EN on");
          @(posedge clk);
          #2 chk(irq === 1'b1, "o_irq after the cause was enabled again");
        end
        // Clear the cause.
        if (c == 2) st_flags = '0;
        else wr(A_STATUS, 32'(1 << c), 4'h1, 1'b0, "W1C of the cause");
        repeat (2) @(posedge clk);
        #2 chk(irq === 1'b0, $sformatf("o_irq after cause %0d was cleared", c));
      end
    end
    wr(A_IRQ_EN, 32'd0, 4'hF, 1'b0, "IRQ_EN off");
  endtask

  // The command pulses: START, CTRL writes, LIMIT_FLAGS clears (compared in
  // every clock; here each case once).
  task automatic t_pulses();
    st_quiet();
    wr(A_START, 32'h1, 4'h1, 1'b0, "START");
    wr(A_START, 32'h1, 4'b1110, 1'b0, "START without lane 0");
    wr(A_START, 32'hFFFF_FFFE, 4'hF, 1'b0, "START with bit 0 clear");
    st_busy = 1'b1;
    wr(A_START, 32'h1, 4'hF, 1'b0, "START while busy");
    st_busy = 1'b0;
    for (int s = 0; s < 16; s++) wr(A_CTRL, $urandom, 4'(s), 1'b0, "CTRL write");
    for (int s = 0; s < 16; s++) wr(A_LIMIT_FLAGS, $urandom, 4'(s), 1'b0, "LIMIT_FLAGS write");
    wr(A_LIMIT_FLAGS, 32'hFFFF_FFFF, 4'hF, 1'b0, "LIMIT_FLAGS all");
    st_flags = '1;
    wr(A_LIMIT_FLAGS, 32'hFFFF_FFFF, 4'hF, 1'b0, "LIMIT_FLAGS with flags set");
    st_flags = '0;
  endtask

  // Random register traffic against the model, with the status inputs random
  // in every clock and resets in operation.
  function automatic logic [11:0] rnd_addr();
    int unsigned r;
    r = $urandom_range(99);
    if (r < 45) return 12'(4 * $urandom_range(12));
    if (r < 68) return A_CMD0 + 12'(16 * $urandom_range(SEQ_N - 1)) + 12'(4 * $urandom_range(2));
    if (r < 75) return A_CMD0 + 12'(16 * $urandom_range(16)) + 12'(4 * $urandom_range(3));
    if (r < 85) return A_RESULT0 + 12'(4 * $urandom_range(SEQ_N));
    return 12'(4 * $urandom_range(1023));
  endfunction

  function automatic logic [31:0] rnd_data(input logic [11:0] a);
    if ($urandom_range(4) != 0) return valid_value(a);
    return $urandom;
  endfunction

  task automatic t_random();
    int unsigned ops = 20000;
    void'($value$plusargs("ops=%d", ops));
    st_quiet();
    stim_random = 1'b1;
    for (int i = 0; i < int'(ops); i++) begin
      logic [11:0] a;
      logic [31:0] d;
      logic [31:0] v;
      logic [31:0] v2;
      logic e;
      logic e2;
      bit seen;
      longint unsigned c1;
      longint unsigned c2;
      int unsigned r;
      a = rnd_addr();
      d = rnd_data(a);
      r = $urandom_range(99);
      if (r < 40) wb.wb_read(a, v, e);
      else if (r < 90) wb.wb_write(a, d, ($urandom_range(2) == 0) ? 4'($urandom) : 4'hF, e);
      else if (r < 95) wb.wb_abort(1'($urandom), a, d, 4'($urandom), 1'($urandom), seen);
      else
        wb.wb_xfer_pair(1'($urandom), a, d, 4'($urandom), 1'($urandom), rnd_addr(), $urandom,
                        4'($urandom), v, e, v2, e2, c1, c2);
      wb.idle_clocks = $urandom_range(2);
      if ($urandom_range(399) == 0) do_reset(1 + $urandom_range(2));
    end
    wb.idle_clocks = 0;
    stim_random = 1'b0;
  endtask

  // ---------------------------------------------------------------- run
  initial begin
    longint unsigned limit_clocks = 2_000_000;
    void'($value$plusargs("max_clocks=%d", limit_clocks));
    repeat (limit_clocks) @(posedge clk);
    $display("TEST FAILED: watchdog, no end after %0d clocks", limit_clocks);
    $fatal(1, "watchdog: no end after %0d clocks", limit_clocks);
  end

  initial begin
    int unsigned seed = 1;
    int unsigned problems;
    n_checks = 0;
    n_clock_checks = 0;
    n_fail = 0;
    n_err = 0;
    n_err_lock = 0;
    n_err_value = 0;
    n_writes = 0;
    n_reads = 0;
    n_sw_start = 0;
    n_prescale_clr = 0;
    n_limit_clr = 0;
    n_w1c_event = 0;
    n_irq_rise = 0;
    n_resets = 0;
    prev_irq = 1'b0;
    prev_rst_n = 1'b0;
    m_valid = 1'b0;
    stim_random = 1'b0;
    acc_mode = 0;
    end_mode = 0;
    ovr_mode = 0;
    model_reset();
    test_name = "all";
    void'($value$plusargs("test=%s", test_name));
    if ($value$plusargs("seed=%d", seed)) process::self().srandom(seed);
    $display("parameters: SEQ_N %0d CS_N %0d, test %s, seed %0d", SEQ_N, CS_N, test_name, seed);
    rst_n = 1'b0;
    st_busy = 1'b0;
    st_accept = 1'b0;
    st_overrun = 1'b0;
    st_seq_end = 1'b0;
    st_flags = '0;
    for (int j = 0; j < int'(SEQ_N); j++) st_result[j] = '0;
    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;
    @(posedge clk);
    if (test_name == "directed" || test_name == "all") begin
      t_reset_values();
      t_rw();
      t_ro();
      t_unmapped();
      t_values();
      t_lock();
      t_status();
      t_irq();
      t_pulses();
      // Reset in operation after the directed tests: every value back.
      for (int j = 0; j < int'(SEQ_N); j++) st_result[j] = '0;
      t_reset_values();
    end
    if (test_name == "random" || test_name == "all") t_random();
    if (!(test_name inside {"directed", "random", "all"}))
      fail($sformatf("unknown test %s", test_name));
    st_quiet();
    repeat (10) @(posedge clk);
    problems = u_wb_chk.report();
    chk(problems == 0, "Wishbone protocol checker found problems");
    $display("checks: %0d clocks, %0d reads, %0d writes, %0d ERR (%0d lock, %0d value)",
             n_clock_checks, n_reads, n_writes, n_err, n_err_lock, n_err_value);
    $display(
        "        %0d START pulses, %0d CTRL pulses, %0d LIMIT_FLAGS clears, %0d W1C with an event, %0d o_irq rises, %0d resets",
        n_sw_start, n_prescale_clr, n_limit_clr, n_w1c_event, n_irq_rise, n_resets);
    chk(
        n_clock_checks > 1000 && n_err > 50 && n_err_lock > 10 && n_sw_start > 0 &&
            n_prescale_clr > 0 && n_limit_clr > 0 && n_irq_rise > 0,
        "too little traffic");
    chk(n_err_value > 0, "no value-check ERR");
    if (test_name != "random") chk(n_w1c_event > 0, "no W1C in the clock of an event");
    if (n_fail == 0 && n_checks + n_clock_checks > 0)
      $display("TEST PASSED: %s, %0d checks", test_name, n_checks + n_clock_checks);
    else
      $display(
          "TEST FAILED: %s, %0d mismatch(es) in %0d checks",
          test_name,
          n_fail,
          n_checks + n_clock_checks
      );
    $finish;
  end

endmodule
