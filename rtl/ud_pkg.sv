// ud_port shared constants and types: parameter limits, opcodes, response
// heads, status codes, the ID word, the RX entry, the FSM states and the
// CRC-8 byte step (doc/ud_port.rst).
package ud_pkg;

  // Parameter limits (doc/ud_port.rst, Parameters).
  localparam int unsigned UD_CLK_DIV_MIN = 16;
  localparam int unsigned UD_CLK_DIV_MAX = 65535;
  localparam int unsigned UD_WR_WORDS_MAX = 32;
  localparam int unsigned UD_RX_DEPTH_MAX = 256;
  localparam int unsigned UD_TX_DEPTH_MIN = 2;
  localparam int unsigned UD_TX_DEPTH_MAX = 64;
  localparam int unsigned UD_WB_TIMEOUT_MAX = 65535;
  localparam int unsigned UD_GAP_BITS_MIN = 2;
  localparam int unsigned UD_GAP_BITS_MAX = 65535;

  // Counters sized for the largest divisor, timeout and gap.
  localparam int unsigned UD_CNT_W = 16;

  // Wishbone side: 32-bit data, byte address bits 31:2 on the bus.
  localparam int unsigned WB_DAT_W = 32;
  localparam int unsigned WB_SEL_W = 4;
  localparam int unsigned WB_ADR_W = 30;

  // Command opcodes; an executed command's response head echoes its opcode.
  localparam logic [7:0] UD_OP_READ = 8'h52;
  localparam logic [7:0] UD_OP_WRITE = 8'h57;
  localparam logic [7:0] UD_OP_PING = 8'h50;
  // Head of a rejected or aborted frame's response.
  localparam logic [7:0] UD_HEAD_REJECT = 8'h45;

  // Flags byte: byte selects, fixed-address bit, reserved bits.
  localparam int unsigned UD_FLAG_FIXED = 4;
  localparam int unsigned UD_FLAG_RSVD_LSB = 5;

  // Header bytes after the opcode: flags, count, four address bytes.
  localparam int unsigned UD_HDR_BYTES = 6;
  localparam logic [2:0] UD_HDR_FLAGS = 3'd0;
  localparam logic [2:0] UD_HDR_COUNT = 3'd1;
  localparam logic [2:0] UD_HDR_ADDR0 = 3'd2;
  localparam logic [2:0] UD_HDR_LAST = 3'(UD_HDR_BYTES - 1);

  // Response status codes.
  localparam logic [7:0] UD_ST_OK = 8'h00;
  localparam logic [7:0] UD_ST_WB_ERR = 8'h01;
  localparam logic [7:0] UD_ST_TIMEOUT = 8'h02;
  localparam logic [7:0] UD_ST_BAD_CRC = 8'h03;
  localparam logic [7:0] UD_ST_BAD_CMD = 8'h04;
  localparam logic [7:0] UD_ST_FRAMING = 8'h05;
  localparam logic [7:0] UD_ST_OVERRUN = 8'h06;
  localparam logic [7:0] UD_ST_BREAK = 8'h07;
  localparam logic [7:0] UD_ST_GAP = 8'h08;

  // Ping data: "UD", version 1.0.
  localparam logic [31:0] UD_ID = 32'h5544_0100;

  // CRC-8/ROHC: polynomial 0x07 processed LSB first (0xE0), init 0xFF.
  localparam logic [7:0] UD_CRC_INIT = 8'hFF;
  localparam logic [7:0] UD_CRC_POLY_REFL = 8'hE0;

  // The receiver's events, one RX FIFO entry each.
  typedef enum logic [1:0] {
    ENT_BYTE  = 2'b00,
    ENT_FE    = 2'b01,
    ENT_GAP   = 2'b10,
    ENT_BREAK = 2'b11
  } ud_kind_e;

  // ovr: entries were lost just before this one (RX FIFO full).
  typedef struct packed {
    logic       ovr;
    ud_kind_e   kind;
    logic [7:0] data;
  } ud_entry_t;

  localparam int unsigned UD_ENTRY_W = $bits(ud_entry_t);

  typedef enum logic [2:0] {
    RX_IDLE     = 3'd0,
    RX_START    = 3'd1,
    RX_DATA     = 3'd2,
    RX_STOP     = 3'd3,
    RX_STOP_LOW = 3'd4,
    RX_BREAK    = 3'd5
  } ud_rx_state_e;

  // Bit indices of a received frame: start, last data bit, stop, break check.
  localparam logic [3:0] UD_BIT_START = 4'd0;
  localparam logic [3:0] UD_BIT_D7 = 4'd8;
  localparam logic [3:0] UD_BIT_STOP = 4'd9;
  localparam logic [3:0] UD_BIT_BREAK = 4'd10;

  typedef enum logic {
    TX_IDLE = 1'b0,
    TX_SEND = 1'b1
  } ud_tx_state_e;

  typedef enum logic {
    WBM_IDLE   = 1'b0,
    WBM_ACCESS = 1'b1
  } ud_wbm_state_e;

  typedef enum logic [3:0] {
    CMD_IDLE       = 4'd0,
    CMD_HDR        = 4'd1,
    CMD_WDATA      = 4'd2,
    CMD_CRC        = 4'd3,
    CMD_DRAIN      = 4'd4,
    CMD_WB_REQ     = 4'd5,
    CMD_WB_WAIT    = 4'd6,
    CMD_RSP_HEAD   = 4'd7,
    CMD_RSP_DATA   = 4'd8,
    CMD_RSP_STATUS = 4'd9,
    CMD_RSP_INDEX  = 4'd10,
    CMD_RSP_CRC    = 4'd11
  } ud_cmd_state_e;

  typedef enum logic [1:0] {
    OP_READ  = 2'd0,
    OP_WRITE = 2'd1,
    OP_PING  = 2'd2
  } ud_op_e;

  // One CRC-8 step over a byte, LSB first.
  function automatic logic [7:0] ud_crc8(input logic [7:0] crc, input logic [7:0] data);
    logic [7:0] acc;
    acc = crc ^ data;
    for (int i = 0; i < 8; i++) begin
      acc = acc[0] ? ((acc >> 1) ^ UD_CRC_POLY_REFL) : (acc >> 1);
    end
    return acc;
  endfunction

endpackage
