// ot_trip shared constants: parameter limits, field widths, register offsets
// and field positions, cause bit positions and first-cause codes.
package ot_pkg;

  // Parameter limits (doc/ot_trip.rst, Parameters).
  localparam int unsigned OT_N_CH_MAX = 8;
  localparam int unsigned OT_BLANK_N_MAX = 8;

  // Filter length F and blanking window length, in clocks.
  localparam int unsigned OT_F_W = 8;
  localparam logic [OT_F_W-1:0] OT_F_MAX = '1;
  // Trip count, saturating.
  localparam int unsigned OT_CNT_W = 16;
  localparam logic [OT_CNT_W-1:0] OT_CNT_MAX = '1;

  // First-cause codes: 0 none, 1 + c for channel c, then i_ext and the force.
  localparam int unsigned OT_FIRST_W = 4;
  localparam logic [OT_FIRST_W-1:0] OT_FIRST_NONE = 4'd0;
  localparam logic [OT_FIRST_W-1:0] OT_FIRST_CH0 = 4'd1;
  localparam logic [OT_FIRST_W-1:0] OT_FIRST_EXT = 4'd9;
  localparam logic [OT_FIRST_W-1:0] OT_FIRST_FORCE = 4'd10;

  // Register byte offsets in the 4 KiB window.
  localparam int unsigned OT_ADR_W = 12;
  localparam logic [OT_ADR_W-1:0] OT_ADR_ID = 12'h000;
  localparam logic [OT_ADR_W-1:0] OT_ADR_CTRL = 12'h004;
  localparam logic [OT_ADR_W-1:0] OT_ADR_IRQ_EN = 12'h008;
  localparam logic [OT_ADR_W-1:0] OT_ADR_CMD = 12'h00C;
  localparam logic [OT_ADR_W-1:0] OT_ADR_STATUS = 12'h010;
  localparam logic [OT_ADR_W-1:0] OT_ADR_CAUSE = 12'h014;
  localparam logic [OT_ADR_W-1:0] OT_ADR_LIVE = 12'h018;
  localparam logic [OT_ADR_W-1:0] OT_ADR_FIRST = 12'h01C;
  localparam logic [OT_ADR_W-1:0] OT_ADR_TRIP_CNT = 12'h020;
  // Arrays: CH_CFG[c] at OT_ADR_CH_CFG + 4c, BLANK_LEN[w] at
  // OT_ADR_BLANK_LEN + 4w; each array occupies a 32-byte slot.
  localparam logic [OT_ADR_W-1:0] OT_ADR_CH_CFG = 12'h040;
  localparam logic [OT_ADR_W-1:0] OT_ADR_BLANK_LEN = 12'h080;
  localparam int unsigned OT_ARRAY_IDX_W = 3;

  localparam logic [31:0] OT_ID_VALUE = 32'h4F54_0100;

  // CTRL fields.
  localparam int unsigned OT_CTRL_EXT_EN = 0;
  localparam int unsigned OT_CTRL_EXT_MODE = 1;

  // CMD fields (byte lane 0).
  localparam int unsigned OT_CMD_CLEAR = 0;
  localparam int unsigned OT_CMD_FORCE = 1;
  localparam int unsigned OT_CMD_CNT_CLR = 2;

  // STATUS fields.
  localparam int unsigned OT_STATUS_TRIP = 0;
  localparam int unsigned OT_STATUS_LATCHED = 1;
  localparam int unsigned OT_STATUS_CBC = 2;
  localparam int unsigned OT_STATUS_ACTIVE = 3;
  localparam int unsigned OT_STATUS_CLR_REFUSED = 4;
  localparam int unsigned OT_STATUS_OPEN_LSB = 16;

  // Cause bits of CAUSE, LIVE and IRQ_EN: channels from bit 0, then these.
  localparam int unsigned OT_REG_CAUSE_EXT = 8;
  localparam int unsigned OT_REG_CAUSE_FORCE = 9;

  // CH_CFG fields.
  localparam int unsigned OT_CH_EN = 0;
  localparam int unsigned OT_CH_POL = 1;
  localparam int unsigned OT_CH_MODE = 2;
  localparam int unsigned OT_CH_FILT_LSB = 8;
  localparam int unsigned OT_CH_MASK_LSB = 16;

  // Trip modes of CH_CFG.MODE and CTRL.EXT_MODE.
  localparam logic OT_MODE_LATCHED = 1'b0;
  localparam logic OT_MODE_CBC = 1'b1;

endpackage
