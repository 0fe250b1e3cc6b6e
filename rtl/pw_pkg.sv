// pw_pwm shared definitions: parameter limits, register offsets, field
// positions and reset values, and the force and demand encodings.
package pw_pkg;

  // Parameter limits (doc/pw_pwm.rst, Parameters).
  localparam int unsigned PW_CNT_W_MIN = 8;
  localparam int unsigned PW_CNT_W_MAX = 16;
  localparam int unsigned PW_DT_W_MIN = 10;
  localparam int unsigned PW_DT_W_MAX = 16;

  localparam int unsigned PW_PSC_W = 8;
  localparam int unsigned PW_REP_W = 8;
  localparam int unsigned PW_PHASES = 3;

  // ID register: "PW", version 1.0.
  localparam logic [31:0] PW_ID_VALUE = 32'h5057_0100;

  // Register byte offsets in the 4 KiB window.
  localparam logic [11:0] PW_REG_ID = 12'h000;
  localparam logic [11:0] PW_REG_CTRL = 12'h004;
  localparam logic [11:0] PW_REG_OUTEN = 12'h008;
  localparam logic [11:0] PW_REG_CFG = 12'h00C;
  localparam logic [11:0] PW_REG_POL = 12'h010;
  localparam logic [11:0] PW_REG_STATUS = 12'h014;
  localparam logic [11:0] PW_REG_IRQ_EN = 12'h018;
  localparam logic [11:0] PW_REG_CNT = 12'h01C;
  localparam logic [11:0] PW_REG_PHASE = 12'h020;
  localparam logic [11:0] PW_REG_PSC = 12'h040;
  localparam logic [11:0] PW_REG_PERIOD = 12'h044;
  localparam logic [11:0] PW_REG_CMP_U = 12'h048;
  localparam logic [11:0] PW_REG_CMP_V = 12'h04C;
  localparam logic [11:0] PW_REG_CMP_W = 12'h050;
  localparam logic [11:0] PW_REG_DT_RISE = 12'h054;
  localparam logic [11:0] PW_REG_DT_FALL = 12'h058;
  localparam logic [11:0] PW_REG_FORCE = 12'h05C;
  localparam logic [11:0] PW_REG_REP = 12'h060;
  // Each shadow's active copy sits this far above it.
  localparam logic [11:0] PW_ACT_OFFSET = 12'h040;
  localparam logic [11:0] PW_REG_PSC_ACT = PW_REG_PSC + PW_ACT_OFFSET;
  localparam logic [11:0] PW_REG_PERIOD_ACT = PW_REG_PERIOD + PW_ACT_OFFSET;
  localparam logic [11:0] PW_REG_CMP_U_ACT = PW_REG_CMP_U + PW_ACT_OFFSET;
  localparam logic [11:0] PW_REG_CMP_V_ACT = PW_REG_CMP_V + PW_ACT_OFFSET;
  localparam logic [11:0] PW_REG_CMP_W_ACT = PW_REG_CMP_W + PW_ACT_OFFSET;
  localparam logic [11:0] PW_REG_DT_RISE_ACT = PW_REG_DT_RISE + PW_ACT_OFFSET;
  localparam logic [11:0] PW_REG_DT_FALL_ACT = PW_REG_DT_FALL + PW_ACT_OFFSET;
  localparam logic [11:0] PW_REG_FORCE_ACT = PW_REG_FORCE + PW_ACT_OFFSET;
  localparam logic [11:0] PW_REG_REP_CNT = PW_REG_REP + PW_ACT_OFFSET;

  // Field positions.
  localparam int unsigned PW_CTRL_RUN = 0;
  localparam int unsigned PW_OUTEN_MOE = 0;
  localparam int unsigned PW_CFG_MODE = 0;
  localparam int unsigned PW_CFG_UPD_LSB = 1;
  localparam int unsigned PW_CFG_SYNC_EN = 4;
  localparam int unsigned PW_POL_H_LSB = 0;
  localparam int unsigned PW_POL_L_LSB = 4;
  localparam int unsigned PW_CNT_DIR = 31;
  localparam int unsigned PW_FORCE_STRIDE = 4;

  // Status and interrupt causes.
  localparam int unsigned PW_CAUSE_W = 3;
  localparam int unsigned PW_CAUSE_UPD = 0;
  localparam int unsigned PW_CAUSE_KILL = 1;
  localparam int unsigned PW_CAUSE_REFUSED = 2;
  localparam int unsigned PW_STATUS_KILL_IN = 8;

  // CFG.UPD: the update candidates of the up-down mode.
  typedef enum logic [1:0] {
    UPD_ZERO     = 2'd0,
    UPD_PEAK     = 2'd1,
    UPD_BOTH     = 2'd2,
    UPD_RESERVED = 2'd3
  } pw_upd_e;

  // FORCE field of one phase.
  typedef enum logic [1:0] {
    FORCE_NORMAL = 2'd0,
    FORCE_OFF    = 2'd1,
    FORCE_HIGH   = 2'd2,
    FORCE_LOW    = 2'd3
  } pw_force_e;

  // Demand of one phase: which side should conduct.
  typedef enum logic [1:0] {
    DEM_OFF  = 2'd0,
    DEM_HIGH = 2'd1,
    DEM_LOW  = 2'd2
  } pw_dem_e;

endpackage
