// Register file: control, status, trigger, pre-trigger and limit registers,
// statistics, the buffer window and the interrupt.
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
    output logic       [PTR_W-1:0] o_rd_index,
    input  rec_t                   i_rd_rec,
    input  logic                   i_stat_valid,
    input  viol_t                  i_stat_viol,
    output logic                   o_arm,
    output logic                   o_stop,
    output logic                   o_force,
    output logic       [PTR_W-1:0] o_pre_depth,
    output limits_t                o_limits,
    output trig_cfg_t              o_trig_cfg,
    output logic                   o_irq
);
  // BODY
endmodule
