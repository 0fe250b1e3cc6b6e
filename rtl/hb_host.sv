// hb_bridge host-side unit: pin registers, cycle detect and classification,
// byte address and lane steering, the request to the queue, rdy_n, the
// read-data register and the read-data output enable.
module hb_host
  import hb_pkg::*;
#(
    parameter int unsigned        DATA_W    = 16,
    parameter int unsigned        ADDR_W    = 4,
    parameter logic        [31:0] WB_BASE   = 32'h0000_0000,
    parameter bit                 POSTED    = 1'b1,
    parameter logic        [31:0] ERR_VALUE = 32'hDEAD_BEEF
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    // host-bus pins
    input  logic                   i_hb_cs_n,
    input  logic                   i_hb_rd_n,
    input  logic    [DATA_W/8-1:0] i_hb_wr_n,
    input  logic    [  ADDR_W-1:0] i_hb_addr,
    input  logic    [  DATA_W-1:0] i_hb_data,
    output logic                   o_hb_rdy_n,
    output logic    [  DATA_W-1:0] o_hb_data,
    output logic                   o_hb_data_oe,
    // request to the queue
    output logic                   o_req_valid,
    output hb_req_t                o_req,
    input  logic                   i_req_ready,
    // end of a Wishbone access
    input  logic                   i_end,
    input  logic                   i_end_we,
    input  logic                   i_end_fail,
    input  logic    [WB_DAT_W-1:0] i_end_dat,
    // bad host cycle, at its first strobe sample
    output logic                   o_bad,
    output logic    [        31:0] o_bad_badr
);

  localparam int unsigned LANES = DATA_W / 8;
  localparam int unsigned OFF_W = $clog2(LANES);
  localparam int unsigned COPIES = WB_DAT_W / DATA_W;

  if (!(DATA_W == 8 || DATA_W == 16 || DATA_W == 32)) begin : g_bad_data_w
    $fatal(1, "hb_host: DATA_W must be 8, 16 or 32, not %0d", DATA_W);
  end
  if (ADDR_W < 1 || ADDR_W > HB_ADDR_W_MAX) begin : g_bad_addr_w
    $fatal(1, "hb_host: ADDR_W must be 1 to 16, not %0d", ADDR_W);
  end
  if (WB_BASE[1:0] != 2'b00) begin : g_bad_wb_base
    $fatal(1, "hb_host: WB_BASE must be 4-byte aligned, not 32'h%08h", WB_BASE);
  end

  // Pin registers, active high. Strobes and chip select are control state;
  // address and data are not reset.
  logic                          cs_r;
  logic                          rd_r;
  logic           [   LANES-1:0] wr_r;
  logic           [  ADDR_W-1:0] addr_r;
  logic           [  DATA_W-1:0] data_r;

  logic                          strobe;
  logic                          strobe_pin;
  logic                          bad;
  logic                          start;

  // The request decoded from the current pin registers.
  hb_req_t                       live;
  logic           [         1:0] live_off;
  logic           [        31:0] live_hba;
  logic           [WB_SEL_W-1:0] live_lanes;

  hb_host_state_e                state_r;
  hb_host_state_e                state_nxt;
  // The strobe ended before rdy_n was released: the cycle is abandoned.
  logic                          gone_r;
  logic                          gone_nxt;
  logic                          gone_now;
  logic                          rdy_n_r;
  logic                          rdy_n_nxt;

  // The request of the current cycle, kept while it waits; data, not reset.
  hb_req_t                       cmd_r;
  hb_req_t                       cmd_nxt;
  logic           [  DATA_W-1:0] rd_data_r;
  logic           [  DATA_W-1:0] rd_data_nxt;
  logic           [  DATA_W-1:0] rd_lane;

  logic                          accepted;
  logic                          posted_req;
  logic                          answer;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cs_r <= 1'b0;
      rd_r <= 1'b0;
      wr_r <= '0;
    end else begin
      cs_r <= !i_hb_cs_n;
      rd_r <= !i_hb_rd_n;
      wr_r <= ~i_hb_wr_n;
    end
  end

  always_ff @(posedge i_clk) begin
    addr_r <= i_hb_addr;
    data_r <= i_hb_data;
  end

  always_comb begin
    strobe                = rd_r || (wr_r != '0);
    // The pins themselves, one clock ahead of the registers: rdy_n is back at
    // wait in the clock after the last strobe sample.
    strobe_pin            = !i_hb_rd_n || (i_hb_wr_n != '1);
    bad                   = !cs_r || (rd_r && (wr_r != '0));
    start                 = (state_r == HOST_IDLE) && strobe;

    // Byte address and lane steering (doc/hb_bridge.rst, Address and lane
    // steering); the base is 4-byte aligned, so the lane offset is the host's.
    live_hba              = 32'(addr_r) << OFF_W;
    live.badr             = WB_BASE + live_hba;
    live_off              = live.badr[1:0];
    live.we               = (wr_r != '0);
    // The host's lanes, zero-extended to the word before the shift.
    live_lanes            = '0;
    live_lanes[LANES-1:0] = live.we ? wr_r : '1;
    live.sel              = live_lanes << live_off;
    live.dat              = {COPIES{data_r}};
  end

  always_comb begin
    o_req_valid = (start && !bad) || (state_r == HOST_ISSUE);
    o_req       = (state_r == HOST_ISSUE) ? cmd_r : live;
    accepted    = o_req_valid && i_req_ready;
    posted_req  = POSTED && o_req.we;
    // Only a read, or any write when nothing is posted, is waited on; the
    // queue holds at most one of them.
    answer      = (state_r == HOST_WAIT) && i_end && (!POSTED || !i_end_we);
    gone_now    = gone_r || !strobe;

    state_nxt   = state_r;
    case (state_r)
      HOST_IDLE: begin
        if (start) begin
          if (bad) state_nxt = HOST_READY;
          else if (!accepted) state_nxt = HOST_ISSUE;
          else if (posted_req) state_nxt = HOST_READY;
          else state_nxt = HOST_WAIT;
        end
      end
      HOST_ISSUE: begin
        if (accepted) begin
          if (!posted_req) state_nxt = HOST_WAIT;
          else if (gone_now) state_nxt = HOST_IDLE;
          else state_nxt = HOST_READY;
        end
      end
      HOST_WAIT: begin
        if (answer) state_nxt = gone_now ? HOST_IDLE : HOST_READY;
      end
      HOST_READY: begin
        if (!strobe) state_nxt = HOST_IDLE;
      end
      default: state_nxt = HOST_IDLE;
    endcase

    gone_nxt = ((state_r == HOST_ISSUE) || (state_r == HOST_WAIT)) && gone_now;
    rdy_n_nxt = !((state_nxt == HOST_READY) && strobe_pin);

    cmd_nxt = (state_r == HOST_IDLE) ? live : cmd_r;

    // Read data: the addressed lanes of the answer, or the error value.
    rd_lane = i_end_dat[8*cmd_r.badr[1:0]+:DATA_W];
    rd_data_nxt = rd_data_r;
    if (answer && !cmd_r.we) begin
      rd_data_nxt = i_end_fail ? ERR_VALUE[DATA_W-1:0] : rd_lane;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= HOST_IDLE;
      gone_r  <= 1'b0;
      rdy_n_r <= 1'b1;
    end else begin
      state_r <= state_nxt;
      gone_r  <= gone_nxt;
      rdy_n_r <= rdy_n_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    cmd_r     <= cmd_nxt;
    rd_data_r <= rd_data_nxt;
  end

  assign o_hb_rdy_n   = rdy_n_r;
  assign o_hb_data    = rd_data_r;
  // Straight from the pins, so the pad never drives while the host may.
  assign o_hb_data_oe = !i_hb_cs_n && !i_hb_rd_n && (i_hb_wr_n == '1);
  assign o_bad        = start && bad;
  assign o_bad_badr   = live.badr;

`ifndef SYNTHESIS
  // rdy_n is low exactly while READY and the strobe is sampled active.
  a_rdy_n_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_hb_rdy_n == !((state_r == HOST_READY) && strobe));
  // Never released before the answer of a request that is waited on.
  a_no_early_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == HOST_WAIT) && !answer |=> o_hb_rdy_n && (state_r != HOST_READY));
  a_ready_from_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == HOST_WAIT) ##1 (state_r == HOST_READY) |-> $past(
      answer
  ));
  // READY is entered only by a bad cycle, an accepted posted write or an answer.
  a_ready_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r != HOST_READY) && (state_nxt == HOST_READY) |->
      (start && bad) || (accepted && posted_req) || answer);
  // A request is offered only at a good first strobe sample or while kept.
  a_req_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_req_valid |-> (state_r == HOST_ISSUE) || (start && !bad));
  // An offered request is held unchanged until accepted.
  a_req_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_req_valid && !i_req_ready |=> o_req_valid && $stable(
      o_req
  ));
  // One accept per request: an accepted request is not offered again.
  a_accept_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accepted |=> (state_r != HOST_ISSUE));
  a_bad_no_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_bad |-> !o_req_valid);
  // Read data is held while the host is being answered.
  a_data_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (state_r == HOST_READY) && $past(
      state_r == HOST_READY
  ) |-> $stable(
      o_hb_data
  ));
  a_oe_exact :
  assert property (@(posedge i_clk)
    o_hb_data_oe == (!i_hb_cs_n && !i_hb_rd_n && (i_hb_wr_n == '1)));
  // Exactly one accepted request per good host cycle and none for a bad one.
  logic cyc_good_r;
  logic cyc_accepted_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cyc_good_r     <= 1'b0;
      cyc_accepted_r <= 1'b0;
    end else if (start) begin
      cyc_good_r     <= !bad;
      cyc_accepted_r <= accepted;
    end else if (accepted) begin
      cyc_accepted_r <= 1'b1;
    end
  end

  a_accept_at_most_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r != HOST_IDLE) && cyc_accepted_r |-> !accepted);
  a_accept_per_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r != HOST_IDLE) && (state_nxt == HOST_IDLE) |->
      ((cyc_accepted_r || accepted) == cyc_good_r));
  a_sel_lanes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_req_valid |-> (o_req.sel != '0));
`endif

endmodule
