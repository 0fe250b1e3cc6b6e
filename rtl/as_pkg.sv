// as_adc_seq shared constants and types: parameter limits, widths, register
// offsets, field positions, reset values and the FSM states.
package as_pkg;

  // Parameter limits (doc/as_adc_seq.rst, Parameters).
  localparam int unsigned AS_SEQ_N_MAX = 16;
  localparam int unsigned AS_CS_N_MAX = 4;

  // Widths of the fixed fields.
  localparam int unsigned AS_IDX_W = 4;  // entry index
  localparam int unsigned AS_FRM_W = 5;  // frame index, 0 to AS_SEQ_N_MAX
  localparam int unsigned AS_CS_W = 2;  // chip-select index
  localparam int unsigned AS_RES_W = 16;  // result and window limits
  localparam int unsigned AS_WORD_W = 32;  // frame word and command word
  localparam int unsigned AS_DIV_W = 8;
  localparam int unsigned AS_TIME_W = 8;  // CS setup, hold, quiet
  localparam int unsigned AS_BITS_W = 6;  // FRAME_BITS, 8 to 32
  localparam int unsigned AS_EDGE_W = 7;  // SCLK edges of a frame, up to 64
  localparam int unsigned AS_RXCNT_W = 5;  // bits received so far, 0 to 31
  localparam int unsigned AS_DELAY_W = 16;
  localparam int unsigned AS_PRESCALE_W = 8;
  localparam int unsigned AS_SHIFT_W = 5;
  localparam int unsigned AS_WIDTH_W = 4;  // WIDTH - 1
  localparam int unsigned AS_CNT_W = 16;  // SEQ_COUNT, OVR_COUNT
  localparam int unsigned AS_CAUSE_W = 3;  // interrupt causes

  localparam logic [AS_BITS_W-1:0] AS_FRAME_BITS_MIN = 6'd8;
  localparam logic [AS_BITS_W-1:0] AS_FRAME_BITS_MAX = 6'd32;

  // Register byte offsets in the 4 KiB window.
  localparam logic [11:0] AS_OFF_ID = 12'h000;
  localparam logic [11:0] AS_OFF_CTRL = 12'h004;
  localparam logic [11:0] AS_OFF_START = 12'h008;
  localparam logic [11:0] AS_OFF_STATUS = 12'h00C;
  localparam logic [11:0] AS_OFF_IRQ_EN = 12'h010;
  localparam logic [11:0] AS_OFF_SEQ_CFG = 12'h014;
  localparam logic [11:0] AS_OFF_SPI_CFG = 12'h018;
  localparam logic [11:0] AS_OFF_SPI_TIME = 12'h01C;
  localparam logic [11:0] AS_OFF_DELAY = 12'h020;
  localparam logic [11:0] AS_OFF_FORMAT = 12'h024;
  localparam logic [11:0] AS_OFF_SEQ_COUNT = 12'h028;
  localparam logic [11:0] AS_OFF_OVR_COUNT = 12'h02C;
  localparam logic [11:0] AS_OFF_LIMIT_FLAGS = 12'h030;
  // Table entry k at AS_OFF_ENTRY + 16 k: CMD, CSSEL, WINDOW, then a hole.
  localparam logic [11:0] AS_OFF_ENTRY = 12'h100;
  localparam logic [1:0] AS_ENTRY_CMD = 2'd0;
  localparam logic [1:0] AS_ENTRY_CSSEL = 2'd1;
  localparam logic [1:0] AS_ENTRY_WINDOW = 2'd2;
  // Result k at AS_OFF_RESULT + 4 k.
  localparam logic [11:0] AS_OFF_RESULT = 12'h200;

  localparam logic [31:0] AS_ID_VALUE = 32'h4153_0100;

  // Field positions.
  localparam int unsigned AS_CTRL_TRIG_SEL_LSB = 0;
  localparam int unsigned AS_CTRL_PRESCALE_LSB = 8;
  localparam int unsigned AS_TRIG_ZERO = 0;
  localparam int unsigned AS_TRIG_PEAK = 1;
  localparam int unsigned AS_STATUS_DONE = 0;
  localparam int unsigned AS_STATUS_OVR = 1;
  localparam int unsigned AS_STATUS_LIMIT = 2;
  localparam int unsigned AS_STATUS_BUSY = 3;
  localparam int unsigned AS_SEQ_CFG_LEN_LSB = 0;
  localparam int unsigned AS_SEQ_CFG_PIPE = 8;
  localparam int unsigned AS_SPI_CFG_DIV_LSB = 0;
  localparam int unsigned AS_SPI_CFG_BITS_LSB = 8;
  localparam int unsigned AS_SPI_CFG_CPOL = 16;
  localparam int unsigned AS_SPI_CFG_CPHA = 17;
  localparam int unsigned AS_SPI_TIME_SETUP_LSB = 0;
  localparam int unsigned AS_SPI_TIME_HOLD_LSB = 8;
  localparam int unsigned AS_SPI_TIME_QUIET_LSB = 16;
  localparam int unsigned AS_FORMAT_SHIFT_LSB = 0;
  localparam int unsigned AS_FORMAT_WIDTH_LSB = 8;
  localparam int unsigned AS_WINDOW_HI_LSB = 16;

  // Reset values of the fields that are not zero.
  localparam logic [AS_BITS_W-1:0] AS_FRAME_BITS_RESET = 6'd16;
  localparam logic [AS_WIDTH_W-1:0] AS_WIDTH_M1_RESET = 4'd15;
  localparam logic [AS_RES_W-1:0] AS_WIN_LO_RESET = 16'h0000;
  localparam logic [AS_RES_W-1:0] AS_WIN_HI_RESET = 16'hFFFF;

  typedef enum logic [2:0] {
    SPI_IDLE  = 3'd0,
    SPI_SETUP = 3'd1,
    SPI_SHIFT = 3'd2,
    SPI_HOLD  = 3'd3,
    SPI_QUIET = 3'd4
  } as_spi_state_e;

  typedef enum logic [1:0] {
    SEQ_IDLE  = 2'd0,
    SEQ_DELAY = 2'd1,
    SEQ_RUN   = 2'd2
  } as_seq_state_e;

endpackage
