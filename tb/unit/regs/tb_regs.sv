// Unit bench of rt_wb_slave with rt_regs, wired as in ribbon_trace: a
// clock-by-clock model of the Wishbone slave, the register file, the window,
// the statistics and the interrupt from doc/spec.rst, directed cases and
// random traffic on a fixed seed. +test= selects the case; +test=new_regs
// covers the sequence-trigger and post-count registers on their own.
module tb_regs
  // Only the port types of the units come from rt_pkg (and the widest field
  // widths they are laid out at); the register map, reset values and field
  // positions are the bench's own below, so a wrong rt_pkg constant fails here.
  import rt_pkg::DATA_W_MAX, rt_pkg::ADDR_W_MAX, rt_pkg::LANES_MAX, rt_pkg::TS_W_MAX;
  import rt_pkg::CNT_W_MAX, rt_pkg::rec_kind_e, rt_pkg::viol_t, rt_pkg::rec_t;
  import rt_pkg::cap_state_e, rt_pkg::limits_t, rt_pkg::trig_cfg_t, rt_pkg::post_cfg_t;
#(
    parameter int unsigned DATA_W = 16,
    parameter int unsigned ADDR_W = 4,
    parameter int unsigned DEPTH  = 64,
    parameter int unsigned TS_W   = 16,
    parameter int unsigned TCNT_W = 8
);

  // ---------------------------------------------------------------- constants of the specification
  // Derived widths (Parameters): WCNT_W = max(TCNT_W, 7).
  localparam int unsigned LANES = DATA_W / 8;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned WCNT_W_FLOOR = 7;
  localparam int unsigned WCNT_W = (TCNT_W > WCNT_W_FLOOR) ? TCNT_W : WCNT_W_FLOOR;
  // Record FIFO entries, as CONFIG1 reports them (Record FIFO).
  localparam int unsigned REC_FIFO_DEPTH = 4;
  // Violation code width (Timing checker).
  localparam int unsigned VIOL_W = 9;

  // Register byte offsets (Registers).
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_CONFIG0 = 12'h004;
  localparam logic [11:0] REG_CONFIG1 = 12'h008;
  localparam logic [11:0] REG_CTRL = 12'h010;
  localparam logic [11:0] REG_STATUS = 12'h014;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h018;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h01C;
  localparam logic [11:0] REG_TRIG_CTRL = 12'h020;
  localparam logic [11:0] REG_TRIG_ADDR_VAL = 12'h024;
  localparam logic [11:0] REG_TRIG_ADDR_MASK = 12'h028;
  localparam logic [11:0] REG_TRIG_DATA_VAL = 12'h02C;
  localparam logic [11:0] REG_TRIG_DATA_MASK = 12'h030;
  localparam logic [11:0] REG_TRIG_VIOL_MASK = 12'h034;
  localparam logic [11:0] REG_PRE_DEPTH = 12'h038;
  localparam logic [11:0] REG_POST_COUNT = 12'h03C;
  localparam logic [11:0] REG_LIMIT_AS = 12'h040;
  localparam logic [11:0] REG_LIMIT_CS = 12'h044;
  localparam logic [11:0] REG_LIMIT_ST = 12'h048;
  localparam logic [11:0] REG_LIMIT_HOLD = 12'h04C;
  localparam logic [11:0] REG_LIMIT_TIMEOUT = 12'h050;
  localparam logic [11:0] REG_STAT_CYCLES = 12'h060;
  localparam logic [11:0] REG_STAT_VIOL_CYCLES = 12'h064;
  localparam logic [11:0] REG_STAT_VIOL_OR = 12'h068;
  localparam logic [11:0] REG_SEQ_CTRL = 12'h070;
  localparam logic [11:0] REG_TRIGA_CTRL = 12'h074;
  localparam logic [11:0] REG_TRIGA_ADDR_VAL = 12'h078;
  localparam logic [11:0] REG_TRIGA_ADDR_MASK = 12'h07C;
  localparam logic [11:0] REG_TRIGA_DATA_VAL = 12'h080;
  localparam logic [11:0] REG_TRIGA_DATA_MASK = 12'h084;
  localparam logic [11:0] REG_TRIGA_VIOL_MASK = 12'h088;
  // The buffer window: record i, word w at 0x800 + 16 i + 4 w.
  localparam logic [11:0] WINDOW_BASE = 12'h800;

  // Reset values other than 0 (Registers).
  localparam logic [31:0] TRIG_CTRL_RST = 32'h0000_0130;
  localparam logic [31:0] VIOL_MASK_RST = 32'h0000_01FF;
  localparam logic [31:0] LIMIT_AS_RST = 32'd1;
  localparam logic [31:0] LIMIT_CS_RST = 32'd1;
  localparam logic [31:0] LIMIT_ST_RST = 32'd3;
  localparam logic [31:0] LIMIT_HOLD_RST = 32'd1;
  localparam logic [31:0] LIMIT_TO_RST = 32'd64;

  // Field positions (Registers): CTRL commands, TRIG_CTRL and TRIGA_CTRL
  // sources and kinds, the count N, SEQ_CTRL, POST_COUNT, STATUS.SEQ_ARMED.
  localparam int unsigned CTRL_ARM = 0;
  localparam int unsigned CTRL_STOP = 1;
  localparam int unsigned CTRL_FORCE = 2;
  localparam int unsigned TRIG_SRC_CYCLE = 0;
  localparam int unsigned TRIG_SRC_VIOL = 1;
  localparam int unsigned TRIG_SRC_TRIP = 2;
  localparam int unsigned TRIG_KIND_RD = 4;
  localparam int unsigned TRIG_KIND_WR = 5;
  localparam int unsigned TRIG_COUNT_LSB = 8;
  localparam int unsigned SEQ_EN_BIT = 0;
  localparam int unsigned SEQ_WINDOW_LSB = 16;
  localparam int unsigned POST_EN_BIT = 0;
  localparam int unsigned POST_COUNT_LSB = 8;
  localparam int unsigned STATUS_SEQ_ARMED = 24;
  // STATUS state codes, driven on i_state as the capture control would.
  localparam logic [2:0] STATE_IDLE = 3'd0;
  localparam logic [2:0] STATE_PRE = 3'd1;
  localparam logic [2:0] STATE_POST = 3'd2;
  localparam logic [2:0] STATE_DONE = 3'd3;
  localparam logic [2:0] STATE_STOPPED = 3'd4;

  localparam int unsigned WATCHDOG_CLOCKS = 400_000;
  localparam int unsigned HALF_PERIOD = 10;
  // The window holds 128 record slots of 16 bytes.
  localparam int unsigned WINDOW_SLOTS = 128;
  localparam int unsigned WINDOW_WORDS = 4;

  localparam logic [31:0] ADDR_FIELD = 32'((64'd1 << ADDR_W) - 1);
  localparam logic [31:0] DATA_FIELD = 32'((64'd1 << DATA_W) - 1);
  localparam logic [31:0] LANE_FIELD = 32'((64'd1 << LANES) - 1);
  localparam logic [31:0] TS_FIELD = 32'((64'd1 << TS_W) - 1);
  localparam logic [31:0] TCNT_FIELD = 32'((64'd1 << TCNT_W) - 1);
  localparam logic [31:0] WCNT_FIELD = 32'((64'd1 << WCNT_W) - 1);
  localparam logic [31:0] PTR_FIELD = 32'(DEPTH - 1);
  localparam logic [31:0] VIOL_FIELD = 32'h0000_01FF;
  localparam logic [31:0] IRQ_FIELD = 32'h0000_0003;
  // TRIG_CTRL: [0] SRC_CYCLE, [1] SRC_VIOL, [2] SRC_TRIP, [4] KIND_READ,
  // [5] KIND_WRITE, [15:8] COUNT.
  localparam logic [31:0] TRIG_CTRL_FIELD = 32'h0000_FF37;
  // TRIGA_CTRL: the sources and kinds of TRIG_CTRL, no count.
  localparam logic [31:0] TRIGA_CTRL_FIELD = 32'h0000_0037;
  localparam logic [31:0] TRIGA_CTRL_RESET = 32'h0000_0030;
  // SEQ_CTRL: [0] SEQ_EN, [31:16] WINDOW.
  localparam logic [31:0] SEQ_CTRL_FIELD = 32'hFFFF_0001;
  // POST_COUNT: [0] ENABLE, [15:8] COUNT.
  localparam logic [31:0] POST_COUNT_FIELD = 32'h0000_FF01;
  // STATUS: state, TRIGGERED, records held, trigger index, SEQ_ARMED.
  localparam logic [31:0] STATUS_FIELD = 32'h01FF_FF0F;
  // ID: "RT", release 2.0.
  localparam logic [31:0] ID_SPEC = 32'h5254_0200;
  localparam logic [31:0] STAT_MAX = 32'hFFFF_FFFF;

  // ---------------------------------------------------------------- clock, bus, DUT
  logic clk;
  logic rst_n;
  initial clk = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;

  rt_wb_if wb (.clk(clk));

  // Capture-side inputs, driven by the bench.
  cap_state_e             cap_state;
  logic                   capturing;
  logic                   triggered;
  logic       [  PTR_W:0] held;
  logic       [PTR_W-1:0] trig_index;
  logic                   evt_trig;
  logic                   evt_done;
  logic                   stat_valid;
  viol_t                  stat_viol;
  logic                   seq_armed;
  // Readout path: the capture control's slot translation is outside this
  // bench, so index i reads rec_mem[i] in the same clock.
  rec_t                   rec_mem    [DEPTH];
  logic       [PTR_W-1:0] rd_index;
  rec_t                   rd_rec;
  assign rd_rec = rec_mem[rd_index];

  logic                  cmd_arm;
  logic                  cmd_stop;
  logic                  cmd_force;
  logic      [PTR_W-1:0] pre_depth;
  limits_t               limits;
  trig_cfg_t             trig_cfg;
  post_cfg_t             post_cfg;
  logic                  irq;

  logic                  req_valid;
  logic                  req_we;
  logic      [     11:2] req_adr;
  logic                  req_err;
  logic      [     31:0] req_rdata;
  logic                  wr_valid;
  logic      [     11:2] wr_adr;
  logic      [      3:0] wr_sel;
  logic      [     31:0] wr_dat;

  rt_wb_slave u_wb_slave (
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
      .i_req_err  (req_err),
      .i_req_rdata(req_rdata),
      .o_wr_valid (wr_valid),
      .o_wr_adr   (wr_adr),
      .o_wr_sel   (wr_sel),
      .o_wr_dat   (wr_dat)
  );

  rt_regs #(
      .DATA_W(DATA_W),
      .ADDR_W(ADDR_W),
      .DEPTH (DEPTH),
      .TS_W  (TS_W),
      .TCNT_W(TCNT_W)
  ) u_regs (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_req_valid (req_valid),
      .i_req_we    (req_we),
      .i_req_adr   (req_adr),
      .o_req_err   (req_err),
      .o_req_rdata (req_rdata),
      .i_wr_valid  (wr_valid),
      .i_wr_adr    (wr_adr),
      .i_wr_sel    (wr_sel),
      .i_wr_dat    (wr_dat),
      .i_state     (cap_state),
      .i_capturing (capturing),
      .i_triggered (triggered),
      .i_held      (held),
      .i_trig_index(trig_index),
      .i_evt_trig  (evt_trig),
      .i_evt_done  (evt_done),
      .o_rd_index  (rd_index),
      .i_rd_rec    (rd_rec),
      .i_stat_valid(stat_valid),
      .i_stat_viol (stat_viol),
      .i_seq_armed (seq_armed),
      .o_arm       (cmd_arm),
      .o_stop      (cmd_stop),
      .o_force     (cmd_force),
      .o_pre_depth (pre_depth),
      .o_limits    (limits),
      .o_trig_cfg  (trig_cfg),
      .o_post_cfg  (post_cfg),
      .o_irq       (irq)
  );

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

  // Bench drives of the capture-side inputs, just after each rising edge,
  // like the master's. Reset is a plain variable, low from time zero.
  clocking cb_s @(posedge clk);
    default output #0;
    output cap_state;
    output capturing;
    output triggered;
    output held;
    output trig_index;
    output evt_trig;
    output evt_done;
    output stat_valid;
    output stat_viol;
    output seq_armed;
  endclocking

  longint unsigned watchdog_clocks;
  initial watchdog_clocks = 0;
  always @(posedge clk) begin
    watchdog_clocks <= watchdog_clocks + 1;
    if (watchdog_clocks > WATCHDOG_CLOCKS) $fatal(1, "watchdog: %0d clocks", WATCHDOG_CLOCKS);
  end

  // ---------------------------------------------------------------- checks
  int unsigned checks;
  int unsigned errors;

  function automatic void fail(string what);
    errors++;
    $error("clock %0d: %s", wb.clk_count, what);
  endfunction

  function automatic void check_value(string what, logic [31:0] actual, logic [31:0] expected);
    checks++;
    if (actual !== expected)
      fail($sformatf("%s: expected 0x%08h, got 0x%08h", what, expected, actual));
  endfunction

  // ---------------------------------------------------------------- register map from the spec
  typedef enum int {
    ACC_RO,
    ACC_RW,
    ACC_W1,
    ACC_W1C
  } access_e;

  typedef struct {
    logic [11:0] addr;
    string name;
    access_e access;
    logic guarded;  // write refused while capturing or in the ARM pulse clock
    logic [31:0] field;  // implemented bits
    logic [31:0] reset_value;
  } reg_desc_t;

  reg_desc_t reg_map[$];

  function automatic logic [31:0] config0_value();
    return {8'(TS_W), 8'(ADDR_W), 8'(DATA_W), 8'(DEPTH)};
  endfunction

  function automatic logic [31:0] config1_value();
    return {8'd0, 8'(REC_FIFO_DEPTH), 8'(WCNT_W), 8'(TCNT_W)};
  endfunction

  function automatic void add_reg(logic [11:0] addr, string name, access_e access, logic guarded,
                                  logic [31:0] field, logic [31:0] reset_value);
    reg_map.push_back('{addr, name, access, guarded, field, reset_value});
  endfunction

  function automatic void build_reg_map();
    reg_map.delete();
    add_reg(REG_ID, "ID", ACC_RO, 0, '1, ID_SPEC);
    add_reg(REG_CONFIG0, "CONFIG0", ACC_RO, 0, '1, config0_value());
    add_reg(REG_CONFIG1, "CONFIG1", ACC_RO, 0, '1, config1_value());
    add_reg(REG_CTRL, "CTRL", ACC_W1, 0, 32'h7, 0);
    add_reg(REG_STATUS, "STATUS", ACC_RO, 0, STATUS_FIELD, 0);
    add_reg(REG_IRQ_STATUS, "IRQ_STATUS", ACC_W1C, 0, IRQ_FIELD, 0);
    add_reg(REG_IRQ_ENABLE, "IRQ_ENABLE", ACC_RW, 0, IRQ_FIELD, 0);
    add_reg(REG_TRIG_CTRL, "TRIG_CTRL", ACC_RW, 1, TRIG_CTRL_FIELD, TRIG_CTRL_RST);
    add_reg(REG_TRIG_ADDR_VAL, "TRIG_ADDR_VAL", ACC_RW, 1, ADDR_FIELD, 0);
    add_reg(REG_TRIG_ADDR_MASK, "TRIG_ADDR_MASK", ACC_RW, 1, ADDR_FIELD, 0);
    add_reg(REG_TRIG_DATA_VAL, "TRIG_DATA_VAL", ACC_RW, 1, DATA_FIELD, 0);
    add_reg(REG_TRIG_DATA_MASK, "TRIG_DATA_MASK", ACC_RW, 1, DATA_FIELD, 0);
    add_reg(REG_TRIG_VIOL_MASK, "TRIG_VIOL_MASK", ACC_RW, 1, VIOL_FIELD, VIOL_MASK_RST);
    add_reg(REG_PRE_DEPTH, "PRE_DEPTH", ACC_RW, 1, PTR_FIELD, 0);
    add_reg(REG_POST_COUNT, "POST_COUNT", ACC_RW, 1, POST_COUNT_FIELD, 0);
    add_reg(REG_LIMIT_AS, "LIMIT_AS", ACC_RW, 1, TCNT_FIELD, LIMIT_AS_RST);
    add_reg(REG_LIMIT_CS, "LIMIT_CS", ACC_RW, 1, TCNT_FIELD, LIMIT_CS_RST);
    add_reg(REG_LIMIT_ST, "LIMIT_ST", ACC_RW, 1, TCNT_FIELD, LIMIT_ST_RST);
    add_reg(REG_LIMIT_HOLD, "LIMIT_HOLD", ACC_RW, 1, TCNT_FIELD, LIMIT_HOLD_RST);
    add_reg(REG_LIMIT_TIMEOUT, "LIMIT_TIMEOUT", ACC_RW, 1, WCNT_FIELD, LIMIT_TO_RST);
    add_reg(REG_STAT_CYCLES, "STAT_CYCLES", ACC_RO, 0, '1, 0);
    add_reg(REG_STAT_VIOL_CYCLES, "STAT_VIOL_CYCLES", ACC_RO, 0, '1, 0);
    add_reg(REG_STAT_VIOL_OR, "STAT_VIOL_OR", ACC_RO, 0, VIOL_FIELD, 0);
    add_reg(REG_SEQ_CTRL, "SEQ_CTRL", ACC_RW, 1, SEQ_CTRL_FIELD, 0);
    add_reg(REG_TRIGA_CTRL, "TRIGA_CTRL", ACC_RW, 1, TRIGA_CTRL_FIELD, TRIGA_CTRL_RESET);
    add_reg(REG_TRIGA_ADDR_VAL, "TRIGA_ADDR_VAL", ACC_RW, 1, ADDR_FIELD, 0);
    add_reg(REG_TRIGA_ADDR_MASK, "TRIGA_ADDR_MASK", ACC_RW, 1, ADDR_FIELD, 0);
    add_reg(REG_TRIGA_DATA_VAL, "TRIGA_DATA_VAL", ACC_RW, 1, DATA_FIELD, 0);
    add_reg(REG_TRIGA_DATA_MASK, "TRIGA_DATA_MASK", ACC_RW, 1, DATA_FIELD, 0);
    add_reg(REG_TRIGA_VIOL_MASK, "TRIGA_VIOL_MASK", ACC_RW, 1, VIOL_FIELD, VIOL_MASK_RST);
  endfunction

  function automatic int find_reg(logic [11:0] addr);
    foreach (reg_map[idx]) if (reg_map[idx].addr == {addr[11:2], 2'b00}) return idx;
    return -1;
  endfunction

  function automatic logic is_window(logic [11:0] addr);
    return addr >= WINDOW_BASE;
  endfunction

  // Window word w of a record, per the readout layout.
  function automatic logic [31:0] window_word(rec_t rec, int unsigned word);
    case (word)
      0: return rec.data;
      1: return {rec.mark, 4'd0, rec.kind, 4'd0, rec.be, rec.addr};
      2: return {8'd0, rec.delta};
      default: return {23'd0, rec.viol};
    endcase
  endfunction

  function automatic logic [31:0] byte_mask(logic [3:0] sel);
    return {{8{sel[3]}}, {8{sel[2]}}, {8{sel[1]}}, {8{sel[0]}}};
  endfunction

  // ---------------------------------------------------------------- model
  // Register contents, by map index; RO entries are computed on read.
  logic [31:0] m_reg[$];
  logic [31:0] m_stat_cycles;
  logic [31:0] m_stat_viol_cycles;
  logic [31:0] m_stat_viol_or;
  // Slave: the registered response and the request it answers.
  logic m_resp_ack;
  logic m_resp_err;
  logic [31:0] m_resp_rdata;
  logic [31:0] m_resp_cmp;  // bits of the read data with a defined value
  logic m_req_we;
  logic [11:0] m_req_addr;
  logic [3:0] m_req_sel;
  logic [31:0] m_req_dat;
  // Command pulses and the interrupt flop, as they show in the current clock.
  logic m_arm;
  logic m_stop;
  logic m_force;
  logic m_irq;
  logic model_known;

  // Observed command pulses and interrupt, by clock.
  typedef struct {
    longint unsigned clock;
    int which;  // CTRL_ARM, CTRL_STOP or CTRL_FORCE
  } pulse_seen_t;
  pulse_seen_t pulse_log[$];

  int unsigned cov_ack;
  int unsigned cov_err;
  int unsigned cov_abandon;
  int unsigned cov_pulses;
  int unsigned cov_irq;
  int unsigned cov_set_wins;
  int unsigned cov_window_ack;
  int unsigned cov_arm_lock;

  function automatic logic [31:0] model_reg(logic [11:0] addr);
    int idx;
    idx = find_reg(addr);
    return m_reg[idx];
  endfunction

  function automatic void model_reset();
    m_reg.delete();
    foreach (reg_map[idx]) m_reg.push_back(reg_map[idx].reset_value);
    m_stat_cycles = 0;
    m_stat_viol_cycles = 0;
    m_stat_viol_or = 0;
    m_resp_ack = 1'b0;
    m_resp_err = 1'b0;
    m_arm = 1'b0;
    m_stop = 1'b0;
    m_force = 1'b0;
    m_irq = 1'b0;
  endfunction

  // ERR cases of the Wishbone slave section, decided in the request clock.
  function automatic logic model_err(logic we, logic [11:0] addr);
    int idx;
    int unsigned index;
    if (is_window(addr)) begin
      index = (addr - WINDOW_BASE) >> 4;
      return we || capturing || index >= held;
    end
    idx = find_reg(addr);
    if (idx < 0) return 1'b1;
    if (we && reg_map[idx].access == ACC_RO) return 1'b1;
    // A guarded write decided in the ARM pulse clock would commit in the first
    // capturing clock; m_arm is that pulse as the model predicts it.
    if (we && reg_map[idx].guarded && (capturing || m_arm)) return 1'b1;
    return 1'b0;
  endfunction

  // Read data of an ACKed read in the request clock, and which bits are defined.
  function automatic void model_read(logic [11:0] addr, output logic [31:0] value,
                                     output logic [31:0] defined);
    int idx;
    int unsigned index;
    defined = '1;
    if (is_window(addr)) begin
      index = (addr - WINDOW_BASE) >> 4;
      value = window_word(rec_mem[index], addr[3:2]);
      return;
    end
    idx = find_reg(addr);
    case (reg_map[idx].addr)
      REG_CTRL: value = '0;
      REG_STATUS: begin
        value = {7'd0, seq_armed, 8'(trig_index), 8'(held), 4'd0, triggered, cap_state};
        // The trigger index is only defined with TRIGGERED.
        if (!triggered) defined = 32'hFF00_FFFF;
      end
      REG_STAT_CYCLES: value = m_stat_cycles;
      REG_STAT_VIOL_CYCLES: value = m_stat_viol_cycles;
      REG_STAT_VIOL_OR: value = m_stat_viol_or;
      default: value = m_reg[idx];
    endcase
  endfunction

  function automatic trig_cfg_t model_trig_cfg();
    trig_cfg_t tcfg;
    logic [31:0] tctrl;
    tcfg = '0;
    tctrl = model_reg(REG_TRIG_CTRL);
    tcfg.src_cycle = tctrl[TRIG_SRC_CYCLE];
    tcfg.src_viol = tctrl[TRIG_SRC_VIOL];
    tcfg.src_trip = tctrl[TRIG_SRC_TRIP];
    tcfg.count = tctrl[TRIG_COUNT_LSB+:8];
    tcfg.match.kind_rd = tctrl[TRIG_KIND_RD];
    tcfg.match.kind_wr = tctrl[TRIG_KIND_WR];
    tcfg.match.aval = ADDR_W_MAX'(model_reg(REG_TRIG_ADDR_VAL));
    tcfg.match.amask = ADDR_W_MAX'(model_reg(REG_TRIG_ADDR_MASK));
    tcfg.match.dval = DATA_W_MAX'(model_reg(REG_TRIG_DATA_VAL));
    tcfg.match.dmask = DATA_W_MAX'(model_reg(REG_TRIG_DATA_MASK));
    tcfg.match.vmask = viol_t'(model_reg(REG_TRIG_VIOL_MASK));
    tctrl = model_reg(REG_SEQ_CTRL);
    tcfg.seq_en = tctrl[SEQ_EN_BIT];
    tcfg.window = tctrl[SEQ_WINDOW_LSB+:16];
    tctrl = model_reg(REG_TRIGA_CTRL);
    tcfg.stage_a.src_cycle = tctrl[TRIG_SRC_CYCLE];
    tcfg.stage_a.src_viol = tctrl[TRIG_SRC_VIOL];
    tcfg.stage_a.src_trip = tctrl[TRIG_SRC_TRIP];
    tcfg.stage_a.match.kind_rd = tctrl[TRIG_KIND_RD];
    tcfg.stage_a.match.kind_wr = tctrl[TRIG_KIND_WR];
    tcfg.stage_a.match.aval = ADDR_W_MAX'(model_reg(REG_TRIGA_ADDR_VAL));
    tcfg.stage_a.match.amask = ADDR_W_MAX'(model_reg(REG_TRIGA_ADDR_MASK));
    tcfg.stage_a.match.dval = DATA_W_MAX'(model_reg(REG_TRIGA_DATA_VAL));
    tcfg.stage_a.match.dmask = DATA_W_MAX'(model_reg(REG_TRIGA_DATA_MASK));
    tcfg.stage_a.match.vmask = viol_t'(model_reg(REG_TRIGA_VIOL_MASK));
    return tcfg;
  endfunction

  function automatic post_cfg_t model_post_cfg();
    post_cfg_t pcfg;
    logic [31:0] value;
    value = model_reg(REG_POST_COUNT);
    pcfg.en = value[POST_EN_BIT];
    pcfg.count = value[POST_COUNT_LSB+:8];
    return pcfg;
  endfunction

  function automatic limits_t model_limits();
    limits_t lim;
    lim.l_as   = CNT_W_MAX'(model_reg(REG_LIMIT_AS));
    lim.l_cs   = CNT_W_MAX'(model_reg(REG_LIMIT_CS));
    lim.l_st   = CNT_W_MAX'(model_reg(REG_LIMIT_ST));
    lim.l_hold = CNT_W_MAX'(model_reg(REG_LIMIT_HOLD));
    lim.l_to   = CNT_W_MAX'(model_reg(REG_LIMIT_TIMEOUT));
    return lim;
  endfunction

  function automatic void model_compare();
    logic vis_ack;
    logic vis_err;
    trig_cfg_t exp_cfg;
    limits_t exp_lim;
    vis_ack = m_resp_ack && wb.cyc && wb.stb;
    vis_err = m_resp_err && wb.cyc && wb.stb;
    checks += 8;
    if (wb.ack !== vis_ack || wb.err !== vis_err) begin
      fail($sformatf(
           "ACK %0b ERR %0b, expected ACK %0b ERR %0b (%s 0x%03h)",
           wb.ack,
           wb.err,
           vis_ack,
           vis_err,
           m_req_we ? "write" : "read",
           m_req_addr
           ));
    end
    if (vis_ack && !m_req_we && ((wb.dat_r ^ m_resp_rdata) & m_resp_cmp) != '0) begin
      fail($sformatf(
           "read 0x%03h: data 0x%08h, expected 0x%08h (defined bits 0x%08h)",
           m_req_addr,
           wb.dat_r,
           m_resp_rdata,
           m_resp_cmp
           ));
    end
    if (vis_err && !m_req_we && wb.dat_r !== '0) begin
      fail($sformatf("read 0x%03h with ERR: data 0x%08h, expected 0", m_req_addr, wb.dat_r));
    end
    if (cmd_arm !== m_arm || cmd_stop !== m_stop || cmd_force !== m_force) begin
      fail($sformatf(
           "pulses arm/stop/force %0b%0b%0b, expected %0b%0b%0b",
           cmd_arm,
           cmd_stop,
           cmd_force,
           m_arm,
           m_stop,
           m_force
           ));
    end
    if (irq !== m_irq) fail($sformatf("o_irq %0b, expected %0b", irq, m_irq));
    exp_cfg = model_trig_cfg();
    if (trig_cfg !== exp_cfg) begin
      fail($sformatf("o_trig_cfg 0x%h, expected 0x%h", trig_cfg, exp_cfg));
    end
    exp_lim = model_limits();
    if (limits !== exp_lim) fail($sformatf("o_limits 0x%h, expected 0x%h", limits, exp_lim));
    checks++;
    if (post_cfg !== model_post_cfg()) begin
      fail($sformatf("o_post_cfg 0x%h, expected 0x%h", post_cfg, model_post_cfg()));
    end
    if (32'(pre_depth) !== model_reg(REG_PRE_DEPTH)) begin
      fail($sformatf("o_pre_depth %0d, expected %0d", pre_depth, model_reg(REG_PRE_DEPTH)));
    end
  endfunction

  // One clock of the model: the state of the next clock from this one.
  function automatic void model_step();
    logic vis_resp;
    logic request;
    logic write_now;
    logic [1:0] w1c;
    logic [1:0] irq_set;
    logic [31:0] old_value;
    logic [31:0] wmask;
    logic arm_nxt;
    logic stop_nxt;
    logic force_nxt;
    logic irq_nxt;
    int idx;
    if (!rst_n) begin
      model_reset();
      model_known = 1'b1;
      return;
    end
    vis_resp = (m_resp_ack || m_resp_err) && wb.cyc && wb.stb;
    request = wb.cyc && wb.stb && !vis_resp;
    write_now = m_resp_ack && wb.cyc && wb.stb && m_req_we;
    w1c = '0;
    arm_nxt = 1'b0;
    stop_nxt = 1'b0;
    force_nxt = 1'b0;
    irq_nxt = |(model_reg(REG_IRQ_STATUS) & model_reg(REG_IRQ_ENABLE));
    if (m_resp_ack && wb.cyc && wb.stb) cov_ack++;
    if (m_resp_err && wb.cyc && wb.stb) cov_err++;
    if ((m_resp_ack || m_resp_err) && !(wb.cyc && wb.stb)) cov_abandon++;

    // The response to a request of this clock shows in the next one; its
    // read data is the state of this clock, before this clock's updates. A
    // request and a write never share a clock (the write is in a response
    // clock), so the request registers can be taken over here.
    m_resp_ack = 1'b0;
    m_resp_err = 1'b0;
    if (request) begin
      m_req_we = wb.we;
      m_req_addr = {wb.adr, 2'b00};
      m_req_sel = wb.sel;
      m_req_dat = wb.dat_w;
      m_resp_err = model_err(wb.we, m_req_addr);
      m_resp_ack = !m_resp_err;
      idx = find_reg(m_req_addr);
      // Counted only with capturing low, where the ARM pulse alone refuses it.
      if (idx >= 0 && wb.we && m_arm && !capturing) begin
        if (reg_map[idx].guarded) cov_arm_lock++;
      end
      m_resp_rdata = '0;
      m_resp_cmp   = '1;
      if (m_resp_ack && !wb.we) begin
        model_read(m_req_addr, m_resp_rdata, m_resp_cmp);
        if (is_window(m_req_addr)) cov_window_ack++;
      end
    end

    // The write of the request registered in clock c acts at the end of c+1.
    if (write_now) begin
      idx   = find_reg(m_req_addr);
      wmask = byte_mask(m_req_sel);
      case (reg_map[idx].access)
        ACC_RW: begin
          old_value  = m_reg[idx];
          m_reg[idx] = ((old_value & ~wmask) | (m_req_dat & wmask)) & reg_map[idx].field;
        end
        ACC_W1C: w1c = m_req_dat[1:0] & {2{m_req_sel[0]}};
        ACC_W1: begin
          if (m_req_sel[0]) begin
            if (m_req_dat[CTRL_ARM]) arm_nxt = 1'b1;
            else if (m_req_dat[CTRL_STOP]) stop_nxt = 1'b1;
            else if (m_req_dat[CTRL_FORCE]) force_nxt = 1'b1;
          end
        end
        default: ;
      endcase
    end
    // IRQ_STATUS: a set wins over a clear in the same clock.
    irq_set = {evt_done, evt_trig};
    if ((irq_set & w1c) != '0) cov_set_wins++;
    idx = find_reg(REG_IRQ_STATUS);
    m_reg[idx] = 32'((m_reg[idx][1:0] & ~w1c) | irq_set);
    // Statistics: ARM in this clock clears them and wins.
    if (m_arm) begin
      m_stat_cycles = 0;
      m_stat_viol_cycles = 0;
      m_stat_viol_or = 0;
    end else if (stat_valid) begin
      if (m_stat_cycles != STAT_MAX) m_stat_cycles++;
      if (stat_viol != '0 && m_stat_viol_cycles != STAT_MAX) m_stat_viol_cycles++;
      m_stat_viol_or = m_stat_viol_or | 32'(stat_viol);
    end
    if (m_arm || m_stop || m_force) cov_pulses++;
    if (m_irq) cov_irq++;
    m_arm   = arm_nxt;
    m_stop  = stop_nxt;
    m_force = force_nxt;
    m_irq   = irq_nxt;

  endfunction

  // The model reads every input in the middle of the clock, where the bench
  // and the master hold them stable (both drive just after the rising edge).
  always @(negedge clk) begin
    if (model_known) model_compare();
    model_step();
    if (cmd_arm === 1'b1) pulse_log.push_back('{wb.clk_count, CTRL_ARM});
    if (cmd_stop === 1'b1) pulse_log.push_back('{wb.clk_count, CTRL_STOP});
    if (cmd_force === 1'b1) pulse_log.push_back('{wb.clk_count, CTRL_FORCE});
  end

  // o_irq by clock, for the interrupt timing checks.
  logic irq_by_clock[longint unsigned];
  always @(negedge clk) irq_by_clock[wb.clk_count] = irq;

  // ---------------------------------------------------------------- bus driver
  // All transfers go through this one process, so the master's tasks are
  // expanded once; callers hand over a request and wait for its end.
  typedef struct {
    logic abort;
    logic write;
    logic [11:0] addr;
    logic [31:0] data;
    logic [3:0] sel;
    logic keep;  // wb_xfer: keep STB; wb_abort: drop CYC too
  } bus_req_t;

  bus_req_t bus_req;
  logic bus_go;
  logic [31:0] bus_rdata;
  logic bus_flag;  // ERR, or for an abandon any response seen
  event bus_done;

  initial bus_go = 1'b0;
  always begin
    wait (bus_go);
    if (bus_req.abort) begin
      wb.wb_abort(bus_req.write, bus_req.addr, bus_req.data, bus_req.sel, bus_req.keep, bus_flag);
    end else begin
      wb.wb_xfer(bus_req.write, bus_req.addr, bus_req.data, bus_req.sel, bus_req.keep, bus_rdata,
                 bus_flag);
    end
    bus_go = 1'b0;
    ->bus_done;
  end

  task automatic bus_run(bus_req_t req, output logic [31:0] rdata, output logic flag);
    bus_req = req;
    bus_go  = 1'b1;
    @(bus_done);
    rdata = bus_rdata;
    flag  = bus_flag;
  endtask

  task automatic bus_xfer(input logic write, input logic [11:0] addr, input logic [31:0] data,
                          input logic [3:0] sel, input logic keep, output logic [31:0] rdata,
                          output logic resp_err);
    bus_run('{1'b0, write, addr, data, sel, keep}, rdata, resp_err);
  endtask

  task automatic bus_write(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] sel,
                           output logic resp_err);
    logic [31:0] unused_rdata;
    bus_run('{1'b0, 1'b1, addr, data, sel, 1'b0}, unused_rdata, resp_err);
  endtask

  task automatic bus_read(input logic [11:0] addr, output logic [31:0] data, output logic resp_err);
    bus_run('{1'b0, 1'b0, addr, 32'd0, 4'hF, 1'b0}, data, resp_err);
  endtask

  task automatic bus_abort(input logic write, input logic [11:0] addr, input logic [31:0] data,
                           input logic [3:0] sel, input logic drop_cyc, output logic resp_seen);
    logic [31:0] unused_rdata;
    bus_run('{1'b1, write, addr, data, sel, drop_cyc}, unused_rdata, resp_seen);
  endtask

  // ---------------------------------------------------------------- bench tasks
  // Every bench task starts and ends just after a rising edge.
  task automatic clocks(int unsigned count);
    /*verilator unroll_disable*/
    repeat (count) @(wb.cb_m);
  endtask

  task automatic set_idle_inputs();
    cb_s.cap_state  <= cap_state_e'(STATE_IDLE);
    cb_s.capturing  <= 1'b0;
    cb_s.triggered  <= 1'b0;
    cb_s.held       <= '0;
    cb_s.trig_index <= '0;
    cb_s.evt_trig   <= 1'b0;
    cb_s.evt_done   <= 1'b0;
    cb_s.stat_valid <= 1'b0;
    cb_s.stat_viol  <= '0;
    cb_s.seq_armed  <= 1'b0;
  endtask

  task automatic set_capturing(logic on);
    cb_s.capturing <= on;
    cb_s.cap_state <= cap_state_e'(on ? STATE_PRE : STATE_IDLE);
  endtask

  task automatic do_reset(int unsigned count);
    rst_n <= 1'b0;
    clocks(count);
    rst_n <= 1'b1;
    clocks(1);
  endtask

  // Reads and writes with the response checked against a value from the spec.
  task automatic read_expect(string what, logic [11:0] addr, logic [31:0] expected,
                             logic [31:0] defined, logic err_expected);
    logic [31:0] data;
    logic resp_err;
    bus_read(addr, data, resp_err);
    checks++;
    if (resp_err !== err_expected) begin
      fail($sformatf("%s: read 0x%03h: ERR %0b, expected %0b", what, addr, resp_err, err_expected));
    end else if (!err_expected && ((data ^ expected) & defined) != '0) begin
      fail($sformatf("%s: read 0x%03h: 0x%08h, expected 0x%08h", what, addr, data, expected));
    end else if (err_expected && data !== '0) begin
      fail($sformatf("%s: read 0x%03h with ERR: data 0x%08h", what, addr, data));
    end
  endtask

  task automatic write_expect(string what, logic [11:0] addr, logic [31:0] data, logic [3:0] sel,
                              logic err_expected);
    logic resp_err;
    bus_write(addr, data, sel, resp_err);
    checks++;
    if (resp_err !== err_expected) begin
      fail($sformatf("%s: write 0x%03h: ERR %0b, expected %0b", what, addr, resp_err, err_expected
           ));
    end
  endtask

  function automatic rec_t random_record();
    rec_t rec;
    rec = '0;
    rec.kind = rec_kind_e'($urandom_range(0, 5));
    rec.mark = $urandom_range(0, 1);
    rec.be = LANES_MAX'($urandom() & LANE_FIELD);
    rec.addr = ADDR_W_MAX'($urandom() & ADDR_FIELD);
    rec.data = DATA_W_MAX'($urandom() & DATA_FIELD);
    rec.viol = viol_t'($urandom());
    rec.delta = TS_W_MAX'($urandom() & TS_FIELD);
    return rec;
  endfunction

  // Records that differ in every word where the widths allow it, so that a
  // wrong index shows in the data.
  function automatic void fill_records();
    /*verilator unroll_disable*/
    for (int slot = 0; slot < DEPTH; slot++) begin
      rec_mem[slot] = random_record();
      rec_mem[slot].delta = TS_W_MAX'((slot * 37 + 5) & TS_FIELD);
      rec_mem[slot].data = DATA_W_MAX'((($urandom() << 8) | slot) & DATA_FIELD);
    end
  endfunction

  function automatic logic [31:0] expected_reset(int idx);
    case (reg_map[idx].addr)
      REG_STATUS: return {7'd0, seq_armed, 8'(trig_index), 8'(held), 4'd0, triggered, cap_state};
      default: return reg_map[idx].reset_value;
    endcase
  endfunction

  // ---------------------------------------------------------------- directed: reset, access, SEL
  task automatic test_reset_access();
    logic [31:0] value;
    logic [31:0] field;
    logic [ 3:0] sel;
    // Reset values, through the bus and at the configuration outputs.
    foreach (reg_map[idx]) begin
      read_expect({"reset value ", reg_map[idx].name}, reg_map[idx].addr, expected_reset(idx), '1,
                  1'b0);
    end
    checks++;
    if (trig_cfg.src_cycle !== 1'b0 || trig_cfg.src_viol !== 1'b0 || trig_cfg.src_trip !== 1'b0 ||
        trig_cfg.count !== 8'd1 || trig_cfg.match.kind_rd !== 1'b1 ||
        trig_cfg.match.kind_wr !== 1'b1 || trig_cfg.match.vmask !== 9'h1FF ||
        trig_cfg.match.aval !== '0 || trig_cfg.match.amask !== '0 || trig_cfg.match.dval !== '0 ||
        trig_cfg.match.dmask !== '0) begin
      fail($sformatf("o_trig_cfg after reset: 0x%h", trig_cfg));
    end
    checks++;
    if (trig_cfg.seq_en !== 1'b0 || trig_cfg.window !== 16'd0 ||
        trig_cfg.stage_a.src_cycle !== 1'b0 || trig_cfg.stage_a.src_viol !== 1'b0 ||
        trig_cfg.stage_a.src_trip !== 1'b0 || trig_cfg.stage_a.match.kind_rd !== 1'b1 ||
        trig_cfg.stage_a.match.kind_wr !== 1'b1 || trig_cfg.stage_a.match.vmask !== 9'h1FF ||
        trig_cfg.stage_a.match.aval !== '0 || trig_cfg.stage_a.match.amask !== '0 ||
        trig_cfg.stage_a.match.dval !== '0 || trig_cfg.stage_a.match.dmask !== '0 ||
        post_cfg.en !== 1'b0 || post_cfg.count !== 8'd0) begin
      fail($sformatf("sequence and post-count outputs after reset: 0x%h / 0x%h", trig_cfg, post_cfg
           ));
    end
    checks++;
    if (limits.l_as !== 12'd1 || limits.l_cs !== 12'd1 || limits.l_st !== 12'd3 ||
        limits.l_hold !== 12'd1 || limits.l_to !== 12'd64 || pre_depth !== '0) begin
      fail($sformatf("o_limits 0x%h / o_pre_depth %0d after reset", limits, pre_depth));
    end
    check_value("o_irq after reset", 32'(irq), 0);

    // Access types: RW keeps exactly its field, RO refuses writes, W1 and W1C read 0.
    foreach (reg_map[idx]) begin
      field = reg_map[idx].field;
      case (reg_map[idx].access)
        ACC_RW: begin
          write_expect({"all ones ", reg_map[idx].name}, reg_map[idx].addr, '1, 4'hF, 1'b0);
          read_expect({"all ones ", reg_map[idx].name}, reg_map[idx].addr, field, '1, 1'b0);
          write_expect({"zero ", reg_map[idx].name}, reg_map[idx].addr, '0, 4'hF, 1'b0);
          read_expect({"zero ", reg_map[idx].name}, reg_map[idx].addr, '0, '1, 1'b0);
          value = $urandom();
          write_expect({"random ", reg_map[idx].name}, reg_map[idx].addr, value, 4'hF, 1'b0);
          read_expect({"random ", reg_map[idx].name}, reg_map[idx].addr, value & field, '1, 1'b0);
          // SEL on every byte: only the selected byte changes.
          /*verilator unroll_disable*/
          for (int lane = 0; lane < 4; lane++) begin
            sel = 4'(1 << lane);
            write_expect({"SEL clear ", reg_map[idx].name}, reg_map[idx].addr, '1, 4'hF, 1'b0);
            write_expect({"SEL byte ", reg_map[idx].name}, reg_map[idx].addr, '0, sel, 1'b0);
            read_expect({"SEL byte ", reg_map[idx].name}, reg_map[idx].addr, field & ~byte_mask(sel
                        ), '1, 1'b0);
            write_expect({"SEL zero ", reg_map[idx].name}, reg_map[idx].addr, '0, 4'hF, 1'b0);
            write_expect({"SEL byte set ", reg_map[idx].name}, reg_map[idx].addr, '1, sel, 1'b0);
            read_expect({"SEL byte set ", reg_map[idx].name}, reg_map[idx].addr, field & byte_mask(
                        sel), '1, 1'b0);
          end
          write_expect({"SEL none ", reg_map[idx].name}, reg_map[idx].addr, '1, 4'h0, 1'b0);
          read_expect({"SEL none ", reg_map[idx].name}, reg_map[idx].addr, field & byte_mask(
                      4'(1 << 3)), '1, 1'b0);
          write_expect({"restore ", reg_map[idx].name}, reg_map[idx].addr, reg_map[idx].reset_value,
                       4'hF, 1'b0);
        end
        ACC_RO: begin
          write_expect({"RO write ", reg_map[idx].name}, reg_map[idx].addr, '1, 4'hF, 1'b1);
          write_expect({"RO write, no SEL ", reg_map[idx].name}, reg_map[idx].addr, '1, 4'h0, 1'b1);
          read_expect({"RO after write ", reg_map[idx].name}, reg_map[idx].addr, expected_reset(idx
                      ), '1, 1'b0);
        end
        default: begin
          // W1 and W1C: a write is accepted and the register reads 0 afterwards.
          write_expect({"write ", reg_map[idx].name}, reg_map[idx].addr, '0, 4'hF, 1'b0);
          read_expect({"reads 0 ", reg_map[idx].name}, reg_map[idx].addr, '0, '1, 1'b0);
        end
      endcase
    end

    // Reset returns written registers to their reset values.
    foreach (reg_map[idx]) begin
      if (reg_map[idx].access == ACC_RW) begin
        write_expect({"before reset ", reg_map[idx].name}, reg_map[idx].addr,
                     ~reg_map[idx].reset_value, 4'hF, 1'b0);
      end
    end
    do_reset(2);
    foreach (reg_map[idx]) begin
      read_expect({"after second reset ", reg_map[idx].name}, reg_map[idx].addr, expected_reset(idx
                  ), '1, 1'b0);
    end
  endtask

  // ---------------------------------------------------------------- directed: ERR map
  task automatic test_err_map();
    logic [11:0] addr;
    logic [11:0] gaps [$];
    gaps.push_back(12'h00C);
    /*verilator unroll_disable*/
    for (int word = 12'h054; word <= 12'h05C; word += 4) gaps.push_back(12'(word));
    gaps.push_back(12'h06C);
    /*verilator unroll_disable*/
    for (int word = 12'h08C; word <= 12'h0FC; word += 4) gaps.push_back(12'(word));
    // 0x100-0x7FF: both ends, every 64th byte and some random words.
    /*verilator unroll_disable*/
    for (int word = 12'h100; word <= 12'h7FC; word += 12'h40) gaps.push_back(12'(word));
    gaps.push_back(12'h104);
    gaps.push_back(12'h7F8);
    gaps.push_back(12'h7FC);
    /*verilator unroll_disable*/
    repeat (16) gaps.push_back(12'($urandom_range(12'h100 >> 2, 12'h7FC >> 2) << 2));
    foreach (gaps[gap]) begin
      read_expect("unmapped read", gaps[gap], '0, '1, 1'b1);
      write_expect("unmapped write", gaps[gap], '1, 4'hF, 1'b1);
    end
    // Read-only registers refuse writes.
    foreach (reg_map[idx]) begin
      if (reg_map[idx].access == ACC_RO) begin
        write_expect({"RO write ", reg_map[idx].name}, reg_map[idx].addr, 32'hA5A5_5A5A, 4'hF,
                     1'b1);
      end
    end
    // Window writes, at held and below it, capturing or not.
    cb_s.held <= (PTR_W + 1)'(DEPTH);
    clocks(1);
    write_expect("window write below held", WINDOW_BASE, '0, 4'hF, 1'b1);
    write_expect("window write last word", 12'hFFC, '0, 4'hF, 1'b1);
    set_capturing(1'b1);
    clocks(1);
    write_expect("window write while capturing", WINDOW_BASE + 12'h10, '0, 4'hF, 1'b1);
    read_expect("window read while capturing", WINDOW_BASE, '0, '1, 1'b1);
    read_expect("window read while capturing, word 3", WINDOW_BASE + 12'hC, '0, '1, 1'b1);
    // Guarded registers refuse writes while capturing and keep their value.
    foreach (reg_map[idx]) begin
      if (reg_map[idx].guarded) begin
        write_expect({"guarded while capturing ", reg_map[idx].name}, reg_map[idx].addr,
                     ~reg_map[idx].reset_value, 4'hF, 1'b1);
        read_expect({"guarded value kept ", reg_map[idx].name}, reg_map[idx].addr,
                    reg_map[idx].reset_value, '1, 1'b0);
      end else if (reg_map[idx].access == ACC_RW) begin
        write_expect({"not guarded while capturing ", reg_map[idx].name}, reg_map[idx].addr, '1,
                     4'hF, 1'b0);
        read_expect({"not guarded value ", reg_map[idx].name}, reg_map[idx].addr,
                    reg_map[idx].field, '1, 1'b0);
      end
    end
    write_expect("CTRL while capturing", REG_CTRL, 32'(1 << CTRL_STOP), 4'hF, 1'b0);
    write_expect("IRQ_STATUS while capturing", REG_IRQ_STATUS, '1, 4'hF, 1'b0);
    // The same guarded writes are accepted once capture has ended.
    set_capturing(1'b0);
    cb_s.cap_state <= cap_state_e'(STATE_STOPPED);
    clocks(1);
    foreach (reg_map[idx]) begin
      if (reg_map[idx].guarded) begin
        write_expect({"guarded after capture ", reg_map[idx].name}, reg_map[idx].addr,
                     ~reg_map[idx].reset_value, 4'hF, 1'b0);
        read_expect({"guarded after capture ", reg_map[idx].name}, reg_map[idx].addr,
                    ~reg_map[idx].reset_value & reg_map[idx].field, '1, 1'b0);
      end
    end
  endtask

  // ---------------------------------------------------------------- directed: window
  task automatic test_window();
    int unsigned held_values[$];
    int unsigned beyond[$];
    logic [11:0] addr;
    fill_records();
    held_values = '{0, 1, 2, DEPTH / 2, DEPTH - 1, DEPTH};
    foreach (held_values[pick]) begin
      cb_s.held <= (PTR_W + 1)'(held_values[pick]);
      cb_s.triggered <= 1'b1;
      cb_s.trig_index <= PTR_W'(held_values[pick] / 2);
      cb_s.cap_state <= cap_state_e'(STATE_DONE);
      clocks(1);
      read_expect("STATUS with records held", REG_STATUS, {
                  8'd0, 8'(held_values[pick] / 2), 8'(held_values[pick]), 4'd0, 1'b1, STATE_DONE},
                  '1, 1'b0);
      /*verilator unroll_disable*/
      for (int index = 0; index < held_values[pick]; index++) begin
        /*verilator unroll_disable*/
        for (int word = 0; word < WINDOW_WORDS; word++) begin
          addr = 12'(WINDOW_BASE + 16 * index + 4 * word);
          read_expect($sformatf(
                      "window record %0d word %0d, held %0d", index, word, held_values[pick]), addr,
                      window_word(rec_mem[index], word), '1, 1'b0);
        end
      end
      // At and beyond held: ERR, for every word.
      beyond = '{held_values[pick], held_values[pick] + 1, DEPTH - 1, DEPTH, WINDOW_SLOTS - 1};
      foreach (beyond[pos]) begin
        if (beyond[pos] >= held_values[pick] && beyond[pos] < WINDOW_SLOTS) begin
          /*verilator unroll_disable*/
          for (int word = 0; word < WINDOW_WORDS; word++) begin
            addr = 12'(WINDOW_BASE + 16 * beyond[pos] + 4 * word);
            read_expect($sformatf(
                        "window record %0d at or beyond held %0d", beyond[pos], held_values[pick]),
                        addr, '0, '1, 1'b1);
          end
        end
      end
    end
    // Every slot of the window above DEPTH is beyond any held count.
    /*verilator unroll_disable*/
    for (int index = DEPTH; index < WINDOW_SLOTS; index++) begin
      read_expect("window slot above DEPTH", 12'(WINDOW_BASE + 16 * index), '0, '1, 1'b1);
    end
  endtask

  // ---------------------------------------------------------------- directed: CTRL pulses
  task automatic test_ctrl();
    logic resp_err;
    int expected_which;
    logic [31:0] value;
    /*verilator unroll_disable*/
    for (int pass = 0; pass < 3; pass++) begin
      /*verilator unroll_disable*/
      for (int bits = 0; bits < 8; bits++) begin
        // Pass 1 adds random upper bits; pass 2 writes with SEL byte 0 off.
        value = (pass == 1) ? (($urandom() & ~32'h7) | 32'(bits)) : 32'(bits);
        pulse_log.delete();
        bus_write(REG_CTRL, value, (pass == 2) ? 4'hE : 4'hF, resp_err);
        clocks(3);
        expected_which = -1;
        if (pass != 2) begin
          if (bits[CTRL_ARM]) expected_which = CTRL_ARM;
          else if (bits[CTRL_STOP]) expected_which = CTRL_STOP;
          else if (bits[CTRL_FORCE]) expected_which = CTRL_FORCE;
        end
        checks++;
        if (resp_err !== 1'b0) fail($sformatf("CTRL write 0x%08h: ERR", value));
        if (expected_which < 0) begin
          if (pulse_log.size() != 0) begin
            fail($sformatf(
                 "CTRL 0x%08h sel %0h: %0d pulse(s), expected none",
                 value,
                 (pass == 2) ? 4'hE : 4'hF,
                 pulse_log.size()
                 ));
          end
        end else if (pulse_log.size() != 1 || pulse_log[0].which != expected_which ||
                     pulse_log[0].clock != wb.last_resp_clk + 1 ||
                     pulse_log[0].clock != wb.last_req_clk + 2) begin
          fail($sformatf(
               "CTRL 0x%08h: %0d pulse(s), first %0d at clock %0d; expected %0d at %0d",
               value,
               pulse_log.size(),
               pulse_log.size() ? pulse_log[0].which : -1,
               pulse_log.size() ? pulse_log[0].clock : 0,
               expected_which,
               wb.last_resp_clk + 1
               ));
        end
      end
    end
    // Pulses also while capturing: the registers do not filter them.
    set_capturing(1'b1);
    clocks(1);
    pulse_log.delete();
    bus_write(REG_CTRL, 32'(1 << CTRL_FORCE), 4'hF, resp_err);
    clocks(2);
    checks++;
    if (pulse_log.size() != 1 || pulse_log[0].which != CTRL_FORCE) begin
      fail("FORCE_TRIGGER while capturing: no single FORCE pulse");
    end
    set_capturing(1'b0);
    clocks(1);
    read_expect("CTRL reads 0", REG_CTRL, '0, '1, 1'b0);
  endtask

  // ---------------------------------------------------------------- directed: interrupt
  task automatic check_irq_at(string what, longint unsigned clock, logic expected);
    checks++;
    if (!irq_by_clock.exists(clock))
      fail($sformatf("%s: no o_irq sample at clock %0d", what, clock));
    else if (irq_by_clock[clock] !== expected) begin
      fail($sformatf(
           "%s: o_irq %0b at clock %0d, expected %0b", what, irq_by_clock[clock], clock, expected));
    end
  endtask

  task automatic test_irq();
    longint unsigned event_clock;
    longint unsigned ack_clock;
    logic resp_err;
    // Set by the events, read back, no interrupt while disabled.
    event_clock = wb.cb_m.clk_count + 1;
    cb_s.evt_trig <= 1'b1;
    clocks(1);
    cb_s.evt_trig <= 1'b0;
    clocks(3);
    check_irq_at("disabled", event_clock + 2, 1'b0);
    read_expect("TRIGGERED set", REG_IRQ_STATUS, 32'h1, '1, 1'b0);
    cb_s.evt_done <= 1'b1;
    clocks(1);
    cb_s.evt_done <= 1'b0;
    clocks(1);
    read_expect("DONE set", REG_IRQ_STATUS, 32'h3, '1, 1'b0);
    // Enabling DONE raises o_irq two clocks after the ACK clock: the enable
    // changes at the end of the ACK clock and the flop follows one clock later.
    write_expect("enable DONE", REG_IRQ_ENABLE, 32'h2, 4'hF, 1'b0);
    ack_clock = wb.last_resp_clk;
    clocks(3);
    check_irq_at("enable DONE: ACK clock +1", ack_clock + 1, 1'b0);
    check_irq_at("enable DONE: ACK clock +2", ack_clock + 2, 1'b1);
    // W1C of TRIGGERED only leaves DONE and o_irq.
    write_expect("clear TRIGGERED", REG_IRQ_STATUS, 32'h1, 4'hF, 1'b0);
    read_expect("TRIGGERED cleared", REG_IRQ_STATUS, 32'h2, '1, 1'b0);
    check_irq_at("DONE still pending", wb.cb_m.clk_count, 1'b1);
    // Writing 0 and writing with SEL byte 0 off clear nothing.
    write_expect("W1C zero", REG_IRQ_STATUS, 32'h0, 4'hF, 1'b0);
    write_expect("W1C without SEL", REG_IRQ_STATUS, 32'h3, 4'hE, 1'b0);
    read_expect("W1C no effect", REG_IRQ_STATUS, 32'h2, '1, 1'b0);
    // Clearing DONE drops o_irq two clocks after the ACK clock.
    write_expect("clear DONE", REG_IRQ_STATUS, 32'h2, 4'hF, 1'b0);
    ack_clock = wb.last_resp_clk;
    clocks(3);
    check_irq_at("clear DONE: ACK clock +1", ack_clock + 1, 1'b1);
    check_irq_at("clear DONE: ACK clock +2", ack_clock + 2, 1'b0);
    read_expect("all cleared", REG_IRQ_STATUS, 32'h0, '1, 1'b0);
    // With TRIGGERED enabled: the event in clock t shows in o_irq in t+2.
    write_expect("enable both", REG_IRQ_ENABLE, 32'h3, 4'hF, 1'b0);
    clocks(2);
    event_clock = wb.cb_m.clk_count + 1;
    cb_s.evt_trig <= 1'b1;
    clocks(1);
    cb_s.evt_trig <= 1'b0;
    clocks(3);
    check_irq_at("event: clock +1", event_clock + 1, 1'b0);
    check_irq_at("event: clock +2", event_clock + 2, 1'b1);
    // Disabling drops o_irq with the same latency as a clear.
    write_expect("disable", REG_IRQ_ENABLE, 32'h0, 4'hF, 1'b0);
    ack_clock = wb.last_resp_clk;
    clocks(3);
    check_irq_at("disable: ACK clock +1", ack_clock + 1, 1'b1);
    check_irq_at("disable: ACK clock +2", ack_clock + 2, 1'b0);
    write_expect("enable again", REG_IRQ_ENABLE, 32'h1, 4'hF, 1'b0);
    // Set wins: the event lands in the ACK clock of the clear.
    fork
      bus_write(REG_IRQ_STATUS, 32'h1, 4'hF, resp_err);
      begin
        clocks(1);
        cb_s.evt_trig <= 1'b1;
        clocks(1);
        cb_s.evt_trig <= 1'b0;
      end
    join
    checks++;
    if (wb.last_resp_clk != wb.last_req_clk + 1) fail("set-wins case: response clock");
    read_expect("set wins over W1C", REG_IRQ_STATUS, 32'h1, '1, 1'b0);
    clocks(2);
    check_irq_at("set wins: o_irq stays", wb.cb_m.clk_count, 1'b1);
    // An event one clock after the ACK clock sets the bit again after the clear.
    fork
      bus_write(REG_IRQ_STATUS, 32'h1, 4'hF, resp_err);
      begin
        clocks(2);
        cb_s.evt_done <= 1'b1;
        clocks(1);
        cb_s.evt_done <= 1'b0;
      end
    join
    read_expect("clear then set", REG_IRQ_STATUS, 32'h2, '1, 1'b0);
    // Both events at once, both cleared at once.
    cb_s.evt_trig <= 1'b1;
    cb_s.evt_done <= 1'b1;
    clocks(1);
    cb_s.evt_trig <= 1'b0;
    cb_s.evt_done <= 1'b0;
    clocks(1);
    read_expect("both set", REG_IRQ_STATUS, 32'h3, '1, 1'b0);
    write_expect("clear both", REG_IRQ_STATUS, '1, 4'hF, 1'b0);
    read_expect("both cleared", REG_IRQ_STATUS, 32'h0, '1, 1'b0);
  endtask

  // ---------------------------------------------------------------- directed: statistics
  task automatic send_stat(viol_t viol);
    cb_s.stat_valid <= 1'b1;
    cb_s.stat_viol  <= viol;
    clocks(1);
    cb_s.stat_valid <= 1'b0;
    cb_s.stat_viol  <= '0;
  endtask

  task automatic test_stats();
    int unsigned count_all;
    int unsigned count_viol;
    logic [31:0] viol_or;
    viol_t viol;
    logic resp_err;
    set_capturing(1'b1);
    clocks(1);
    count_all = 0;
    count_viol = 0;
    viol_or = 0;
    /*verilator unroll_disable*/
    for (int rec_i = 0; rec_i < 200; rec_i++) begin
      viol = ($urandom_range(0, 2) == 0) ? viol_t'(1 << $urandom_range(0, VIOL_W - 1)) : '0;
      send_stat(viol);
      count_all++;
      if (viol != '0) count_viol++;
      viol_or |= 32'(viol);
      if ($urandom_range(0, 1) == 0) clocks($urandom_range(1, 3));
    end
    read_expect("STAT_CYCLES", REG_STAT_CYCLES, count_all, '1, 1'b0);
    read_expect("STAT_VIOL_CYCLES", REG_STAT_VIOL_CYCLES, count_viol, '1, 1'b0);
    read_expect("STAT_VIOL_OR", REG_STAT_VIOL_OR, viol_or, '1, 1'b0);
    // ARM clears them; a record in the ARM pulse clock is not counted.
    fork
      bus_write(REG_CTRL, 32'(1 << CTRL_ARM), 4'hF, resp_err);
      begin
        clocks(2);
        send_stat(viol_t'(9'h100));
      end
    join
    clocks(2);
    read_expect("STAT_CYCLES after ARM", REG_STAT_CYCLES, 0, '1, 1'b0);
    read_expect("STAT_VIOL_CYCLES after ARM", REG_STAT_VIOL_CYCLES, 0, '1, 1'b0);
    read_expect("STAT_VIOL_OR after ARM", REG_STAT_VIOL_OR, 0, '1, 1'b0);
    // A record in the clock right after ARM counts.
    fork
      bus_write(REG_CTRL, 32'(1 << CTRL_ARM), 4'hF, resp_err);
      begin
        clocks(3);
        send_stat(viol_t'(9'h003));
      end
    join
    clocks(1);
    read_expect("STAT_CYCLES, record after ARM", REG_STAT_CYCLES, 1, '1, 1'b0);
    read_expect("STAT_VIOL_CYCLES, record after ARM", REG_STAT_VIOL_CYCLES, 1, '1, 1'b0);
    read_expect("STAT_VIOL_OR, record after ARM", REG_STAT_VIOL_OR, 3, '1, 1'b0);
    // Records with no violation count only in STAT_CYCLES.
    /*verilator unroll_disable*/
    repeat (5) send_stat('0);
    read_expect("STAT_CYCLES, clean records", REG_STAT_CYCLES, 6, '1, 1'b0);
    read_expect("STAT_VIOL_CYCLES, clean records", REG_STAT_VIOL_CYCLES, 1, '1, 1'b0);
    // STOP and FORCE do not clear.
    write_expect("STOP", REG_CTRL, 32'(1 << CTRL_STOP), 4'hF, 1'b0);
    write_expect("FORCE", REG_CTRL, 32'(1 << CTRL_FORCE), 4'hF, 1'b0);
    read_expect("STAT_CYCLES after STOP/FORCE", REG_STAT_CYCLES, 6, '1, 1'b0);
    // Reset clears them.
    do_reset(1);
    read_expect("STAT_CYCLES after reset", REG_STAT_CYCLES, 0, '1, 1'b0);
    set_capturing(1'b0);
    clocks(1);
  endtask

  // ---------------------------------------------------------------- directed: long statistics
  // 2^17 violating and then 1000 clean records back to back, so that both
  // counters carry through their bits 9 to 17 (the other tests count a few
  // hundred records); ARM then clears them from there.
  task automatic test_stats_long();
    localparam int unsigned N_VIOL = 1 << 17;
    localparam int unsigned N_CLEAN = 1000;
    logic [31:0] viol_or;
    viol_t viol;
    set_capturing(1'b1);
    clocks(1);
    viol_or = 0;
    /*verilator unroll_disable*/
    for (int rec_i = 0; rec_i < N_VIOL; rec_i++) begin
      viol = viol_t'(1 << $urandom_range(0, VIOL_W - 1));
      send_stat(viol);
      viol_or |= 32'(viol);
    end
    /*verilator unroll_disable*/
    for (int rec_i = 0; rec_i < N_CLEAN; rec_i++) send_stat('0);
    read_expect("STAT_CYCLES, long run", REG_STAT_CYCLES, N_VIOL + N_CLEAN, '1, 1'b0);
    read_expect("STAT_VIOL_CYCLES, long run", REG_STAT_VIOL_CYCLES, N_VIOL, '1, 1'b0);
    read_expect("STAT_VIOL_OR, long run", REG_STAT_VIOL_OR, viol_or, '1, 1'b0);
    write_expect("ARM after the long run", REG_CTRL, 32'(1 << CTRL_ARM), 4'hF, 1'b0);
    clocks(2);
    read_expect("STAT_CYCLES, ARM after the long run", REG_STAT_CYCLES, 0, '1, 1'b0);
    read_expect("STAT_VIOL_CYCLES, ARM after the long run", REG_STAT_VIOL_CYCLES, 0, '1, 1'b0);
    read_expect("STAT_VIOL_OR, ARM after the long run", REG_STAT_VIOL_OR, 0, '1, 1'b0);
    set_capturing(1'b0);
    clocks(1);
  endtask

  // ---------------------------------------------------------------- directed: CONFIG
  task automatic test_config();
    read_expect("CONFIG0", REG_CONFIG0, {8'(TS_W), 8'(ADDR_W), 8'(DATA_W), 8'(DEPTH)}, '1, 1'b0);
    read_expect("CONFIG1", REG_CONFIG1, {8'd0, 8'd4, 8'(WCNT_W), 8'(TCNT_W)}, '1, 1'b0);
    read_expect("ID", REG_ID, ID_SPEC, '1, 1'b0);
  endtask

  // ---------------------------------------------------------------- directed: abandon, held STB
  task automatic test_abort_b2b();
    logic seen;
    logic resp_err;
    logic [31:0] data;
    longint unsigned resp_clocks[$];
    // A write abandoned before the response has no effect, with CYC dropped or kept.
    /*verilator unroll_disable*/
    for (int keep_cyc = 0; keep_cyc < 2; keep_cyc++) begin
      bus_abort(1'b1, REG_TRIG_ADDR_VAL, '1, 4'hF, keep_cyc == 0, seen);
      check_value("abandoned write: response seen", 32'(seen), 0);
      read_expect("abandoned write: no effect", REG_TRIG_ADDR_VAL, '0, '1, 1'b0);
      pulse_log.delete();
      bus_abort(1'b1, REG_CTRL, 32'(1 << CTRL_ARM), 4'hF, keep_cyc == 0, seen);
      clocks(2);
      check_value("abandoned CTRL write: response seen", 32'(seen), 0);
      check_value("abandoned CTRL write: pulses", pulse_log.size(), 0);
      bus_abort(1'b0, REG_ID, '0, 4'hF, keep_cyc == 0, seen);
      check_value("abandoned read: response seen", 32'(seen), 0);
      bus_abort(1'b0, 12'h00C, '0, 4'hF, keep_cyc == 0, seen);
      check_value("abandoned ERR read: response seen", 32'(seen), 0);
      bus_abort(1'b1, REG_IRQ_ENABLE, '1, 4'hF, keep_cyc == 0, seen);
      read_expect("abandoned IRQ_ENABLE write", REG_IRQ_ENABLE, '0, '1, 1'b0);
    end
    // Held STB: one response per request, every other clock, each seeing the
    // effect of the write before it.
    resp_clocks.delete();
    bus_xfer(1'b1, REG_TRIG_ADDR_VAL, 32'h5, 4'hF, 1'b1, data, resp_err);
    resp_clocks.push_back(wb.last_resp_clk);
    check_value("held STB: write ERR", 32'(resp_err), 0);
    bus_xfer(1'b0, REG_TRIG_ADDR_VAL, '0, 4'hF, 1'b1, data, resp_err);
    resp_clocks.push_back(wb.last_resp_clk);
    check_value("held STB: read after write", data, 32'h5 & ADDR_FIELD);
    bus_xfer(1'b1, REG_LIMIT_AS, 32'h2, 4'hF, 1'b1, data, resp_err);
    resp_clocks.push_back(wb.last_resp_clk);
    bus_xfer(1'b0, 12'h00C, '0, 4'hF, 1'b1, data, resp_err);
    resp_clocks.push_back(wb.last_resp_clk);
    check_value("held STB: ERR in a run", 32'(resp_err), 1);
    bus_xfer(1'b0, REG_LIMIT_AS, '0, 4'hF, 1'b1, data, resp_err);
    resp_clocks.push_back(wb.last_resp_clk);
    check_value("held STB: read after ERR", data, 32'h2);
    check_value("held STB: ERR cleared", 32'(resp_err), 0);
    pulse_log.delete();
    bus_xfer(1'b1, REG_CTRL, 32'(1 << CTRL_STOP), 4'hF, 1'b1, data, resp_err);
    resp_clocks.push_back(wb.last_resp_clk);
    bus_xfer(1'b0, REG_ID, '0, 4'hF, 1'b0, data, resp_err);
    resp_clocks.push_back(wb.last_resp_clk);
    check_value("held STB: ID", data, ID_SPEC);
    /*verilator unroll_disable*/
    for (int pos = 1; pos < resp_clocks.size(); pos++) begin
      check_value($sformatf("held STB: response %0d two clocks after the one before", pos),
                  32'(resp_clocks[pos] - resp_clocks[pos-1]), 2);
    end
    checks++;
    if (pulse_log.size() != 1 || pulse_log[0].which != CTRL_STOP ||
        pulse_log[0].clock != resp_clocks[5] + 1) begin
      fail("held STB: STOP pulse not in the clock after its ACK clock");
    end
    // A new request right after an abandoned one is answered normally.
    bus_abort(1'b1, REG_LIMIT_CS, 32'h7, 4'hF, 1'b1, seen);
    write_expect("after abandon", REG_LIMIT_CS, 32'h6, 4'hF, 1'b0);
    read_expect("after abandon", REG_LIMIT_CS, 32'h6 & TCNT_FIELD, '1, 1'b0);
  endtask

  // ---------------------------------------------------------------- directed: guard timing
  // The guard is decided in the request clock: a write requested before
  // capture starts is ACKed and acts at the end of its ACK clock; one
  // requested while capturing is refused even if capture ends before the
  // response.
  task automatic test_guard_timing();
    logic resp_err;
    fork
      bus_write(REG_TRIG_ADDR_VAL, 32'h3, 4'hF, resp_err);
      begin
        clocks(1);
        set_capturing(1'b1);
      end
    join
    check_value("guard: request before capture, ERR", 32'(resp_err), 0);
    clocks(1);
    check_value("guard: request before capture, o_trig_cfg", 32'(trig_cfg.match.aval),
                32'h3 & ADDR_FIELD);
    fork
      bus_write(REG_TRIG_ADDR_VAL, 32'h0, 4'hF, resp_err);
      begin
        clocks(1);
        set_capturing(1'b0);
      end
    join
    check_value("guard: request while capturing, ERR", 32'(resp_err), 1);
    read_expect("guard: request while capturing, value kept", REG_TRIG_ADDR_VAL, 32'h3 & ADDR_FIELD,
                '1, 1'b0);
  endtask

  // ---------------------------------------------------------------- directed: ARM pulse lock
  // A guarded write decided in the ARM pulse clock (the clock after the ACK
  // clock of a CTRL write whose first command bit is ARM) would commit in the
  // first capturing clock, so it is refused with capturing still low. With STB
  // held the next request is decided in exactly that clock; without, it is
  // decided one clock later and accepted. STOP and FORCE_TRIGGER do not lock.
  logic [31:0] lock_expected[$];

  // The command that a CTRL write starts, from the CTRL row of the register table.
  function automatic int ctrl_command(logic [31:0] value, logic [3:0] sel);
    if (!sel[0]) return -1;
    if (value[CTRL_ARM]) return CTRL_ARM;
    if (value[CTRL_STOP]) return CTRL_STOP;
    if (value[CTRL_FORCE]) return CTRL_FORCE;
    return -1;
  endfunction

  task automatic arm_lock_case(string what, logic [31:0] ctrl_value, logic [3:0] ctrl_sel,
                               logic back_to_back, int reg_idx);
    logic [31:0] rdata;
    logic resp_err;
    logic err_expected;
    logic [31:0] new_value;
    longint unsigned ack_clock;
    int command;
    string timing;
    string label;
    timing = back_to_back ? "held STB" : "one clock later";
    label = $sformatf("%s, %s, %s", what, reg_map[reg_idx].name, timing);
    command = ctrl_command(ctrl_value, ctrl_sel);
    err_expected = back_to_back && command == CTRL_ARM;
    new_value = ~lock_expected[reg_idx] & reg_map[reg_idx].field;
    pulse_log.delete();
    bus_xfer(1'b1, REG_CTRL, ctrl_value, ctrl_sel, back_to_back, rdata, resp_err);
    ack_clock = wb.last_resp_clk;
    check_value({label, ": CTRL write ERR"}, 32'(resp_err), 0);
    bus_xfer(1'b1, reg_map[reg_idx].addr, new_value, 4'hF, 1'b0, rdata, resp_err);
    // The write is decided in the pulse clock (ACK clock + 1) or the one after.
    check_value({label, ": request clock after the CTRL ACK clock"},
                32'(wb.last_req_clk - ack_clock), back_to_back ? 1 : 2);
    check_value({label, ": guarded write ERR"}, 32'(resp_err), 32'(err_expected));
    // The command pulse, if any, is in the clock after the CTRL ACK clock.
    checks++;
    if (command < 0) begin
      if (pulse_log.size() != 0)
        fail($sformatf("%s: %0d pulse(s), expected none", label, pulse_log.size()));
    end else if (pulse_log.size() != 1 || pulse_log[0].which != command ||
                 pulse_log[0].clock != ack_clock + 1) begin
      fail($sformatf(
           "%s: %0d pulse(s), first %0d at clock %0d; expected %0d at %0d",
           label,
           pulse_log.size(),
           pulse_log.size() ? pulse_log[0].which : -1,
           pulse_log.size() ? pulse_log[0].clock : 0,
           command,
           ack_clock + 1
           ));
    end
    if (!err_expected) lock_expected[reg_idx] = new_value;
    read_expect({label, ": value"}, reg_map[reg_idx].addr, lock_expected[reg_idx], '1, 1'b0);
  endtask

  typedef struct {
    string name;
    logic [31:0] value;
    logic [3:0] sel;
  } ctrl_write_t;

  task automatic test_arm_lock();
    ctrl_write_t ctrl_writes[$];
    logic [31:0] rdata;
    logic [31:0] value;
    logic resp_err;
    int reg_idx;
    lock_expected.delete();
    foreach (reg_map[idx]) lock_expected.push_back(reg_map[idx].reset_value);
    ctrl_writes.push_back('{"ARM", 32'(1 << CTRL_ARM), 4'hF});
    ctrl_writes.push_back('{"ARM with STOP and FORCE", 32'h7, 4'hF});
    value = ($urandom() & ~32'h7) | 32'(1 << CTRL_ARM);
    ctrl_writes.push_back('{"ARM with upper bits", value, 4'hF});
    ctrl_writes.push_back('{"ARM without SEL byte 0", 32'(1 << CTRL_ARM), 4'hE});
    ctrl_writes.push_back('{"STOP", 32'(1 << CTRL_STOP), 4'hF});
    ctrl_writes.push_back('{"STOP with FORCE", 32'(1 << CTRL_STOP | 1 << CTRL_FORCE), 4'hF});
    ctrl_writes.push_back('{"FORCE_TRIGGER", 32'(1 << CTRL_FORCE), 4'hF});
    ctrl_writes.push_back('{"no command", 32'h0, 4'hF});
    // Capturing stays low throughout: only the ARM pulse can refuse a write.
    set_idle_inputs();
    clocks(1);
    foreach (ctrl_writes[pick]) begin
      foreach (reg_map[idx]) begin
        if (reg_map[idx].guarded) begin
          arm_lock_case(ctrl_writes[pick].name, ctrl_writes[pick].value, ctrl_writes[pick].sel,
                        1'b1, idx);
          arm_lock_case(ctrl_writes[pick].name, ctrl_writes[pick].value, ctrl_writes[pick].sel,
                        1'b0, idx);
        end
      end
    end
    // In the ARM pulse clock reads and unguarded writes are answered as usual,
    // and the lock lasts that one clock only.
    reg_idx = find_reg(REG_LIMIT_ST);
    bus_xfer(1'b1, REG_CTRL, 32'(1 << CTRL_ARM), 4'hF, 1'b1, rdata, resp_err);
    bus_xfer(1'b0, REG_LIMIT_ST, '0, 4'hF, 1'b1, rdata, resp_err);
    check_value("read in the ARM pulse clock: ERR", 32'(resp_err), 0);
    check_value("read in the ARM pulse clock: data", rdata, lock_expected[reg_idx]);
    value = ~lock_expected[reg_idx] & reg_map[reg_idx].field;
    bus_xfer(1'b1, REG_LIMIT_ST, value, 4'hF, 1'b0, rdata, resp_err);
    check_value("write two clocks after the ARM pulse clock: ERR", 32'(resp_err), 0);
    lock_expected[reg_idx] = value;
    read_expect("write two clocks after the ARM pulse clock", REG_LIMIT_ST, value, '1, 1'b0);
    bus_xfer(1'b1, REG_CTRL, 32'(1 << CTRL_ARM), 4'hF, 1'b1, rdata, resp_err);
    bus_xfer(1'b1, REG_IRQ_ENABLE, IRQ_FIELD, 4'hF, 1'b0, rdata, resp_err);
    check_value("IRQ_ENABLE write in the ARM pulse clock: ERR", 32'(resp_err), 0);
    read_expect("IRQ_ENABLE write in the ARM pulse clock", REG_IRQ_ENABLE, IRQ_FIELD, '1, 1'b0);
    write_expect("IRQ_ENABLE off", REG_IRQ_ENABLE, '0, 4'hF, 1'b0);
    // A refused write in the pulse clock followed, STB still held, by the same
    // write: the second is decided two clocks after the pulse and acts.
    value = ~lock_expected[reg_idx] & reg_map[reg_idx].field;
    bus_xfer(1'b1, REG_CTRL, 32'(1 << CTRL_ARM), 4'hF, 1'b1, rdata, resp_err);
    bus_xfer(1'b1, REG_LIMIT_ST, value, 4'hF, 1'b1, rdata, resp_err);
    check_value("repeated write: first ERR", 32'(resp_err), 1);
    bus_xfer(1'b1, REG_LIMIT_ST, value, 4'hF, 1'b0, rdata, resp_err);
    check_value("repeated write: second ERR", 32'(resp_err), 0);
    lock_expected[reg_idx] = value;
    read_expect("repeated write", REG_LIMIT_ST, value, '1, 1'b0);
  endtask

  // ---------------------------------------------------------------- directed: release-2 registers
  // POST_COUNT, SEQ_CTRL and TRIGA_*: reset values, read-back within the
  // field, SEL, the lock while capturing and in the ARM pulse clock, their
  // decode into o_trig_cfg and o_post_cfg; STATUS.SEQ_ARMED, ID and the map
  // around them.
  function automatic logic is_new_reg(logic [11:0] addr);
    return addr == REG_POST_COUNT || (addr >= REG_SEQ_CTRL && addr <= REG_TRIGA_VIOL_MASK);
  endfunction

  task automatic test_new_regs();
    logic [31:0] field;
    logic [31:0] value;
    logic [3:0] sel;
    int unsigned new_regs;
    // ID and reset values.
    read_expect("ID, release 2.0", REG_ID, ID_SPEC, '1, 1'b0);
    new_regs = 0;
    foreach (reg_map[idx]) begin
      if (!is_new_reg(reg_map[idx].addr)) continue;
      new_regs++;
      read_expect({"reset value ", reg_map[idx].name}, reg_map[idx].addr, reg_map[idx].reset_value,
                  '1, 1'b0);
    end
    check_value("release-2 registers in the map", new_regs, 8);
    read_expect("POST_COUNT reset", REG_POST_COUNT, 32'h0, '1, 1'b0);
    read_expect("SEQ_CTRL reset", REG_SEQ_CTRL, 32'h0, '1, 1'b0);
    read_expect("TRIGA_CTRL reset", REG_TRIGA_CTRL, 32'h0000_0030, '1, 1'b0);
    read_expect("TRIGA_VIOL_MASK reset", REG_TRIGA_VIOL_MASK, 32'h0000_01FF, '1, 1'b0);
    // Read-back: all ones reads the field (upper bits 0), then random, then SEL.
    foreach (reg_map[idx]) begin
      if (!is_new_reg(reg_map[idx].addr)) continue;
      field = reg_map[idx].field;
      write_expect({"all ones ", reg_map[idx].name}, reg_map[idx].addr, '1, 4'hF, 1'b0);
      read_expect({"all ones ", reg_map[idx].name}, reg_map[idx].addr, field, '1, 1'b0);
      value = $urandom();
      write_expect({"random ", reg_map[idx].name}, reg_map[idx].addr, value, 4'hF, 1'b0);
      read_expect({"random ", reg_map[idx].name}, reg_map[idx].addr, value & field, '1, 1'b0);
      /*verilator unroll_disable*/
      for (int sel_code = 0; sel_code < 16; sel_code++) begin
        sel = 4'(sel_code);
        write_expect({"SEL base ", reg_map[idx].name}, reg_map[idx].addr, value, 4'hF, 1'b0);
        write_expect({"SEL write ", reg_map[idx].name}, reg_map[idx].addr, ~value, sel, 1'b0);
        read_expect($sformatf("SEL %0h %s", sel, reg_map[idx].name), reg_map[idx].addr,
                    ((value & ~byte_mask(sel)) | (~value & byte_mask(sel))) & field, '1, 1'b0);
      end
      write_expect({"restore ", reg_map[idx].name}, reg_map[idx].addr, reg_map[idx].reset_value,
                   4'hF, 1'b0);
    end
    // Decode into o_trig_cfg and o_post_cfg, from values known here.
    write_expect("SEQ_CTRL", REG_SEQ_CTRL, 32'hABCD_0001, 4'hF, 1'b0);
    write_expect("TRIGA_CTRL", REG_TRIGA_CTRL, 32'h0000_0015, 4'hF, 1'b0);
    write_expect("TRIGA_ADDR_VAL", REG_TRIGA_ADDR_VAL, 32'hFFFF_FFFF, 4'hF, 1'b0);
    write_expect("TRIGA_ADDR_MASK", REG_TRIGA_ADDR_MASK, 32'h0000_0001, 4'hF, 1'b0);
    write_expect("TRIGA_DATA_VAL", REG_TRIGA_DATA_VAL, 32'h1234_5678, 4'hF, 1'b0);
    write_expect("TRIGA_DATA_MASK", REG_TRIGA_DATA_MASK, 32'hFF00_00FF, 4'hF, 1'b0);
    write_expect("TRIGA_VIOL_MASK", REG_TRIGA_VIOL_MASK, 32'h0000_0102, 4'hF, 1'b0);
    write_expect("POST_COUNT", REG_POST_COUNT, 32'hFFFF_7F01, 4'hF, 1'b0);
    clocks(1);
    checks++;
    if (trig_cfg.seq_en !== 1'b1 || trig_cfg.window !== 16'hABCD ||
        trig_cfg.stage_a.src_cycle !== 1'b1 || trig_cfg.stage_a.src_viol !== 1'b0 ||
        trig_cfg.stage_a.src_trip !== 1'b1 || trig_cfg.stage_a.match.kind_rd !== 1'b1 ||
        trig_cfg.stage_a.match.kind_wr !== 1'b0 ||
        trig_cfg.stage_a.match.aval !== ADDR_W_MAX'(ADDR_FIELD) ||
        trig_cfg.stage_a.match.amask !== ADDR_W_MAX'(1) ||
        trig_cfg.stage_a.match.dval !== DATA_W_MAX'(32'h1234_5678 & DATA_FIELD) ||
        trig_cfg.stage_a.match.dmask !== DATA_W_MAX'(32'hFF00_00FF & DATA_FIELD) ||
        trig_cfg.stage_a.match.vmask !== 9'h102) begin
      fail($sformatf("o_trig_cfg after the stage-A and SEQ_CTRL writes: 0x%h", trig_cfg));
    end
    check_value("o_post_cfg.en", 32'(post_cfg.en), 1);
    check_value("o_post_cfg.count", 32'(post_cfg.count), 32'h7F);
    // The release-1 fields are untouched by them.
    checks++;
    if (trig_cfg.src_cycle !== 1'b0 || trig_cfg.count !== 8'd1 || trig_cfg.match.vmask !== 9'h1FF)
      fail($sformatf("o_trig_cfg release-1 fields changed: 0x%h", trig_cfg));
    write_expect("SEQ_EN off, WINDOW kept", REG_SEQ_CTRL, 32'h0000_0000, 4'h1, 1'b0);
    clocks(1);
    check_value("o_trig_cfg.seq_en off", 32'(trig_cfg.seq_en), 0);
    check_value("o_trig_cfg.window kept", 32'(trig_cfg.window), 32'hABCD);
    write_expect("POST_COUNT ENABLE off", REG_POST_COUNT, 32'h0000_7F00, 4'hF, 1'b0);
    clocks(1);
    check_value("o_post_cfg.en off", 32'(post_cfg.en), 0);
    check_value("o_post_cfg.count kept", 32'(post_cfg.count), 32'h7F);

    // Locked while capturing: ERR and no effect.
    set_capturing(1'b1);
    clocks(1);
    foreach (reg_map[idx]) begin
      if (!is_new_reg(reg_map[idx].addr)) continue;
      value = model_reg(reg_map[idx].addr);
      write_expect({"locked while capturing ", reg_map[idx].name}, reg_map[idx].addr, ~value, 4'hF,
                   1'b1);
      read_expect({"locked value kept ", reg_map[idx].name}, reg_map[idx].addr, value, '1, 1'b0);
    end
    cb_s.cap_state <= cap_state_e'(STATE_POST);
    clocks(1);
    write_expect("locked in POST, POST_COUNT", REG_POST_COUNT, 32'h0000_0101, 4'hF, 1'b1);
    write_expect("locked in POST, SEQ_CTRL", REG_SEQ_CTRL, 32'h0001_0001, 4'hF, 1'b1);
    set_capturing(1'b0);
    cb_s.cap_state <= cap_state_e'(STATE_DONE);
    clocks(1);
    write_expect("unlocked in DONE, POST_COUNT", REG_POST_COUNT, 32'h0000_0101, 4'hF, 1'b0);
    read_expect("unlocked in DONE, POST_COUNT", REG_POST_COUNT, 32'h0000_0101, '1, 1'b0);

    // STATUS.SEQ_ARMED follows i_seq_armed, the other STATUS bits unchanged.
    /*verilator unroll_disable*/
    for (int pass = 0; pass < 4; pass++) begin
      cb_s.seq_armed <= pass[0];
      cb_s.cap_state <= cap_state_e'(pass[1] ? STATE_PRE : STATE_DONE);
      cb_s.capturing <= pass[1];
      clocks(1);
      read_expect($sformatf("STATUS.SEQ_ARMED %0d", pass[0]), REG_STATUS, {
                  7'd0, pass[0], 8'(trig_index), 8'(held), 4'd0, triggered, cap_state}, '1, 1'b0);
    end
    // A change in the request clock shows; one in the ACK clock does not.
    fork
      bus_read(REG_STATUS, value, field[0]);
      begin
        cb_s.seq_armed <= 1'b1;
        clocks(1);
        cb_s.seq_armed <= 1'b0;
      end
    join
    check_value("STATUS.SEQ_ARMED from the request clock", value[STATUS_SEQ_ARMED], 1);
    check_value("STATUS bits 31:25", value[31:25], 0);
    set_idle_inputs();
    clocks(1);

    // The map around the new registers: 0x06C and 0x08C-0x0FF answer ERR.
    read_expect("0x06C read", 12'h06C, '0, '1, 1'b1);
    write_expect("0x06C write", 12'h06C, '1, 4'hF, 1'b1);
    /*verilator unroll_disable*/
    for (int word = 12'h08C; word <= 12'h0FC; word += 4) begin
      read_expect("0x08C-0x0FF read", 12'(word), '0, '1, 1'b1);
      write_expect("0x08C-0x0FF write", 12'(word), '1, 4'hF, 1'b1);
    end
    // The lock in the ARM pulse clock, for each new register.
    lock_expected.delete();
    foreach (reg_map[idx]) lock_expected.push_back(model_reg(reg_map[idx].addr));
    foreach (reg_map[idx]) begin
      if (!is_new_reg(reg_map[idx].addr)) continue;
      arm_lock_case("ARM", 32'(1 << CTRL_ARM), 4'hF, 1'b1, idx);
      arm_lock_case("ARM", 32'(1 << CTRL_ARM), 4'hF, 1'b0, idx);
      arm_lock_case("STOP", 32'(1 << CTRL_STOP), 4'hF, 1'b1, idx);
    end
  endtask

  // ---------------------------------------------------------------- random traffic
  logic side_random;
  logic capture_next;

  // Capture-side inputs change at random while side_random is set.
  always @(wb.cb_m) begin
    if (side_random) begin
      // Capture state: PRE or POST while capturing, else IDLE, DONE or STOPPED.
      capture_next = capturing;
      if ($urandom_range(0, 40) == 0) begin
        capture_next = !capturing;
        cb_s.capturing <= capture_next;
        cb_s.cap_state <= capture_next ? cap_state_e'($urandom_range(
            1, 2
        )) : cap_state_e'($urandom_range(
            0, 1
        ) ? 3 : 4);
      end
      if ($urandom_range(0, 20) == 0) cb_s.held <= (PTR_W + 1)'($urandom_range(0, DEPTH));
      if ($urandom_range(0, 20) == 0) cb_s.triggered <= $urandom_range(0, 1);
      if ($urandom_range(0, 20) == 0) cb_s.trig_index <= PTR_W'($urandom());
      cb_s.evt_trig   <= $urandom_range(0, 30) == 0;
      cb_s.evt_done   <= $urandom_range(0, 30) == 0;
      // Cycle records leave the trigger only in a capturing clock that
      // follows a capturing clock.
      cb_s.stat_valid <= capturing && capture_next && ($urandom_range(0, 2) == 0);
      cb_s.stat_viol  <= ($urandom_range(0, 1) == 0) ? viol_t'($urandom()) : '0;
      if ($urandom_range(0, 6) == 0) cb_s.seq_armed <= !seq_armed;
    end
  end

  function automatic logic [11:0] random_addr();
    int unsigned pick;
    pick = $urandom_range(0, 99);
    if (pick < 45) return reg_map[$urandom_range(0, reg_map.size()-1)].addr;
    // Extra weight on the registers with side effects.
    if (pick < 50) return $urandom_range(0, 1) ? REG_IRQ_STATUS : REG_CTRL;
    if (pick < 60) return 12'($urandom_range(12'h054 >> 2, 12'h0FC >> 2) << 2);
    if (pick < 85) begin
      return 12'(WINDOW_BASE + 16 * $urandom_range(0, (DEPTH + 4 < WINDOW_SLOTS) ? DEPTH + 4 :
                                                   WINDOW_SLOTS - 1) + 4 * $urandom_range(0, 3));
    end
    return 12'($urandom_range(0, 12'hFFC >> 2) << 2);
  endfunction

  function automatic logic [11:0] guarded_addr();
    logic [11:0] picks[$];
    foreach (reg_map[idx]) if (reg_map[idx].guarded) picks.push_back(reg_map[idx].addr);
    return picks[$urandom_range(0, picks.size()-1)];
  endfunction

  task automatic test_random(int unsigned ops);
    logic [11:0] addr;
    logic write;
    logic [31:0] data;
    logic [3:0] sel;
    logic resp_err;
    logic seen;
    int unsigned burst;
    fill_records();
    side_random = 1'b1;
    /*verilator unroll_disable*/
    for (int unsigned op = 0; op < ops; op++) begin
      wb.idle_clocks = $urandom_range(0, 3) == 0 ? $urandom_range(1, 3) : 0;
      addr = random_addr();
      write = $urandom_range(0, 1);
      sel = ($urandom_range(0, 3) == 0) ? 4'($urandom()) : 4'hF;
      data = $urandom();
      // CTRL writes would arm all the time; keep them rarer than the rest.
      if (write && addr == REG_CTRL && $urandom_range(0, 1) != 0) write = 1'b0;
      if (write && addr == REG_CTRL && $urandom_range(0, 1) != 0)
        data = 32'(1 << $urandom_range(0, 2));
      case ($urandom_range(
          0, 19
      ))
        0: bus_abort(write, addr, data, sel, $urandom_range(0, 1), seen);
        1, 2: begin
          burst = $urandom_range(2, 5);
          /*verilator unroll_disable*/
          for (int unsigned pos = 0; pos < burst; pos++) begin
            bus_xfer(write, addr, data, sel, pos + 1 < burst, data, resp_err);
            addr  = random_addr();
            write = $urandom_range(0, 1) && addr != REG_CTRL;
            data  = $urandom();
          end
        end
        3: begin
          if ($urandom_range(0, 20) == 0) begin
            side_random = 1'b0;
            do_reset($urandom_range(1, 3));
            side_random = 1'b1;
          end
        end
        4: begin
          // A CTRL write with STB held, so that the next request, often to a
          // guarded register, is decided in the pulse clock of its command.
          data = ($urandom_range(0, 1) != 0) ? 32'(1 << $urandom_range(0, 2)) : $urandom();
          bus_xfer(1'b1, REG_CTRL, data, sel, 1'b1, data, resp_err);
          addr = ($urandom_range(0, 1) != 0) ? guarded_addr() : random_addr();
          bus_xfer($urandom_range(0, 3) != 0, addr, $urandom(), 4'hF, 1'b0, data, resp_err);
        end
        default: bus_xfer(write, addr, data, sel, 1'b0, data, resp_err);
      endcase
    end
    side_random = 1'b0;
    wb.idle_clocks = 0;
    $display(
        "random: ACK %0d ERR %0d abandoned %0d pulses %0d irq clocks %0d set-wins %0d window %0d",
        cov_ack, cov_err, cov_abandon, cov_pulses, cov_irq, cov_set_wins, cov_window_ack);
    $display("random: guarded writes in the ARM pulse clock with capturing low %0d", cov_arm_lock);
    checks++;
    if (cov_ack == 0 || cov_err == 0 || cov_abandon == 0 || cov_pulses == 0 || cov_irq == 0 ||
        cov_window_ack == 0 || cov_arm_lock == 0) begin
      fail("random: a response kind was never reached; the stimulus is too weak");
    end
  endtask

  // ---------------------------------------------------------------- main
  initial begin
    string test_name;
    int unsigned seed;
    int unsigned ops;
    int unsigned problems;
    checks = 0;
    errors = 0;
    model_known = 1'b0;
    side_random = 1'b0;
    cov_ack = 0;
    cov_err = 0;
    cov_abandon = 0;
    cov_pulses = 0;
    cov_irq = 0;
    cov_set_wins = 0;
    cov_window_ack = 0;
    cov_arm_lock = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "reset_access";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("ops=%d", ops)) ops = 3000;
    void'($urandom(seed));
    build_reg_map();
    model_reset();
    /*verilator unroll_disable*/
    for (int slot = 0; slot < DEPTH; slot++) rec_mem[slot] = '0;
    rst_n = 1'b0;
    set_idle_inputs();
    wb.wb_idle();
    clocks(3);
    rst_n <= 1'b1;
    clocks(1);
    $display("tb_regs: test %s, seed %0d, DATA_W %0d ADDR_W %0d DEPTH %0d TS_W %0d TCNT_W %0d",
             test_name, seed, DATA_W, ADDR_W, DEPTH, TS_W, TCNT_W);
    case (test_name)
      "reset_access": test_reset_access();
      "err_map": test_err_map();
      "window": test_window();
      "ctrl": test_ctrl();
      "irq": test_irq();
      "stats": test_stats();
      "stats_long": test_stats_long();
      "config": test_config();
      "abort_b2b": test_abort_b2b();
      "guard_timing": test_guard_timing();
      "arm_lock": test_arm_lock();
      "new_regs": test_new_regs();
      "random": test_random(ops);
      default: $fatal(1, "unknown +test=%s", test_name);
    endcase
    clocks(4);
    problems = u_wb_checker.report();
    checks++;
    if (problems != 0) fail($sformatf("Wishbone checker: %0d problem(s)", problems));
    $display("tb_regs: %0d checks, %0d errors", checks, errors);
    if (errors != 0 || checks == 0) begin
      $display("TEST FAILED");
      $fatal(1, "tb_regs: %0d errors, %0d checks", errors, checks);
    end
    $display("TEST PASSED: tb_regs %s %0d checks", test_name, checks);
    $finish;
  end

endmodule
