// Trigger unit: source enables, trip alignment, Nth-event counter, FORCE,
// the trigger mark and o_trig. Emits the cycle, trip and force records.
module rt_trigger
  import rt_pkg::*;
#(
    parameter int unsigned DATA_W = 16,
    parameter int unsigned ADDR_W = 4
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_arm,
    input  logic                  i_capturing,
    input  trig_cfg_t             i_cfg,
    input  logic                  i_cyc_valid,
    input  rec_t                  i_cyc_rec,
    input  logic                  i_trip_evt,
    input  logic                  i_force,
    output logic      [SRC_N-1:0] o_valid,
    output rec_t      [SRC_N-1:0] o_rec,
    output logic                  o_trig,
    output logic                  o_fired
);
  // BODY
endmodule
