// Register file: control, status, trigger, sequencer, pre- and post-trigger
// and limit registers, statistics, the buffer window and the interrupt.
module rt_regs
  import rt_pkg::*;
#(
    parameter  int unsigned DATA_W = 16,
    parameter  int unsigned ADDR_W = 4,
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned TS_W   = 16,
    parameter  int unsigned TCNT_W = 8,
    localparam int unsigned PTR_W  = $clog2(DEPTH)
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_req_valid,
    input  logic                   i_req_we,
    input  logic       [     11:2] i_req_adr,
    output logic                   o_req_err,
    output logic       [     31:0] o_req_rdata,
    input  logic                   i_wr_valid,
    input  logic       [     11:2] i_wr_adr,
    input  logic       [      3:0] i_wr_sel,
    input  logic       [     31:0] i_wr_dat,
    input  cap_state_e             i_state,
    input  logic                   i_capturing,
    input  logic                   i_triggered,
    input  logic       [  PTR_W:0] i_held,
    input  logic       [PTR_W-1:0] i_trig_index,
    input  logic                   i_evt_trig,
    input  logic                   i_evt_done,
    input  logic                   i_seq_armed,
    output logic       [PTR_W-1:0] o_rd_index,
    input  rec_t                   i_rd_rec,
    input  logic                   i_stat_valid,
    input  viol_t                  i_stat_viol,
    output logic                   o_arm,
    output logic                   o_stop,
    output logic                   o_force,
    output logic       [PTR_W-1:0] o_pre_depth,
    output post_cfg_t              o_post_cfg,
    output limits_t                o_limits,
    output trig_cfg_t              o_trig_cfg,
    output logic                   o_irq
);

  localparam int unsigned LANES = DATA_W / 8;
  localparam int unsigned WCNT_W = (TCNT_W > WCNT_W_MIN) ? TCNT_W : WCNT_W_MIN;

  // Wishbone data bus: 32 bits in four byte lanes, each with its SEL bit.
  localparam int unsigned WB_W = 32;
  localparam int unsigned WB_LANES = 4;
  localparam int unsigned BYTE_W = 8;
  // The slave carries word addresses; the map is kept in byte offsets.
  localparam int unsigned BYTE_ADR_W = 12;
  localparam logic [1:0] WORD_ALIGN = 2'b00;

  // Field positions of CONFIG0, CONFIG1 and STATUS (one byte per field).
  localparam int unsigned CFG_FIELD_W = 8;
  localparam int unsigned STATUS_STATE_LSB = 0;
  localparam int unsigned STATUS_TRIGGERED = 3;
  localparam int unsigned STATUS_HELD_LSB = 8;
  localparam int unsigned STATUS_INDEX_LSB = 16;

  // TRIG_CTRL is stored in its low 16 bits; bits 3, 6 and 7 are not fields.
  localparam int unsigned TRIG_CTRL_W = 16;
  localparam int unsigned TRIG_COUNT_W = 8;
  localparam logic [TRIG_CTRL_W-1:0] TRIG_CTRL_FIELDS =
      TRIG_CTRL_W'((1 << TRIG_SRC_CYCLE) | (1 << TRIG_SRC_VIOL) | (1 << TRIG_SRC_TRIP) |
                   (1 << TRIG_KIND_RD) | (1 << TRIG_KIND_WR) |
                   (((1 << TRIG_COUNT_W) - 1) << TRIG_COUNT_LSB));
  // TRIGA_CTRL is stored in its low TRIGA_W bits: the sources and kinds of
  // TRIG_CTRL at the same positions, no count.
  localparam int unsigned TRIGA_W = 8;
  localparam logic [TRIGA_W-1:0] TRIGA_CTRL_FIELDS =
      TRIGA_W'((1 << TRIG_SRC_CYCLE) | (1 << TRIG_SRC_VIOL) | (1 << TRIG_SRC_TRIP) |
               (1 << TRIG_KIND_RD) | (1 << TRIG_KIND_WR));
  // SEQ_CTRL: SEQ_EN and the 16-bit window in the upper half.
  localparam int unsigned SEQ_WINDOW_W = $bits(o_trig_cfg.window);
  localparam int unsigned SEQ_CTRL_W = SEQ_WINDOW_LSB + SEQ_WINDOW_W;
  localparam logic [SEQ_CTRL_W-1:0] SEQ_CTRL_FIELDS = {
    {SEQ_WINDOW_W{1'b1}}, SEQ_WINDOW_LSB'(1 << SEQ_EN_BIT)
  };
  // POST_COUNT: ENABLE and the 8-bit count.
  localparam int unsigned POST_COUNT_W = $bits(o_post_cfg.count);
  localparam int unsigned POST_CTRL_W = POST_COUNT_LSB + POST_COUNT_W;
  localparam logic [POST_CTRL_W-1:0] POST_CTRL_FIELDS =
      POST_CTRL_W'((1 << POST_EN_BIT) | (((1 << POST_COUNT_W) - 1) << POST_COUNT_LSB));

  // Statistics counters.
  localparam int unsigned STAT_W = 32;
  localparam logic [STAT_W-1:0] STAT_MAX = '1;

  // Buffer window: byte address 0x800 + 16 * index + 4 * word.
  localparam int unsigned WIN_INDEX_LSB = 4;
  localparam int unsigned WIN_INDEX_W = 7;
  localparam int unsigned WIN_WORD_LSB = 2;
  localparam int unsigned WIN_WORD_W = 2;
  localparam int unsigned WIN_CMP_W = WIN_INDEX_W + 1;
  localparam logic [WIN_WORD_W-1:0] WORD_DATA = 2'd0;
  localparam logic [WIN_WORD_W-1:0] WORD_INFO = 2'd1;
  localparam logic [WIN_WORD_W-1:0] WORD_DELTA = 2'd2;
  localparam logic [WIN_WORD_W-1:0] WORD_VIOL = 2'd3;
  // Word 1: address [15:0], byte enables [19:16], kind [26:24], mark [31].
  localparam int unsigned INFO_ADDR_LSB = 0;
  localparam int unsigned INFO_BE_LSB = 16;
  localparam int unsigned INFO_KIND_LSB = 24;
  localparam int unsigned INFO_MARK = 31;
  localparam int unsigned KIND_W = $bits(rec_kind_e);

  // Masks of the record fields that exist at this parameter set; the struct
  // bits above them read as 0 whatever the buffer side drives.
  localparam logic [DATA_W_MAX-1:0] DATA_BITS = DATA_W_MAX'((64'd1 << DATA_W) - 64'd1);
  localparam logic [ADDR_W_MAX-1:0] ADDR_BITS = ADDR_W_MAX'((64'd1 << ADDR_W) - 64'd1);
  localparam logic [LANES_MAX-1:0] LANE_BITS = LANES_MAX'((64'd1 << LANES) - 64'd1);
  localparam logic [TS_W_MAX-1:0] TS_BITS = TS_W_MAX'((64'd1 << TS_W) - 64'd1);

  localparam logic [WB_W-1:0] CONFIG0_VALUE = {
    CFG_FIELD_W'(TS_W), CFG_FIELD_W'(ADDR_W), CFG_FIELD_W'(DATA_W), CFG_FIELD_W'(DEPTH)
  };
  localparam logic [WB_W-1:0] CONFIG1_VALUE = {
    CFG_FIELD_W'(0), CFG_FIELD_W'(REC_FIFO_DEPTH), CFG_FIELD_W'(WCNT_W), CFG_FIELD_W'(TCNT_W)
  };

  // Bit mask of the byte lanes a write selects.
  function automatic logic [WB_W-1:0] lane_mask(input logic [WB_LANES-1:0] sel);
    logic [WB_W-1:0] mask;
    for (int lane = 0; lane < WB_LANES; lane++) begin
      mask[lane*BYTE_W+:BYTE_W] = {BYTE_W{sel[lane]}};
    end
    return mask;
  endfunction

  // Request decode.
  logic [ BYTE_ADR_W-1:0] req_byte_adr;
  logic                   win_sel;
  logic [WIN_INDEX_W-1:0] win_index;
  logic [ WIN_WORD_W-1:0] win_word;
  logic                   win_beyond;
  logic [  WIN_CMP_W-1:0] index_ext;
  logic [  WIN_CMP_W-1:0] held_ext;
  logic [       WB_W-1:0] win_rdata;
  logic [       WB_W-1:0] reg_rdata;
  logic                   reg_mapped;
  logic                   reg_ro;
  logic                   reg_locked;
  logic                   cfg_locked;
  logic                   req_bad;

  // Write decode.
  logic [ BYTE_ADR_W-1:0] wr_byte_adr;
  logic [       WB_W-1:0] wr_keep;
  logic [       WB_W-1:0] wr_new;

  // Command pulses.
  logic                   arm_r;
  logic                   arm_nxt;
  logic                   stop_r;
  logic                   stop_nxt;
  logic                   force_r;
  logic                   force_nxt;

  // Interrupt.
  logic [      IRQ_W-1:0] irq_status_r;
  logic [      IRQ_W-1:0] irq_status_nxt;
  logic [      IRQ_W-1:0] irq_enable_r;
  logic [      IRQ_W-1:0] irq_enable_nxt;
  logic [      IRQ_W-1:0] irq_set;
  logic [      IRQ_W-1:0] irq_clear;
  logic                   irq_r;
  logic                   irq_nxt;

  // Trigger, pre-trigger and limit registers.
  logic [TRIG_CTRL_W-1:0] trig_ctrl_r;
  logic [TRIG_CTRL_W-1:0] trig_ctrl_nxt;
  logic [     ADDR_W-1:0] trig_aval_r;
  logic [     ADDR_W-1:0] trig_aval_nxt;
  logic [     ADDR_W-1:0] trig_amask_r;
  logic [     ADDR_W-1:0] trig_amask_nxt;
  logic [     DATA_W-1:0] trig_dval_r;
  logic [     DATA_W-1:0] trig_dval_nxt;
  logic [     DATA_W-1:0] trig_dmask_r;
  logic [     DATA_W-1:0] trig_dmask_nxt;
  logic [     VIOL_W-1:0] trig_vmask_r;
  logic [     VIOL_W-1:0] trig_vmask_nxt;
  logic [      PTR_W-1:0] pre_depth_r;
  logic [      PTR_W-1:0] pre_depth_nxt;
  logic [POST_CTRL_W-1:0] post_ctrl_r;
  logic [POST_CTRL_W-1:0] post_ctrl_nxt;
  // Stage A and the sequencer.
  logic [ SEQ_CTRL_W-1:0] seq_ctrl_r;
  logic [ SEQ_CTRL_W-1:0] seq_ctrl_nxt;
  logic [    TRIGA_W-1:0] triga_ctrl_r;
  logic [    TRIGA_W-1:0] triga_ctrl_nxt;
  logic [     ADDR_W-1:0] triga_aval_r;
  logic [     ADDR_W-1:0] triga_aval_nxt;
  logic [     ADDR_W-1:0] triga_amask_r;
  logic [     ADDR_W-1:0] triga_amask_nxt;
  logic [     DATA_W-1:0] triga_dval_r;
  logic [     DATA_W-1:0] triga_dval_nxt;
  logic [     DATA_W-1:0] triga_dmask_r;
  logic [     DATA_W-1:0] triga_dmask_nxt;
  logic [     VIOL_W-1:0] triga_vmask_r;
  logic [     VIOL_W-1:0] triga_vmask_nxt;
  logic [     TCNT_W-1:0] limit_as_r;
  logic [     TCNT_W-1:0] limit_as_nxt;
  logic [     TCNT_W-1:0] limit_cs_r;
  logic [     TCNT_W-1:0] limit_cs_nxt;
  logic [     TCNT_W-1:0] limit_st_r;
  logic [     TCNT_W-1:0] limit_st_nxt;
  logic [     TCNT_W-1:0] limit_hold_r;
  logic [     TCNT_W-1:0] limit_hold_nxt;
  logic [     WCNT_W-1:0] limit_to_r;
  logic [     WCNT_W-1:0] limit_to_nxt;

  // Statistics.
  logic [     STAT_W-1:0] stat_cycles_r;
  logic [     STAT_W-1:0] stat_cycles_nxt;
  logic [     STAT_W-1:0] stat_viol_cycles_r;
  logic [     STAT_W-1:0] stat_viol_cycles_nxt;
  logic [     VIOL_W-1:0] stat_viol_or_r;
  logic [     VIOL_W-1:0] stat_viol_or_nxt;

  // ------------------------------------------------------------------ read
  always_comb begin
    req_byte_adr      = {i_req_adr, WORD_ALIGN};
    win_sel           = req_byte_adr >= WINDOW_BASE;
    win_index         = req_byte_adr[WIN_INDEX_LSB+:WIN_INDEX_W];
    win_word          = req_byte_adr[WIN_WORD_LSB+:WIN_WORD_W];
    index_ext         = {1'b0, win_index};
    held_ext          = '0;
    held_ext[PTR_W:0] = i_held;
    win_beyond        = index_ext >= held_ext;
  end

  // The buffer side turns the index into a slot and returns the record in the
  // same clock; keep this end a plain slice and word mux.
  assign o_rd_index = win_index[PTR_W-1:0];

  always_comb begin
    win_rdata = '0;
    unique case (win_word)
      WORD_DATA:  win_rdata[DATA_W_MAX-1:0] = i_rd_rec.data & DATA_BITS;
      WORD_INFO: begin
        win_rdata[INFO_ADDR_LSB+:ADDR_W_MAX] = i_rd_rec.addr & ADDR_BITS;
        win_rdata[INFO_BE_LSB+:LANES_MAX]    = i_rd_rec.be & LANE_BITS;
        win_rdata[INFO_KIND_LSB+:KIND_W]     = i_rd_rec.kind;
        win_rdata[INFO_MARK]                 = i_rd_rec.mark;
      end
      WORD_DELTA: win_rdata[TS_W_MAX-1:0] = i_rd_rec.delta & TS_BITS;
      WORD_VIOL:  win_rdata[VIOL_W-1:0] = i_rd_rec.viol;
    endcase
  end

  // reg_locked: the register may not be written while a capture runs.
  always_comb begin
    reg_rdata  = '0;
    reg_mapped = 1'b1;
    reg_ro     = 1'b0;
    reg_locked = 1'b0;
    case (req_byte_adr)
      REG_ID: begin
        reg_rdata = ID_VALUE;
        reg_ro    = 1'b1;
      end
      REG_CONFIG0: begin
        reg_rdata = CONFIG0_VALUE;
        reg_ro    = 1'b1;
      end
      REG_CONFIG1: begin
        reg_rdata = CONFIG1_VALUE;
        reg_ro    = 1'b1;
      end
      REG_CTRL:       reg_rdata = '0;
      REG_STATUS: begin
        reg_rdata[STATUS_STATE_LSB+:$bits(cap_state_e)] = i_state;
        reg_rdata[STATUS_TRIGGERED]                     = i_triggered;
        reg_rdata[STATUS_HELD_LSB+:PTR_W+1]             = i_held;
        reg_rdata[STATUS_SEQ_ARMED]                     = i_seq_armed;
        // The index is meaningful only once the trigger record is written.
        if (i_triggered) begin
          reg_rdata[STATUS_INDEX_LSB+:PTR_W] = i_trig_index;
        end
        reg_ro = 1'b1;
      end
      REG_IRQ_STATUS: reg_rdata[IRQ_W-1:0] = irq_status_r;
      REG_IRQ_ENABLE: reg_rdata[IRQ_W-1:0] = irq_enable_r;
      REG_TRIG_CTRL: begin
        reg_rdata[TRIG_CTRL_W-1:0] = trig_ctrl_r;
        reg_locked = 1'b1;
      end
      REG_TRIG_ADDR_VAL: begin
        reg_rdata[ADDR_W-1:0] = trig_aval_r;
        reg_locked = 1'b1;
      end
      REG_TRIG_ADDR_MASK: begin
        reg_rdata[ADDR_W-1:0] = trig_amask_r;
        reg_locked = 1'b1;
      end
      REG_TRIG_DATA_VAL: begin
        reg_rdata[DATA_W-1:0] = trig_dval_r;
        reg_locked = 1'b1;
      end
      REG_TRIG_DATA_MASK: begin
        reg_rdata[DATA_W-1:0] = trig_dmask_r;
        reg_locked = 1'b1;
      end
      REG_TRIG_VIOL_MASK: begin
        reg_rdata[VIOL_W-1:0] = trig_vmask_r;
        reg_locked = 1'b1;
      end
      REG_PRE_DEPTH: begin
        reg_rdata[PTR_W-1:0] = pre_depth_r;
        reg_locked = 1'b1;
      end
      REG_POST_COUNT: begin
        reg_rdata[POST_CTRL_W-1:0] = post_ctrl_r;
        reg_locked = 1'b1;
      end
      REG_SEQ_CTRL: begin
        reg_rdata[SEQ_CTRL_W-1:0] = seq_ctrl_r;
        reg_locked = 1'b1;
      end
      REG_TRIGA_CTRL: begin
        reg_rdata[TRIGA_W-1:0] = triga_ctrl_r;
        reg_locked = 1'b1;
      end
      REG_TRIGA_ADDR_VAL: begin
        reg_rdata[ADDR_W-1:0] = triga_aval_r;
        reg_locked = 1'b1;
      end
      REG_TRIGA_ADDR_MASK: begin
        reg_rdata[ADDR_W-1:0] = triga_amask_r;
        reg_locked = 1'b1;
      end
      REG_TRIGA_DATA_VAL: begin
        reg_rdata[DATA_W-1:0] = triga_dval_r;
        reg_locked = 1'b1;
      end
      REG_TRIGA_DATA_MASK: begin
        reg_rdata[DATA_W-1:0] = triga_dmask_r;
        reg_locked = 1'b1;
      end
      REG_TRIGA_VIOL_MASK: begin
        reg_rdata[VIOL_W-1:0] = triga_vmask_r;
        reg_locked = 1'b1;
      end
      REG_LIMIT_AS: begin
        reg_rdata[TCNT_W-1:0] = limit_as_r;
        reg_locked = 1'b1;
      end
      REG_LIMIT_CS: begin
        reg_rdata[TCNT_W-1:0] = limit_cs_r;
        reg_locked = 1'b1;
      end
      REG_LIMIT_ST: begin
        reg_rdata[TCNT_W-1:0] = limit_st_r;
        reg_locked = 1'b1;
      end
      REG_LIMIT_HOLD: begin
        reg_rdata[TCNT_W-1:0] = limit_hold_r;
        reg_locked = 1'b1;
      end
      REG_LIMIT_TIMEOUT: begin
        reg_rdata[WCNT_W-1:0] = limit_to_r;
        reg_locked = 1'b1;
      end
      REG_STAT_CYCLES: begin
        reg_rdata = stat_cycles_r;
        reg_ro    = 1'b1;
      end
      REG_STAT_VIOL_CYCLES: begin
        reg_rdata = stat_viol_cycles_r;
        reg_ro    = 1'b1;
      end
      REG_STAT_VIOL_OR: begin
        reg_rdata[VIOL_W-1:0] = stat_viol_or_r;
        reg_ro    = 1'b1;
      end
      default:        reg_mapped = 1'b0;
    endcase
  end

  // A write decided in the ARM pulse clock commits in the first capturing
  // clock, so the lock starts with the pulse.
  assign cfg_locked = i_capturing || arm_r;

  always_comb begin
    if (win_sel) begin
      req_bad = i_req_we || i_capturing || win_beyond;
    end else begin
      req_bad = !reg_mapped || (i_req_we && reg_ro) || (i_req_we && reg_locked && cfg_locked);
    end
    o_req_err   = i_req_valid && req_bad;
    o_req_rdata = '0;
    if (i_req_valid && !req_bad) begin
      o_req_rdata = win_sel ? win_rdata : reg_rdata;
    end
  end

  // ----------------------------------------------------------------- write
  // Only acknowledged writes arrive here, in their ACK clock.
  always_comb begin
    wr_byte_adr     = {i_wr_adr, WORD_ALIGN};
    // A write changes the selected bytes only: keep the others, take these.
    wr_keep         = ~lane_mask(i_wr_sel);
    wr_new          = i_wr_dat & ~wr_keep;

    arm_nxt         = 1'b0;
    stop_nxt        = 1'b0;
    force_nxt       = 1'b0;
    irq_clear       = '0;
    irq_enable_nxt  = irq_enable_r;
    trig_ctrl_nxt   = trig_ctrl_r;
    trig_aval_nxt   = trig_aval_r;
    trig_amask_nxt  = trig_amask_r;
    trig_dval_nxt   = trig_dval_r;
    trig_dmask_nxt  = trig_dmask_r;
    trig_vmask_nxt  = trig_vmask_r;
    pre_depth_nxt   = pre_depth_r;
    post_ctrl_nxt   = post_ctrl_r;
    seq_ctrl_nxt    = seq_ctrl_r;
    triga_ctrl_nxt  = triga_ctrl_r;
    triga_aval_nxt  = triga_aval_r;
    triga_amask_nxt = triga_amask_r;
    triga_dval_nxt  = triga_dval_r;
    triga_dmask_nxt = triga_dmask_r;
    triga_vmask_nxt = triga_vmask_r;
    limit_as_nxt    = limit_as_r;
    limit_cs_nxt    = limit_cs_r;
    limit_st_nxt    = limit_st_r;
    limit_hold_nxt  = limit_hold_r;
    limit_to_nxt    = limit_to_r;

    if (i_wr_valid) begin
      case (wr_byte_adr)
        // With several command bits set only the first of ARM, STOP, FORCE acts.
        REG_CTRL: begin
          arm_nxt   = wr_new[CTRL_ARM];
          stop_nxt  = wr_new[CTRL_STOP] && !wr_new[CTRL_ARM];
          force_nxt = wr_new[CTRL_FORCE] && !wr_new[CTRL_ARM] && !wr_new[CTRL_STOP];
        end
        REG_IRQ_STATUS: irq_clear = wr_new[IRQ_W-1:0];
        REG_IRQ_ENABLE: irq_enable_nxt = (irq_enable_r & wr_keep[IRQ_W-1:0]) | wr_new[IRQ_W-1:0];
        REG_TRIG_CTRL:
        trig_ctrl_nxt = ((trig_ctrl_r & wr_keep[TRIG_CTRL_W-1:0]) | wr_new[TRIG_CTRL_W-1:0]) &
            TRIG_CTRL_FIELDS;
        REG_TRIG_ADDR_VAL: trig_aval_nxt = (trig_aval_r & wr_keep[ADDR_W-1:0]) | wr_new[ADDR_W-1:0];
        REG_TRIG_ADDR_MASK:
        trig_amask_nxt = (trig_amask_r & wr_keep[ADDR_W-1:0]) | wr_new[ADDR_W-1:0];
        REG_TRIG_DATA_VAL: trig_dval_nxt = (trig_dval_r & wr_keep[DATA_W-1:0]) | wr_new[DATA_W-1:0];
        REG_TRIG_DATA_MASK:
        trig_dmask_nxt = (trig_dmask_r & wr_keep[DATA_W-1:0]) | wr_new[DATA_W-1:0];
        REG_TRIG_VIOL_MASK:
        trig_vmask_nxt = (trig_vmask_r & wr_keep[VIOL_W-1:0]) | wr_new[VIOL_W-1:0];
        REG_PRE_DEPTH: pre_depth_nxt = (pre_depth_r & wr_keep[PTR_W-1:0]) | wr_new[PTR_W-1:0];
        REG_POST_COUNT:
        post_ctrl_nxt = ((post_ctrl_r & wr_keep[POST_CTRL_W-1:0]) | wr_new[POST_CTRL_W-1:0]) &
            POST_CTRL_FIELDS;
        REG_SEQ_CTRL:
        seq_ctrl_nxt = ((seq_ctrl_r & wr_keep[SEQ_CTRL_W-1:0]) | wr_new[SEQ_CTRL_W-1:0]) &
            SEQ_CTRL_FIELDS;
        REG_TRIGA_CTRL:
        triga_ctrl_nxt = ((triga_ctrl_r & wr_keep[TRIGA_W-1:0]) | wr_new[TRIGA_W-1:0]) &
            TRIGA_CTRL_FIELDS;
        REG_TRIGA_ADDR_VAL:
        triga_aval_nxt = (triga_aval_r & wr_keep[ADDR_W-1:0]) | wr_new[ADDR_W-1:0];
        REG_TRIGA_ADDR_MASK:
        triga_amask_nxt = (triga_amask_r & wr_keep[ADDR_W-1:0]) | wr_new[ADDR_W-1:0];
        REG_TRIGA_DATA_VAL:
        triga_dval_nxt = (triga_dval_r & wr_keep[DATA_W-1:0]) | wr_new[DATA_W-1:0];
        REG_TRIGA_DATA_MASK:
        triga_dmask_nxt = (triga_dmask_r & wr_keep[DATA_W-1:0]) | wr_new[DATA_W-1:0];
        REG_TRIGA_VIOL_MASK:
        triga_vmask_nxt = (triga_vmask_r & wr_keep[VIOL_W-1:0]) | wr_new[VIOL_W-1:0];
        REG_LIMIT_AS: limit_as_nxt = (limit_as_r & wr_keep[TCNT_W-1:0]) | wr_new[TCNT_W-1:0];
        REG_LIMIT_CS: limit_cs_nxt = (limit_cs_r & wr_keep[TCNT_W-1:0]) | wr_new[TCNT_W-1:0];
        REG_LIMIT_ST: limit_st_nxt = (limit_st_r & wr_keep[TCNT_W-1:0]) | wr_new[TCNT_W-1:0];
        REG_LIMIT_HOLD: limit_hold_nxt = (limit_hold_r & wr_keep[TCNT_W-1:0]) | wr_new[TCNT_W-1:0];
        REG_LIMIT_TIMEOUT: limit_to_nxt = (limit_to_r & wr_keep[WCNT_W-1:0]) | wr_new[WCNT_W-1:0];
        default: ;
      endcase
    end

    // A status event in the clock of a write-one-to-clear wins.
    irq_set                = '0;
    irq_set[IRQ_TRIGGERED] = i_evt_trig;
    irq_set[IRQ_DONE]      = i_evt_done;
    irq_status_nxt         = (irq_status_r & ~irq_clear) | irq_set;
    irq_nxt                = |(irq_status_r & irq_enable_r);
  end

  // Statistics of the cycle records leaving the trigger; ARM clears them.
  always_comb begin
    stat_cycles_nxt      = stat_cycles_r;
    stat_viol_cycles_nxt = stat_viol_cycles_r;
    stat_viol_or_nxt     = stat_viol_or_r;
    if (arm_r) begin
      stat_cycles_nxt      = '0;
      stat_viol_cycles_nxt = '0;
      stat_viol_or_nxt     = '0;
    end else if (i_stat_valid) begin
      if (stat_cycles_r != STAT_MAX) begin
        stat_cycles_nxt = stat_cycles_r + 1'b1;
      end
      if (i_stat_viol != '0 && stat_viol_cycles_r != STAT_MAX) begin
        stat_viol_cycles_nxt = stat_viol_cycles_r + 1'b1;
      end
      stat_viol_or_nxt = stat_viol_or_r | i_stat_viol;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arm_r              <= 1'b0;
      stop_r             <= 1'b0;
      force_r            <= 1'b0;
      irq_status_r       <= '0;
      irq_enable_r       <= '0;
      irq_r              <= 1'b0;
      trig_ctrl_r        <= TRIG_CTRL_RST[TRIG_CTRL_W-1:0];
      trig_aval_r        <= '0;
      trig_amask_r       <= '0;
      trig_dval_r        <= '0;
      trig_dmask_r       <= '0;
      trig_vmask_r       <= '1;
      pre_depth_r        <= '0;
      post_ctrl_r        <= '0;
      seq_ctrl_r         <= '0;
      triga_ctrl_r       <= TRIGA_CTRL_RST[TRIGA_W-1:0];
      triga_aval_r       <= '0;
      triga_amask_r      <= '0;
      triga_dval_r       <= '0;
      triga_dmask_r      <= '0;
      triga_vmask_r      <= '1;
      limit_as_r         <= TCNT_W'(LIMIT_AS_RST);
      limit_cs_r         <= TCNT_W'(LIMIT_CS_RST);
      limit_st_r         <= TCNT_W'(LIMIT_ST_RST);
      limit_hold_r       <= TCNT_W'(LIMIT_HOLD_RST);
      limit_to_r         <= WCNT_W'(LIMIT_TO_RST);
      stat_cycles_r      <= '0;
      stat_viol_cycles_r <= '0;
      stat_viol_or_r     <= '0;
    end else begin
      arm_r              <= arm_nxt;
      stop_r             <= stop_nxt;
      force_r            <= force_nxt;
      irq_status_r       <= irq_status_nxt;
      irq_enable_r       <= irq_enable_nxt;
      irq_r              <= irq_nxt;
      trig_ctrl_r        <= trig_ctrl_nxt;
      trig_aval_r        <= trig_aval_nxt;
      trig_amask_r       <= trig_amask_nxt;
      trig_dval_r        <= trig_dval_nxt;
      trig_dmask_r       <= trig_dmask_nxt;
      trig_vmask_r       <= trig_vmask_nxt;
      pre_depth_r        <= pre_depth_nxt;
      post_ctrl_r        <= post_ctrl_nxt;
      seq_ctrl_r         <= seq_ctrl_nxt;
      triga_ctrl_r       <= triga_ctrl_nxt;
      triga_aval_r       <= triga_aval_nxt;
      triga_amask_r      <= triga_amask_nxt;
      triga_dval_r       <= triga_dval_nxt;
      triga_dmask_r      <= triga_dmask_nxt;
      triga_vmask_r      <= triga_vmask_nxt;
      limit_as_r         <= limit_as_nxt;
      limit_cs_r         <= limit_cs_nxt;
      limit_st_r         <= limit_st_nxt;
      limit_hold_r       <= limit_hold_nxt;
      limit_to_r         <= limit_to_nxt;
      stat_cycles_r      <= stat_cycles_nxt;
      stat_viol_cycles_r <= stat_viol_cycles_nxt;
      stat_viol_or_r     <= stat_viol_or_nxt;
    end
  end

  // ---------------------------------------------------------------- outputs
  assign o_arm = arm_r;
  assign o_stop = stop_r;
  assign o_force = force_r;
  assign o_irq = irq_r;
  assign o_pre_depth = pre_depth_r;

  // Stage A, as the trigger takes it.
  stage_cfg_t stage_a_cfg;
  always_comb begin
    stage_a_cfg                         = '0;
    stage_a_cfg.src_cycle               = triga_ctrl_r[TRIG_SRC_CYCLE];
    stage_a_cfg.src_viol                = triga_ctrl_r[TRIG_SRC_VIOL];
    stage_a_cfg.src_trip                = triga_ctrl_r[TRIG_SRC_TRIP];
    stage_a_cfg.match.kind_rd           = triga_ctrl_r[TRIG_KIND_RD];
    stage_a_cfg.match.kind_wr           = triga_ctrl_r[TRIG_KIND_WR];
    stage_a_cfg.match.aval[ADDR_W-1:0]  = triga_aval_r;
    stage_a_cfg.match.amask[ADDR_W-1:0] = triga_amask_r;
    stage_a_cfg.match.dval[DATA_W-1:0]  = triga_dval_r;
    stage_a_cfg.match.dmask[DATA_W-1:0] = triga_dmask_r;
    stage_a_cfg.match.vmask             = triga_vmask_r;
  end

  always_comb begin
    o_trig_cfg                         = '0;
    o_trig_cfg.src_cycle               = trig_ctrl_r[TRIG_SRC_CYCLE];
    o_trig_cfg.src_viol                = trig_ctrl_r[TRIG_SRC_VIOL];
    o_trig_cfg.src_trip                = trig_ctrl_r[TRIG_SRC_TRIP];
    o_trig_cfg.count                   = trig_ctrl_r[TRIG_COUNT_LSB+:TRIG_COUNT_W];
    o_trig_cfg.match.kind_rd           = trig_ctrl_r[TRIG_KIND_RD];
    o_trig_cfg.match.kind_wr           = trig_ctrl_r[TRIG_KIND_WR];
    o_trig_cfg.match.aval[ADDR_W-1:0]  = trig_aval_r;
    o_trig_cfg.match.amask[ADDR_W-1:0] = trig_amask_r;
    o_trig_cfg.match.dval[DATA_W-1:0]  = trig_dval_r;
    o_trig_cfg.match.dmask[DATA_W-1:0] = trig_dmask_r;
    o_trig_cfg.match.vmask             = trig_vmask_r;
    o_trig_cfg.seq_en                  = seq_ctrl_r[SEQ_EN_BIT];
    o_trig_cfg.window                  = seq_ctrl_r[SEQ_WINDOW_LSB+:SEQ_WINDOW_W];
    o_trig_cfg.stage_a                 = stage_a_cfg;

    o_post_cfg                         = '0;
    o_post_cfg.en                      = post_ctrl_r[POST_EN_BIT];
    o_post_cfg.count                   = post_ctrl_r[POST_COUNT_LSB+:POST_COUNT_W];

    o_limits                           = '0;
    o_limits.l_as[TCNT_W-1:0]          = limit_as_r;
    o_limits.l_cs[TCNT_W-1:0]          = limit_cs_r;
    o_limits.l_st[TCNT_W-1:0]          = limit_st_r;
    o_limits.l_hold[TCNT_W-1:0]        = limit_hold_r;
    o_limits.l_to[WCNT_W-1:0]          = limit_to_r;
  end

`ifndef SYNTHESIS
  logic [$bits(o_trig_cfg)+$bits(o_limits)+PTR_W+$bits(o_post_cfg)-1:0] locked_cfg;
  assign locked_cfg = {o_trig_cfg, o_limits, o_pre_depth, o_post_cfg};

  // Commands are one-clock pulses, one at a time.
  a_cmd_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({o_arm, o_stop, o_force}));
  a_cmd_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_arm || o_stop || o_force) |=> !(o_arm || o_stop || o_force));
  // A write to a locked register during a capture is refused and changes
  // nothing: its ACK clock would be the next one, its effect the one after.
  a_locked_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_req_valid && i_req_we && !win_sel && reg_locked && cfg_locked)
    |-> (o_req_err ##2 $stable(
      locked_cfg
  )));
  // STATUS.SEQ_ARMED is the sequencer's window of the request clock.
  a_status_seq_armed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_req_valid && !i_req_we && req_byte_adr == REG_STATUS)
    |-> (o_req_rdata[STATUS_SEQ_ARMED] == i_seq_armed));
  // Only acknowledged writes reach the write port, never to a read-only one.
  a_no_ro_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_req_valid && i_req_we && (win_sel || reg_ro || !reg_mapped)) |-> o_req_err);
  // ARM pulses in the clock after the ACK clock of a CTRL write with ARM set.
  a_arm_from_ctrl :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 1'b1 |=> (o_arm == $past(
      i_wr_valid && (wr_byte_adr == REG_CTRL) && i_wr_sel[0] && i_wr_dat[CTRL_ARM]
  )));
  // Statistics: ARM clears them, and a record offered in the ARM pulse clock
  // is not counted; otherwise each counter adds one per counted record (for
  // STAT_VIOL_CYCLES one with a nonzero code), saturates at 2^32 - 1 and
  // never wraps, and the read path shows it.
  a_stat_arm_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    arm_r |=> ((stat_cycles_r == '0) && (stat_viol_cycles_r == '0) && (stat_viol_or_r == '0)));
  a_stat_cycles_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!arm_r && (stat_cycles_r != STAT_MAX)) |=> (stat_cycles_r == $past(
      stat_cycles_r
  ) + STAT_W'($past(
      i_stat_valid
  ))));
  a_stat_cycles_saturate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!arm_r && (stat_cycles_r == STAT_MAX)) |=> (stat_cycles_r == STAT_MAX));
  a_stat_viol_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!arm_r && (stat_viol_cycles_r != STAT_MAX)) |=> (stat_viol_cycles_r == $past(
      stat_viol_cycles_r
  ) + STAT_W'($past(
      i_stat_valid && (i_stat_viol != '0)
  ))));
  a_stat_viol_saturate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!arm_r && (stat_viol_cycles_r == STAT_MAX)) |=> (stat_viol_cycles_r == STAT_MAX));
  // STAT_VIOL_CYCLES counts some of the records STAT_CYCLES counts.
  a_stat_viol_le_cycles :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stat_viol_cycles_r <= stat_cycles_r);
  a_stat_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_req_valid && !i_req_we && (req_byte_adr inside {REG_STAT_CYCLES, REG_STAT_VIOL_CYCLES}))
    |-> (!o_req_err && (o_req_rdata == ((req_byte_adr == REG_STAT_CYCLES) ?
      stat_cycles_r : stat_viol_cycles_r))));
`endif

endmodule
