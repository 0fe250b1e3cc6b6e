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

  localparam int unsigned LANES = DATA_W / 8;
  // Level of an active-low control pin when it is inactive.
  localparam logic PIN_INACTIVE_N = 1'b1;
  // Level of i_trip while reset holds the synchronizer.
  localparam logic TRIP_RESET_VAL = 1'b0;

  // Pins are registered as they arrive (active low) so that each input goes
  // straight into its flop; the inversion sits after the register.
  logic              cs_n_r;
  logic              rd_n_r;
  logic [ LANES-1:0] wr_n_r;
  logic              rdy_n_r;
  logic [ADDR_W-1:0] addr_r;
  logic [DATA_W-1:0] data_r;

  // Trip path: synchronizer output, its previous value and the event flop.
  logic              trip_sync;
  logic              trip_prev_r;
  logic              trip_evt_r;
  logic              trip_evt_nxt;

  // Control pins reset to inactive. Ready inactive is rdy_n high, so o_wait
  // is high in reset; with every strobe inactive no wait state is counted.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cs_n_r  <= PIN_INACTIVE_N;
      rd_n_r  <= PIN_INACTIVE_N;
      wr_n_r  <= {LANES{PIN_INACTIVE_N}};
      rdy_n_r <= PIN_INACTIVE_N;
    end else begin
      cs_n_r  <= i_bus_cs_n;
      rd_n_r  <= i_bus_rd_n;
      wr_n_r  <= i_bus_wr_n;
      rdy_n_r <= i_bus_rdy_n;
    end
  end

  // Address and data are payload, qualified by the control pins: not reset.
  always_ff @(posedge i_clk) begin
    addr_r <= i_bus_addr;
    data_r <= i_bus_data;
  end

  rt_sync_2ff #(
      .RESET_VAL(TRIP_RESET_VAL)
  ) u_sync_trip (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (i_trip),
      .o_q    (trip_sync)
  );

  // Rising edge of the synchronized level, registered: one pulse per edge,
  // high in the clock after the synchronizer first shows the new level.
  assign trip_evt_nxt = trip_sync && !trip_prev_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trip_prev_r <= TRIP_RESET_VAL;
      trip_evt_r  <= 1'b0;
    end else begin
      trip_prev_r <= trip_sync;
      trip_evt_r  <= trip_evt_nxt;
    end
  end

  assign o_cs       = !cs_n_r;
  assign o_rd       = !rd_n_r;
  assign o_wr       = ~wr_n_r;
  assign o_wait     = rdy_n_r;
  assign o_addr     = addr_r;
  assign o_data     = data_r;
  assign o_trip_evt = trip_evt_r;

`ifndef SYNTHESIS
  // The edge detect gives one-clock pulses, never two in a row.
  a_trip_evt_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_trip_evt |=> !o_trip_evt);
  // Every rise of the synchronized level gives its event in the next clock,
  // and an event stands on a level that is high.
  a_trip_rise_evt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (trip_sync && !trip_prev_r) |=> o_trip_evt);
  a_trip_evt_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_trip_evt |-> trip_prev_r);
  // Reset leaves the control pins inactive and no trip event; checked
  // through reset, so no disable iff here.
  a_reset_inactive :
  assert property (@(posedge i_clk)
    !i_rst_n |=> (!o_cs && !o_rd && (o_wr == '0) && o_wait && !o_trip_evt));
`endif

endmodule
