// Timing checker: compares each cycle's phase counts with the limits, raises
// the structural flags and registers the 9-bit violation code with the cycle.
module rt_timing_checker
  import rt_pkg::*;
#(
    parameter  int unsigned DATA_W = 16,
    parameter  int unsigned TCNT_W = 8,
    localparam int unsigned WCNT_W = (TCNT_W > WCNT_W_MIN) ? TCNT_W : WCNT_W_MIN
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  limits_t                  i_limits,
    input  logic        [WCNT_W-1:0] i_live_run,
    output logic                     o_timeout,
    input  logic                     i_desc_valid,
    input  cycle_desc_t              i_desc,
    output logic                     o_cyc_valid,
    output rec_t                     o_cyc_rec
);
  // BODY
endmodule
