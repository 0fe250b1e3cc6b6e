// ribbon-trace top level: a passive analyzer of the motor-drive host bus,
// read out over a 32-bit Wishbone B4 classic slave. Parameter checks and the
// wiring of the units only; doc/spec.rst describes every unit.
module ribbon_trace
  import rt_pkg::*;
#(
    parameter int unsigned DATA_W = 16,
    parameter int unsigned ADDR_W = 4,
    parameter int unsigned DEPTH  = 64,
    parameter int unsigned TS_W   = 16,
    parameter int unsigned TCNT_W = 8
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    // host bus, observed only
    input  logic                i_bus_cs_n,
    input  logic                i_bus_rd_n,
    input  logic [DATA_W/8-1:0] i_bus_wr_n,
    input  logic                i_bus_rdy_n,
    input  logic [  ADDR_W-1:0] i_bus_addr,
    input  logic [  DATA_W-1:0] i_bus_data,
    // overcurrent comparator, asynchronous
    input  logic                i_trip,
    // Wishbone B4 classic slave
    input  logic                i_wb_cyc,
    input  logic                i_wb_stb,
    input  logic                i_wb_we,
    input  logic [        11:2] i_wb_adr,
    input  logic [         3:0] i_wb_sel,
    input  logic [        31:0] i_wb_dat,
    output logic [        31:0] o_wb_dat,
    output logic                o_wb_ack,
    output logic                o_wb_err,
    output logic                o_irq,
    output logic                o_trig
);

  localparam int unsigned LANES = DATA_W / 8;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned WCNT_W = (TCNT_W > WCNT_W_MIN) ? TCNT_W : WCNT_W_MIN;
  localparam int unsigned REC_W = 13 + LANES + ADDR_W + DATA_W + TS_W;

  // Parameter ranges (doc/spec.rst, Parameters).
  if (!(DATA_W == 8 || DATA_W == 16 || DATA_W == 32)) begin : g_bad_data_w
    $fatal(1, "ribbon_trace: DATA_W must be 8, 16 or 32, not %0d", DATA_W);
  end
  if (ADDR_W < 1 || ADDR_W > ADDR_W_MAX) begin : g_bad_addr_w
    $fatal(1, "ribbon_trace: ADDR_W must be 1 to 16, not %0d", ADDR_W);
  end
  if (DEPTH < 16 || DEPTH > DEPTH_MAX || (DEPTH & (DEPTH - 1)) != 0) begin : g_bad_depth
    $fatal(1, "ribbon_trace: DEPTH must be a power of two from 16 to 128, not %0d", DEPTH);
  end
  if (TS_W < 8 || TS_W > TS_W_MAX) begin : g_bad_ts_w
    $fatal(1, "ribbon_trace: TS_W must be 8 to 24, not %0d", TS_W);
  end
  if (TCNT_W < 4 || TCNT_W > CNT_W_MAX) begin : g_bad_tcnt_w
    $fatal(1, "ribbon_trace: TCNT_W must be 4 to 12, not %0d", TCNT_W);
  end

  // Registered pin samples, active high.
  logic                     pin_cs;
  logic                     pin_rd;
  logic        [ LANES-1:0] pin_wr;
  logic                     pin_wait;
  logic        [ADDR_W-1:0] pin_addr;
  logic        [DATA_W-1:0] pin_data;
  logic                     trip_evt;

  // Decoder and checker.
  logic        [WCNT_W-1:0] live_run;
  logic                     timeout;
  logic                     desc_valid;
  cycle_desc_t              desc;
  logic                     dec_idle;
  logic                     cyc_valid;
  rec_t                     cyc_rec;

  // Configuration and commands from the registers.
  limits_t                  limits;
  trig_cfg_t                trig_cfg;
  logic        [ PTR_W-1:0] pre_depth;
  post_cfg_t                post_cfg;
  logic                     cmd_arm;
  logic                     cmd_stop;
  logic                     cmd_force;

  // Record path.
  logic        [ SRC_N-1:0] src_valid;
  rec_t        [ SRC_N-1:0] src_rec;
  logic                     trig_fired;
  logic                     seq_armed;
  logic        [SLOT_N-1:0] slot_valid;
  rec_t        [SLOT_N-1:0] slot_rec;
  logic                     fifo_valid;
  rec_t                     fifo_rec;
  logic                     fifo_pop;
  logic        [       2:0] fifo_level;

  // Buffer and capture status.
  logic                     ram_we;
  logic        [ PTR_W-1:0] ram_waddr;
  logic        [ REC_W-1:0] ram_wdata;
  logic        [ PTR_W-1:0] ram_raddr;
  logic        [ REC_W-1:0] ram_rdata;
  logic        [ PTR_W-1:0] rd_index;
  rec_t                     rd_rec;
  cap_state_e               cap_state;
  logic                     capturing;
  logic                     triggered;
  logic        [   PTR_W:0] held;
  logic        [ PTR_W-1:0] trig_index;
  logic                     evt_trig;
  logic                     evt_done;

  // Wishbone slave to register file.
  logic                     req_valid;
  logic                     req_we;
  logic        [      11:2] req_adr;
  logic                     req_err;
  logic        [      31:0] req_rdata;
  logic                     wr_valid;
  logic        [      11:2] wr_adr;
  logic        [       3:0] wr_sel;
  logic        [      31:0] wr_dat;

  rt_pin_frontend #(
      .DATA_W(DATA_W),
      .ADDR_W(ADDR_W)
  ) u_pin_frontend (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_bus_cs_n (i_bus_cs_n),
      .i_bus_rd_n (i_bus_rd_n),
      .i_bus_wr_n (i_bus_wr_n),
      .i_bus_rdy_n(i_bus_rdy_n),
      .i_bus_addr (i_bus_addr),
      .i_bus_data (i_bus_data),
      .i_trip     (i_trip),
      .o_cs       (pin_cs),
      .o_rd       (pin_rd),
      .o_wr       (pin_wr),
      .o_wait     (pin_wait),
      .o_addr     (pin_addr),
      .o_data     (pin_data),
      .o_trip_evt (trip_evt)
  );

  rt_cycle_decoder #(
      .DATA_W(DATA_W),
      .ADDR_W(ADDR_W),
      .TCNT_W(TCNT_W)
  ) u_cycle_decoder (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cs        (pin_cs),
      .i_rd        (pin_rd),
      .i_wr        (pin_wr),
      .i_wait      (pin_wait),
      .i_addr      (pin_addr),
      .i_data      (pin_data),
      .i_timeout   (timeout),
      .o_live_run  (live_run),
      .o_desc_valid(desc_valid),
      .o_desc      (desc),
      .o_idle      (dec_idle)
  );

  rt_timing_checker #(
      .DATA_W(DATA_W),
      .TCNT_W(TCNT_W)
  ) u_timing_checker (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_limits    (limits),
      .i_live_run  (live_run),
      .o_timeout   (timeout),
      .i_desc_valid(desc_valid),
      .i_desc      (desc),
      .o_cyc_valid (cyc_valid),
      .o_cyc_rec   (cyc_rec)
  );

  rt_trigger #(
      .DATA_W(DATA_W),
      .ADDR_W(ADDR_W)
  ) u_trigger (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_arm      (cmd_arm),
      .i_capturing(capturing),
      .i_cfg      (trig_cfg),
      .i_cyc_valid(cyc_valid),
      .i_cyc_rec  (cyc_rec),
      .i_trip_evt (trip_evt),
      .i_force    (cmd_force),
      .o_valid    (src_valid),
      .o_rec      (src_rec),
      .o_trig     (o_trig),
      .o_fired    (trig_fired),
      .o_seq_armed(seq_armed)
  );

  rt_stamper #(
      .TS_W(TS_W)
  ) u_stamper (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_arm      (cmd_arm),
      .i_capturing(capturing),
      .i_valid    (src_valid),
      .i_rec      (src_rec),
      .o_valid    (slot_valid),
      .o_rec      (slot_rec)
  );

  rt_rec_fifo u_rec_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(cmd_arm),
      .i_push (slot_valid),
      .i_rec  (slot_rec),
      .o_valid(fifo_valid),
      .o_rec  (fifo_rec),
      .i_pop  (fifo_pop),
      .o_level(fifo_level)
  );

  rt_capture_ctrl #(
      .DATA_W(DATA_W),
      .ADDR_W(ADDR_W),
      .DEPTH (DEPTH),
      .TS_W  (TS_W)
  ) u_capture_ctrl (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_arm       (cmd_arm),
      .i_stop      (cmd_stop),
      .i_pre_depth (pre_depth),
      .i_post_cfg  (post_cfg),
      .i_fifo_valid(fifo_valid),
      .i_fifo_rec  (fifo_rec),
      .o_fifo_pop  (fifo_pop),
      .o_ram_we    (ram_we),
      .o_ram_waddr (ram_waddr),
      .o_ram_wdata (ram_wdata),
      .o_ram_raddr (ram_raddr),
      .i_ram_rdata (ram_rdata),
      .i_rd_index  (rd_index),
      .o_rd_rec    (rd_rec),
      .o_state     (cap_state),
      .o_capturing (capturing),
      .o_triggered (triggered),
      .o_held      (held),
      .o_trig_index(trig_index),
      .o_evt_trig  (evt_trig),
      .o_evt_done  (evt_done)
  );

  rt_flop_ram #(
      .WIDTH(REC_W),
      .DEPTH(DEPTH)
  ) u_flop_ram (
      .i_clk  (i_clk),
      .i_we   (ram_we),
      .i_waddr(ram_waddr),
      .i_wdata(ram_wdata),
      .i_raddr(ram_raddr),
      .o_rdata(ram_rdata)
  );

  rt_wb_slave u_wb_slave (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_wb_cyc   (i_wb_cyc),
      .i_wb_stb   (i_wb_stb),
      .i_wb_we    (i_wb_we),
      .i_wb_adr   (i_wb_adr),
      .i_wb_sel   (i_wb_sel),
      .i_wb_dat   (i_wb_dat),
      .o_wb_dat   (o_wb_dat),
      .o_wb_ack   (o_wb_ack),
      .o_wb_err   (o_wb_err),
      .o_req_valid(req_valid),
      .o_req_we   (req_we),
      .o_req_adr  (req_adr),
      .i_req_err  (req_err),
      .i_req_rdata(req_rdata),
      .o_wr_valid (wr_valid),
      .o_wr_adr   (wr_adr),
      .o_wr_sel   (wr_sel),
      .o_wr_dat   (wr_dat)
  );

  rt_regs #(
      .DATA_W(DATA_W),
      .ADDR_W(ADDR_W),
      .DEPTH (DEPTH),
      .TS_W  (TS_W),
      .TCNT_W(TCNT_W)
  ) u_regs (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_req_valid (req_valid),
      .i_req_we    (req_we),
      .i_req_adr   (req_adr),
      .o_req_err   (req_err),
      .o_req_rdata (req_rdata),
      .i_wr_valid  (wr_valid),
      .i_wr_adr    (wr_adr),
      .i_wr_sel    (wr_sel),
      .i_wr_dat    (wr_dat),
      .i_state     (cap_state),
      .i_capturing (capturing),
      .i_triggered (triggered),
      .i_held      (held),
      .i_trig_index(trig_index),
      .i_evt_trig  (evt_trig),
      .i_evt_done  (evt_done),
      .i_seq_armed (seq_armed),
      .o_rd_index  (rd_index),
      .i_rd_rec    (rd_rec),
      .i_stat_valid(src_valid[SRC_CYCLE]),
      .i_stat_viol (src_rec[SRC_CYCLE].viol),
      .o_arm       (cmd_arm),
      .o_stop      (cmd_stop),
      .o_force     (cmd_force),
      .o_pre_depth (pre_depth),
      .o_post_cfg  (post_cfg),
      .o_limits    (limits),
      .o_trig_cfg  (trig_cfg),
      .o_irq       (o_irq)
  );

`ifndef SYNTHESIS
  // Cross-unit invariants; each unit checks its own handshakes.
  // The FIFO never holds more than the worst-case three records.
  a_fifo_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fifo_level <= 3'd3);
  // A record is only written while capturing.
  a_write_capturing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ram_we |-> capturing);
  // The decoder is idle one clock after an idle sample.
  a_dec_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!pin_cs && !pin_rd && pin_wr == '0) |=> dec_idle);
  // The trigger fires at most once per arm.
  a_fire_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (trig_fired && !cmd_arm) |=> !o_trig);
`endif

endmodule
