// Cycle decoder: rebuilds every host-bus cycle from the registered pins,
// counts each phase in clocks and hands one descriptor a cycle to the checker.
module rt_cycle_decoder
  import rt_pkg::*;
#(
    parameter  int unsigned DATA_W = 16,
    parameter  int unsigned ADDR_W = 4,
    parameter  int unsigned TCNT_W = 8,
    localparam int unsigned LANES  = DATA_W / 8,
    localparam int unsigned WCNT_W = (TCNT_W > WCNT_W_MIN) ? TCNT_W : WCNT_W_MIN
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_cs,
    input  logic                     i_rd,
    input  logic        [ LANES-1:0] i_wr,
    input  logic                     i_wait,
    input  logic        [ADDR_W-1:0] i_addr,
    input  logic        [DATA_W-1:0] i_data,
    input  logic                     i_timeout,
    output logic        [WCNT_W-1:0] o_live_run,
    output logic                     o_desc_valid,
    output cycle_desc_t              o_desc,
    output logic                     o_idle
);
  // BODY
endmodule
