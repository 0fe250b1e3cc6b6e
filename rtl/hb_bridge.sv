// hb_bridge top level: a host-bus slave that masters Wishbone B4 classic.
// Parameter checks, the wiring of the units and the block-level assertions;
// doc/hb_bridge.rst describes every unit.
module hb_bridge
  import hb_pkg::*;
#(
    parameter int unsigned        DATA_W     = 16,
    parameter int unsigned        ADDR_W     = 4,
    parameter logic        [31:0] WB_BASE    = 32'h0000_0000,
    parameter int unsigned        WBUF_DEPTH = 2,
    parameter logic        [31:0] ERR_VALUE  = 32'hDEAD_BEEF
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    // host bus, slave side
    input  logic                i_hb_cs_n,
    input  logic                i_hb_rd_n,
    input  logic [DATA_W/8-1:0] i_hb_wr_n,
    input  logic [  ADDR_W-1:0] i_hb_addr,
    input  logic [  DATA_W-1:0] i_hb_data,
    output logic                o_hb_rdy_n,
    output logic [  DATA_W-1:0] o_hb_data,
    output logic                o_hb_data_oe,
    // Wishbone B4 classic master
    output logic                o_wb_cyc,
    output logic                o_wb_stb,
    output logic                o_wb_we,
    output logic [        29:0] o_wb_adr,
    output logic [         3:0] o_wb_sel,
    output logic [        31:0] o_wb_dat,
    input  logic [        31:0] i_wb_dat,
    input  logic                i_wb_ack,
    input  logic                i_wb_err,
    input  logic [         7:0] i_wb_timeout,
    // error status
    output logic [         3:0] o_err_cause,
    output logic [        31:0] o_err_addr,
    output logic [        15:0] o_bad_cycles,
    output logic                o_irq,
    input  logic                i_err_clr
);

  localparam bit POSTED = (WBUF_DEPTH != 0);
  localparam int unsigned ENTRIES = POSTED ? WBUF_DEPTH : 1;

  // Parameter ranges (doc/hb_bridge.rst, Parameters).
  if (!(DATA_W == 8 || DATA_W == 16 || DATA_W == 32)) begin : g_bad_data_w
    $fatal(1, "hb_bridge: DATA_W must be 8, 16 or 32, not %0d", DATA_W);
  end
  if (ADDR_W < 1 || ADDR_W > HB_ADDR_W_MAX) begin : g_bad_addr_w
    $fatal(1, "hb_bridge: ADDR_W must be 1 to 16, not %0d", ADDR_W);
  end
  if (WB_BASE[1:0] != 2'b00) begin : g_bad_wb_base
    $fatal(1, "hb_bridge: WB_BASE must be 4-byte aligned, not 32'h%08h", WB_BASE);
  end
  if (WBUF_DEPTH > HB_WBUF_DEPTH_MAX) begin : g_bad_wbuf_depth
    $fatal(1, "hb_bridge: WBUF_DEPTH must be 0 to 8, not %0d", WBUF_DEPTH);
  end

  logic                     req_valid;
  hb_req_t                  req;
  logic                     req_ready;
  hb_req_t                  head;
  logic    [HB_COUNT_W-1:0] queue_count;
  logic                     queue_next_valid;
  logic                     acc_end;
  logic                     acc_end_err;
  logic                     acc_end_tmo;
  logic                     bad;
  logic    [          31:0] bad_badr;

  hb_host #(
      .DATA_W   (DATA_W),
      .ADDR_W   (ADDR_W),
      .WB_BASE  (WB_BASE),
      .POSTED   (POSTED),
      .ERR_VALUE(ERR_VALUE)
  ) u_host (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_hb_cs_n   (i_hb_cs_n),
      .i_hb_rd_n   (i_hb_rd_n),
      .i_hb_wr_n   (i_hb_wr_n),
      .i_hb_addr   (i_hb_addr),
      .i_hb_data   (i_hb_data),
      .o_hb_rdy_n  (o_hb_rdy_n),
      .o_hb_data   (o_hb_data),
      .o_hb_data_oe(o_hb_data_oe),
      .o_req_valid (req_valid),
      .o_req       (req),
      .i_req_ready (req_ready),
      .i_end       (acc_end),
      .i_end_we    (head.we),
      .i_end_fail  (acc_end_err || acc_end_tmo),
      .i_end_dat   (i_wb_dat),
      .o_bad       (bad),
      .o_bad_badr  (bad_badr)
  );

  hb_wbuf #(
      .ENTRIES(ENTRIES)
  ) u_wbuf (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_in_valid  (req_valid),
      .i_in_req    (req),
      .o_in_ready  (req_ready),
      .o_head      (head),
      .o_count     (queue_count),
      .o_next_valid(queue_next_valid),
      .i_pop       (acc_end)
  );

  hb_wb_master u_master (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (queue_next_valid),
      .i_head      (head),
      .o_wb_cyc    (o_wb_cyc),
      .o_wb_stb    (o_wb_stb),
      .o_wb_we     (o_wb_we),
      .o_wb_adr    (o_wb_adr),
      .o_wb_sel    (o_wb_sel),
      .o_wb_dat    (o_wb_dat),
      .i_wb_ack    (i_wb_ack),
      .i_wb_err    (i_wb_err),
      .i_wb_timeout(i_wb_timeout),
      .o_end       (acc_end),
      .o_end_err   (acc_end_err),
      .o_end_tmo   (acc_end_tmo)
  );

  hb_err u_err (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_end       (acc_end),
      .i_end_we    (head.we),
      .i_end_err   (acc_end_err),
      .i_end_tmo   (acc_end_tmo),
      .i_end_badr  (head.badr),
      .i_bad       (bad),
      .i_bad_badr  (bad_badr),
      .i_clr       (i_err_clr),
      .o_cause     (o_err_cause),
      .o_addr      (o_err_addr),
      .o_bad_cycles(o_bad_cycles),
      .o_irq       (o_irq)
  );

`ifndef SYNTHESIS
  // One Wishbone access per accepted request and none without one: requests
  // accepted minus accesses started is what the queue holds not yet started.
  logic [31:0] accepted_cnt_r;
  logic [31:0] started_cnt_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      accepted_cnt_r <= '0;
      started_cnt_r  <= '0;
    end else begin
      accepted_cnt_r <= accepted_cnt_r + 32'(req_valid && req_ready);
      started_cnt_r  <= started_cnt_r + 32'(!o_wb_cyc && queue_next_valid);
    end
  end

  a_one_access_per_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (accepted_cnt_r - started_cnt_r) == (32'(queue_count) - 32'(o_wb_cyc)));
  a_no_access_outside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wb_cyc |-> (queue_count != '0));
  // The access's fields are stable while CYC is high.
  a_access_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wb_cyc && !acc_end |=> $stable(
      {o_wb_we, o_wb_adr, o_wb_sel, o_wb_dat}
  ));

  // Bound on a host cycle (doc/hb_bridge.rst, Bound on a host cycle), counted
  // at the pins as the host sees them: at each edge the strobe sample and the
  // rdy_n of the clock before. N is taken in the clock the first strobe
  // sample is seen; T_eff is the largest effective timeout since reset.
  logic        pin_strobe;
  logic        pin_strobe_prev_r;
  logic        first_seen_r;
  logic        released_r;
  logic [31:0] waits_r;
  logic [31:0] ahead_r;
  logic [31:0] tmo_max_r;
  logic [31:0] tmo_max_now;
  logic [31:0] bound;

  assign pin_strobe = !i_hb_rd_n || (i_hb_wr_n != '1);
  assign tmo_max_now = (32'(hb_tmo_eff(
      i_wb_timeout
  )) > tmo_max_r) ? 32'(hb_tmo_eff(
      i_wb_timeout
  )) : tmo_max_r;
  assign bound = (ahead_r + 1) * (tmo_max_r + 2) + 1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pin_strobe_prev_r <= 1'b0;
      first_seen_r      <= 1'b0;
      released_r        <= 1'b0;
      waits_r           <= '0;
      ahead_r           <= '0;
      tmo_max_r         <= '0;
    end else begin
      pin_strobe_prev_r <= pin_strobe;
      tmo_max_r         <= tmo_max_now;
      first_seen_r      <= pin_strobe && !pin_strobe_prev_r;
      if (pin_strobe && !pin_strobe_prev_r) begin
        released_r <= !o_hb_rdy_n;
        waits_r    <= 32'(o_hb_rdy_n);
        ahead_r    <= ENTRIES + 1;
      end else if (pin_strobe) begin
        if (!o_hb_rdy_n) released_r <= 1'b1;
        if (o_hb_rdy_n && !released_r) waits_r <= waits_r + 1;
      end
      // The bridge sees the first strobe sample one clock after the pins.
      if (first_seen_r) begin
        ahead_r <= 32'(queue_count) + 32'(u_host.state_r == HOST_ISSUE);
      end
    end
  end

  a_host_cycle_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) waits_r <= bound);
  // Once released, rdy_n stays low until the strobe ends.
  a_rdy_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pin_strobe && released_r && !(pin_strobe && !pin_strobe_prev_r) |-> !o_hb_rdy_n);
  // rdy_n is at wait at the first sample of every strobe after a gap.
  a_rdy_wait_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pin_strobe && !pin_strobe_prev_r && $past(
      i_rst_n
  ) |-> o_hb_rdy_n);
`endif

endmodule
