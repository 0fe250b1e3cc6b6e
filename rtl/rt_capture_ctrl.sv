// Capture control: arm / stop / trigger states, buffer pointers and the exact
// pre-trigger count; packs records into buffer words and translates readout
// indices to slots.
module rt_capture_ctrl
  import rt_pkg::*;
#(
    parameter  int unsigned DATA_W = 16,
    parameter  int unsigned ADDR_W = 4,
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned TS_W   = 16,
    localparam int unsigned LANES  = DATA_W / 8,
    localparam int unsigned PTR_W  = $clog2(DEPTH),
    localparam int unsigned REC_W  = 13 + LANES + ADDR_W + DATA_W + TS_W
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_arm,
    input  logic                   i_stop,
    input  logic       [PTR_W-1:0] i_pre_depth,
    input  logic                   i_fifo_valid,
    input  rec_t                   i_fifo_rec,
    output logic                   o_fifo_pop,
    output logic                   o_ram_we,
    output logic       [PTR_W-1:0] o_ram_waddr,
    output logic       [REC_W-1:0] o_ram_wdata,
    output logic       [PTR_W-1:0] o_ram_raddr,
    input  logic       [REC_W-1:0] i_ram_rdata,
    input  logic       [PTR_W-1:0] i_rd_index,
    output rec_t                   o_rd_rec,
    output cap_state_e             o_state,
    output logic                   o_capturing,
    output logic                   o_triggered,
    output logic       [  PTR_W:0] o_held,
    output logic       [PTR_W-1:0] o_trig_index,
    output logic                   o_evt_trig,
    output logic                   o_evt_done
);
  // BODY
endmodule
