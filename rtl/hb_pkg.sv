// hb_bridge shared types: the request, the FSM states, the error-cause bit
// positions, the parameter limits and the timeout's effective value.
package hb_pkg;

  // Parameter limits (doc/hb_bridge.rst, Parameters).
  localparam int unsigned HB_ADDR_W_MAX = 16;
  localparam int unsigned HB_WBUF_DEPTH_MAX = 8;

  // Wishbone side: 32-bit data, byte address bits 31:2 on the bus.
  localparam int unsigned WB_DAT_W = 32;
  localparam int unsigned WB_SEL_W = 4;
  localparam int unsigned WB_ADR_W = 30;

  // Queue count port, wide enough for HB_WBUF_DEPTH_MAX entries.
  localparam int unsigned HB_COUNT_W = 4;

  // Timeout: an 8-bit input; 0 stands for the longest, 256 wait clocks.
  localparam int unsigned HB_TMO_IN_W = 8;
  localparam int unsigned HB_TMO_W = 9;

  // Error-cause bits.
  localparam int unsigned HB_CAUSE_W = 4;
  localparam int unsigned HB_CAUSE_WR_ERR = 0;
  localparam int unsigned HB_CAUSE_RD_ERR = 1;
  localparam int unsigned HB_CAUSE_TIMEOUT = 2;
  localparam int unsigned HB_CAUSE_BAD_CYCLE = 3;
  localparam int unsigned HB_BAD_CNT_W = 16;

  // One Wishbone request, as the host unit makes it and the queue holds it.
  typedef struct packed {
    logic                we;
    logic [31:0]         badr;  // Wishbone byte address
    logic [WB_SEL_W-1:0] sel;
    logic [WB_DAT_W-1:0] dat;
  } hb_req_t;

  typedef enum logic [1:0] {
    HOST_IDLE  = 2'd0,
    HOST_ISSUE = 2'd1,
    HOST_WAIT  = 2'd2,
    HOST_READY = 2'd3
  } hb_host_state_e;

  typedef enum logic {
    WBM_IDLE   = 1'b0,
    WBM_ACCESS = 1'b1
  } hb_wbm_state_e;

  // Wait clocks an access is given: the input, or 256 for an input of 0.
  function automatic logic [HB_TMO_W-1:0] hb_tmo_eff(input logic [HB_TMO_IN_W-1:0] tmo);
    return (tmo == '0) ? HB_TMO_W'(256) : HB_TMO_W'(tmo);
  endfunction

endpackage
