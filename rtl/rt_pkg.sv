// ribbon-trace shared types: record and descriptor structs, record kinds,
// violation bit positions, register map and reset values, width limits.
// Structs are laid out at the widest parameter set; narrower builds leave
// the upper bits of each field at zero and synthesis removes them.
package rt_pkg;

  // Widest values of the block parameters (doc/spec.rst, Parameters).
  localparam int unsigned DATA_W_MAX = 32;
  localparam int unsigned ADDR_W_MAX = 16;
  localparam int unsigned LANES_MAX = DATA_W_MAX / 8;
  localparam int unsigned TS_W_MAX = 24;
  localparam int unsigned CNT_W_MAX = 12;
  localparam int unsigned DEPTH_MAX = 128;

  // The wait-state counter and the ready-timeout limit are never narrower
  // than 7 bits, so that the 64-clock reset timeout fits at every TCNT_W.
  localparam int unsigned WCNT_W_MIN = 7;

  // Record kinds (3 bits). Codes 6 and 7 are reserved.
  typedef enum logic [2:0] {
    KIND_READ    = 3'd0,
    KIND_WRITE   = 3'd1,
    KIND_TRIP    = 3'd2,
    KIND_FORCE   = 3'd3,
    KIND_TS_WRAP = 3'd4,
    KIND_CS_ONLY = 3'd5
  } rec_kind_e;

  // Violation code: one bit per rule, 9 bits.
  localparam int unsigned VIOL_W = 9;
  localparam int unsigned VB_SHORT_AS = 0;
  localparam int unsigned VB_SHORT_CS = 1;
  localparam int unsigned VB_SHORT_ST = 2;
  localparam int unsigned VB_SHORT_HOLD = 3;
  localparam int unsigned VB_NO_CS = 4;
  localparam int unsigned VB_RW_BOTH = 5;
  localparam int unsigned VB_CS_LOST = 6;
  localparam int unsigned VB_LANE_MISMATCH = 7;
  localparam int unsigned VB_TIMEOUT = 8;
  typedef logic [VIOL_W-1:0] viol_t;

  // One decoded bus cycle, as the decoder hands it to the checker at close.
  typedef struct packed {
    rec_kind_e kind;  // KIND_READ, KIND_WRITE or KIND_CS_ONLY
    logic [LANES_MAX-1:0] be;
    logic [ADDR_W_MAX-1:0] addr;
    logic [DATA_W_MAX-1:0] data;
    logic [CNT_W_MAX-1:0] t_as;  // TCNT_W bits used, saturating
    logic [CNT_W_MAX-1:0] t_cs;
    logic [CNT_W_MAX-1:0] t_st;
    logic [CNT_W_MAX-1:0] t_hold;
    logic [CNT_W_MAX-1:0] t_wait;  // WCNT_W bits used, saturating
    logic [CNT_W_MAX-1:0] wait_run;  // longest run of wait clocks, WCNT_W bits
    logic [LANES_MAX-1:0][CNT_W_MAX-1:0] lane_cnt;  // clocks each write lane was active
    logic no_cs;  // the strobe began with chip select inactive
    logic rw_both;  // a strobe clock had the read strobe and a write lane active
    logic cs_lost;  // chip select went inactive during a strobe it had opened with
    logic timeout;  // the cycle was closed by the ready timeout
  } cycle_desc_t;

  // A capture record. The checker fills kind..viol; the trigger sets mark;
  // the stamper fills delta. Event and marker records leave be, addr, data
  // and viol at zero.
  typedef struct packed {
    rec_kind_e kind;
    logic mark;
    logic [LANES_MAX-1:0] be;
    logic [ADDR_W_MAX-1:0] addr;
    logic [DATA_W_MAX-1:0] data;
    viol_t viol;
    logic [TS_W_MAX-1:0] delta;
  } rec_t;

  // Record sources, in the order records of one clock are stamped.
  localparam int unsigned SRC_CYCLE = 0;
  localparam int unsigned SRC_TRIP = 1;
  localparam int unsigned SRC_FORCE = 2;
  localparam int unsigned SRC_N = 3;
  // The stamper adds the timestamp-wrap marker as a fourth slot.
  localparam int unsigned SLOT_TS_WRAP = 3;
  localparam int unsigned SLOT_N = 4;

  // Record FIFO between stamper and buffer: 3 entries are the worst case
  // (doc/spec.rst, Record FIFO); one more is margin.
  localparam int unsigned REC_FIFO_DEPTH = 4;

  // Phase limits; each field holds TCNT_W bits (l_to: WCNT_W bits).
  typedef struct packed {
    logic [CNT_W_MAX-1:0] l_as;
    logic [CNT_W_MAX-1:0] l_cs;
    logic [CNT_W_MAX-1:0] l_st;
    logic [CNT_W_MAX-1:0] l_hold;
    logic [CNT_W_MAX-1:0] l_to;
  } limits_t;

  localparam int unsigned LIMIT_AS_RST = 1;
  localparam int unsigned LIMIT_CS_RST = 1;
  localparam int unsigned LIMIT_ST_RST = 3;
  localparam int unsigned LIMIT_HOLD_RST = 1;
  localparam int unsigned LIMIT_TO_RST = 64;

  // One comparator set of the trigger; stages A and B have one each.
  typedef struct packed {
    logic kind_rd;
    logic kind_wr;
    logic [ADDR_W_MAX-1:0] aval;
    logic [ADDR_W_MAX-1:0] amask;
    logic [DATA_W_MAX-1:0] dval;
    logic [DATA_W_MAX-1:0] dmask;
    viol_t vmask;
  } match_cfg_t;

  // Stage A of the sequence trigger: a comparator set and its sources.
  typedef struct packed {
    logic src_cycle;
    logic src_viol;
    logic src_trip;
    match_cfg_t match;
  } stage_cfg_t;

  // Stage B is the release-1 trigger (TRIG_CTRL and TRIG_*); sequence mode
  // and stage A (SEQ_CTRL, TRIGA_*) follow it.
  typedef struct packed {
    logic src_cycle;
    logic src_viol;
    logic src_trip;
    logic [7:0] count;  // fire on the Nth event; 0: events never fire
    match_cfg_t match;
    logic seq_en;
    logic [15:0] window;  // clocks; 0: no limit
    stage_cfg_t stage_a;
  } trig_cfg_t;

  // Post-trigger stop count (POST_COUNT).
  typedef struct packed {
    logic en;
    logic [7:0] count;
  } post_cfg_t;

  // Capture states, as read in STATUS.STATE.
  typedef enum logic [2:0] {
    CAP_IDLE    = 3'd0,
    CAP_PRE     = 3'd1,
    CAP_POST    = 3'd2,
    CAP_DONE    = 3'd3,
    CAP_STOPPED = 3'd4
  } cap_state_e;

  // Register map: byte offsets in the Wishbone space.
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
  // Buffer window: 16 bytes per record from 0x800 to 0xFFF.
  localparam logic [11:0] WINDOW_BASE = 12'h800;

  localparam logic [31:0] ID_VALUE = 32'h5254_0200;  // "RT", release 2.0

  // CTRL bits (write one to act).
  localparam int unsigned CTRL_ARM = 0;
  localparam int unsigned CTRL_STOP = 1;
  localparam int unsigned CTRL_FORCE = 2;

  // IRQ_STATUS and IRQ_ENABLE bits.
  localparam int unsigned IRQ_TRIGGERED = 0;
  localparam int unsigned IRQ_DONE = 1;
  localparam int unsigned IRQ_W = 2;

  // TRIG_CTRL fields.
  localparam int unsigned TRIG_SRC_CYCLE = 0;
  localparam int unsigned TRIG_SRC_VIOL = 1;
  localparam int unsigned TRIG_SRC_TRIP = 2;
  localparam int unsigned TRIG_KIND_RD = 4;
  localparam int unsigned TRIG_KIND_WR = 5;
  localparam int unsigned TRIG_COUNT_LSB = 8;
  localparam logic [31:0] TRIG_CTRL_RST = 32'h0000_0130;  // N = 1, both kinds
  localparam logic [31:0] TRIGA_CTRL_RST = 32'h0000_0030;  // both kinds, no source

  // SEQ_CTRL and POST_COUNT fields.
  localparam int unsigned SEQ_EN_BIT = 0;
  localparam int unsigned SEQ_WINDOW_LSB = 16;
  localparam int unsigned POST_EN_BIT = 0;
  localparam int unsigned POST_COUNT_LSB = 8;

  // STATUS bit of the sequencer (the other STATUS fields are in rt_regs).
  localparam int unsigned STATUS_SEQ_ARMED = 24;

endpackage
