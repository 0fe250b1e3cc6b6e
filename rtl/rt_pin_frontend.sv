// Pin front end: one register stage on every host-bus pin (the bus is
// synchronous to i_clk), active-low pins turned active high, and i_trip
// through the synchronizer with a registered rising-edge detect.
module rt_pin_frontend #(
    parameter int unsigned DATA_W = 16,
    parameter int unsigned ADDR_W = 4
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_bus_cs_n,
    input  logic                i_bus_rd_n,
    input  logic [DATA_W/8-1:0] i_bus_wr_n,
    input  logic                i_bus_rdy_n,
    input  logic [  ADDR_W-1:0] i_bus_addr,
    input  logic [  DATA_W-1:0] i_bus_data,
    input  logic                i_trip,
    output logic                o_cs,
    output logic                o_rd,
    output logic [DATA_W/8-1:0] o_wr,
    output logic                o_wait,
    output logic [  ADDR_W-1:0] o_addr,
    output logic [  DATA_W-1:0] o_data,
    output logic                o_trip_evt
);
  // BODY
endmodule
