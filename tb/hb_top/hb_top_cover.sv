// Cover points of the hb_bridge test plan, bound into every hb_bridge of the
// top-level bench; each is a cover property whose count lands in the
// coverage data (make coverage counts the bins from there).
module hb_top_cover
  import hb_pkg::*;
/* verilator tracing_off */
#(
    parameter  int unsigned DATA_W     = 16,
    parameter  int unsigned ADDR_W     = 4,
    parameter  int unsigned WBUF_DEPTH = 2,
    localparam int unsigned LANES      = DATA_W / 8,
    localparam bit          POSTED     = (WBUF_DEPTH != 0),
    localparam int unsigned ENTRIES    = POSTED ? WBUF_DEPTH : 1
) (
    input logic                              i_clk,
    input logic                              i_rst_n,
    input logic                              i_hb_cs_n,
    input logic                              i_hb_rd_n,
    input logic           [       LANES-1:0] i_hb_wr_n,
    input logic           [      ADDR_W-1:0] i_hb_addr,
    input logic                              i_hb_rdy_n,
    input logic                              i_wb_cyc,
    input logic                              i_wb_we,
    input logic                              i_wb_ack,
    input logic                              i_wb_err,
    input logic           [ HB_TMO_IN_W-1:0] i_wb_timeout,
    input logic           [  HB_CAUSE_W-1:0] i_err_cause,
    input logic           [HB_BAD_CNT_W-1:0] i_bad_cycles,
    input logic                              i_irq,
    input logic                              i_err_clr,
    input hb_host_state_e                    i_host_state,
    input logic           [  HB_COUNT_W-1:0] i_queue_count,
    input logic                              i_req_valid,
    input logic                              i_req_we
);

  // Byte offsets a host address can have in the word: multiples of LANES,
  // fewer when the host address space is smaller than a word.
  localparam int unsigned OFF_END = ((LANES << ADDR_W) < 4) ? (LANES << ADDR_W) : 4;
  localparam logic [HB_TMO_W-1:0] TMO_LONGEST = HB_TMO_W'(256);

  function automatic bit off_exists(input int unsigned lane_off);
    return (lane_off % LANES == 0) && (lane_off < OFF_END);
  endfunction

  // The bins follow the specification's view of the pins rather than the
  // host unit's internals: the pins are registered here once more, with the
  // same reset, so that a decode is the one the specification defines.
  logic                   cs_r;
  logic                   rd_r;
  logic [      LANES-1:0] wr_r;
  logic [     ADDR_W-1:0] addr_r;
  logic                   strobe;
  // The strobe of the cycle the host unit took is still on.
  logic                   own_strobe_r;
  logic                   first;
  logic                   bad_cycle;
  logic                   good_cycle;
  logic [            1:0] off;
  // The access as the Wishbone pins show it: CYC clocks before this one, and
  // the timeout taken in the clock before CYC rose.
  logic [   HB_TMO_W-1:0] acc_wait_r;
  logic [HB_TMO_IN_W-1:0] tmo_prev_r;
  logic [   HB_TMO_W-1:0] acc_teff;
  logic [   HB_TMO_W-1:0] acc_teff_r;
  logic                   acc_ack;
  logic                   acc_err;
  logic                   acc_tmo;
  logic                   acc_fail;
  logic                   acc_end;
  logic                   status_clear;
  // The status outputs and reset of the clock before, for their edges.
  logic [ HB_CAUSE_W-1:0] cause_prev_r;
  logic                   irq_prev_r;
  logic                   rst_n_prev_r;
  // Power-on state is random: reset bins count only after the first reset
  // has been released.
  logic                   reset_seen_r;
  initial reset_seen_r = 1'b0;
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      reset_seen_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cs_r         <= 1'b0;
      rd_r         <= 1'b0;
      wr_r         <= '0;
      own_strobe_r <= 1'b0;
    end else begin
      cs_r <= !i_hb_cs_n;
      rd_r <= !i_hb_rd_n;
      wr_r <= ~i_hb_wr_n;
      // A strobe that begins while the host unit is busy is not the cycle's.
      if (first) own_strobe_r <= 1'b1;
      else if (!strobe) own_strobe_r <= 1'b0;
    end
    addr_r <= i_hb_addr;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_wb_cyc) begin
      acc_wait_r <= '0;
    end else if (acc_wait_r != '1) begin
      acc_wait_r <= acc_wait_r + 1'b1;
    end
    tmo_prev_r <= i_wb_timeout;
    acc_teff_r <= acc_teff;
  end

  always_ff @(posedge i_clk) begin
    cause_prev_r <= i_err_cause;
    irq_prev_r   <= i_irq;
    rst_n_prev_r <= i_rst_n;
  end

  always_comb begin
    strobe       = rd_r || (wr_r != '0);
    // A host cycle is decoded from the sample the host unit sees in IDLE.
    first        = (i_host_state == HOST_IDLE) && strobe;
    bad_cycle    = first && (!cs_r || (rd_r && (wr_r != '0)));
    good_cycle   = first && !bad_cycle;
    off          = 2'(32'(addr_r) * LANES);
    // CYC drops between accesses, so a CYC clock after a low one starts one.
    acc_teff     = (acc_wait_r == '0) ? hb_tmo_eff(tmo_prev_r) : acc_teff_r;
    acc_ack      = i_wb_cyc && i_wb_ack && !i_wb_err;
    acc_err      = i_wb_cyc && i_wb_err;
    acc_tmo      = i_wb_cyc && !i_wb_ack && !i_wb_err && (acc_wait_r == acc_teff);
    acc_fail     = acc_err || acc_tmo;
    acc_end      = acc_ack || acc_fail;
    // No cause bit is set once this clock's clear has been applied: an event
    // now loads the first error's address.
    status_clear = (i_err_cause == '0) || i_err_clr;
  end

  // Host cycles, at their first strobe sample.
  c_cycle_read :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) first && cs_r && rd_r && (wr_r == '0));
  c_cycle_write_one_lane :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) first && cs_r && !rd_r && $onehot(wr_r));
  c_cycle_write_all_lanes :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) first && cs_r && !rd_r && (wr_r == '1));
  c_cycle_no_cs :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) first && !cs_r);
  // With chip select, so that only the read-and-write rule makes it bad.
  c_cycle_rd_wr_both :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) first && cs_r && rd_r && (wr_r != '0));

  // Each byte offset of a good cycle's address in the word (the lanes its
  // SEL and read data take) that the build's addresses reach. One bin per
  // offset, written out: Verilator counts all iterations of a generate loop
  // as one cover point.
  c_lane_off0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) good_cycle && (off == 2'd0));
  if (off_exists(1)) begin : g_lane_off1
    c_lane_off1 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) good_cycle && (off == 2'd1));
  end
  if (off_exists(2)) begin : g_lane_off2
    c_lane_off2 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) good_cycle && (off == 2'd2));
  end
  if (off_exists(3)) begin : g_lane_off3
    c_lane_off3 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) good_cycle && (off == 2'd3));
  end

  // Host-unit states and transitions. ISSUE needs a queue that is full when
  // a request is offered, which only posted writes leave behind: with
  // WBUF_DEPTH 0 the one entry is free whenever the host unit is in IDLE.
  c_host_idle :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_host_state == HOST_IDLE);
  c_host_wait :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_host_state == HOST_WAIT);
  c_host_ready :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_host_state == HOST_READY);
  c_host_idle_to_wait :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_host_state == HOST_IDLE) ##1 (i_host_state == HOST_WAIT));
  c_host_idle_to_ready_bad :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    bad_cycle ##1 (i_host_state == HOST_READY));
  c_host_wait_to_ready :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_host_state == HOST_WAIT) ##1 (i_host_state == HOST_READY));
  c_host_wait_to_idle :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_host_state == HOST_WAIT) ##1 (i_host_state == HOST_IDLE));
  c_host_ready_to_idle :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_host_state == HOST_READY) ##1 (i_host_state == HOST_IDLE));
  if (POSTED) begin : g_posted_host
    c_host_issue :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) i_host_state == HOST_ISSUE);
    c_host_idle_to_issue :
    cover property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_host_state == HOST_IDLE) ##1 (i_host_state == HOST_ISSUE));
    c_host_idle_to_ready_posted :
    cover property (@(posedge i_clk) disable iff (!i_rst_n)
      good_cycle && (wr_r != '0) ##1 (i_host_state == HOST_READY));
    c_host_issue_to_wait :
    cover property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_host_state == HOST_ISSUE) ##1 (i_host_state == HOST_WAIT));
    c_host_issue_to_ready :
    cover property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_host_state == HOST_ISSUE) ##1 (i_host_state == HOST_READY));
    c_host_issue_to_idle :
    cover property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_host_state == HOST_ISSUE) ##1 (i_host_state == HOST_IDLE));
  end

  // Queue count 0 to ENTRIES, one bin per count (written out, as above).
  c_queue_count0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_queue_count == HB_COUNT_W'(0));
  c_queue_count1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_queue_count == HB_COUNT_W'(1));
  if (ENTRIES >= 2) begin : g_queue_count2
    c_queue_count2 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) i_queue_count == HB_COUNT_W'(2));
  end
  if (ENTRIES >= 3) begin : g_queue_count3
    c_queue_count3 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) i_queue_count == HB_COUNT_W'(3));
  end
  if (ENTRIES >= 4) begin : g_queue_count4
    c_queue_count4 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) i_queue_count == HB_COUNT_W'(4));
  end
  if (ENTRIES >= 5) begin : g_queue_count5
    c_queue_count5 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) i_queue_count == HB_COUNT_W'(5));
  end
  if (ENTRIES >= 6) begin : g_queue_count6
    c_queue_count6 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) i_queue_count == HB_COUNT_W'(6));
  end
  if (ENTRIES >= 7) begin : g_queue_count7
    c_queue_count7 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) i_queue_count == HB_COUNT_W'(7));
  end
  if (ENTRIES >= 8) begin : g_queue_count8
    c_queue_count8 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) i_queue_count == HB_COUNT_W'(8));
  end
  // Only posted writes stay in the queue while the host unit offers the next
  // request.
  if (POSTED) begin : g_posted_queue
    c_queue_full_write_offered :
    cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_req_valid && i_req_we && (i_queue_count == HB_COUNT_W'(ENTRIES)));
    c_queue_read_behind_writes :
    cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_req_valid && !i_req_we && (i_queue_count != '0));
  end else begin : g_not_posted_queue
    // No queue bin of this build looks at the offered request.
    logic unused_req;
    assign unused_req = ^{i_req_valid, i_req_we};
  end

  // How accesses end (ERR wins over a simultaneous ACK).
  c_end_ack_no_wait :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) acc_ack && (acc_wait_r == '0));
  c_end_ack_waited :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) acc_ack && (acc_wait_r != '0));
  c_end_err_read :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) acc_err && !i_wb_we);
  c_end_err_write :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) acc_err && i_wb_we);
  c_end_ack_err :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_wb_cyc && i_wb_ack && i_wb_err);
  c_end_tmo_read :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) acc_tmo && !i_wb_we);
  c_end_tmo_write :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) acc_tmo && i_wb_we);
  c_end_tmo_256 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) acc_tmo && (acc_wait_r == TMO_LONGEST));

  // Error status: each sticky cause bit rising, where the first address
  // comes from, coincident events, the interrupt's edges and the count at
  // its limit.
  c_err_cause_wr_err :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_err_cause[HB_CAUSE_WR_ERR] && !cause_prev_r[HB_CAUSE_WR_ERR]);
  c_err_cause_rd_err :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_err_cause[HB_CAUSE_RD_ERR] && !cause_prev_r[HB_CAUSE_RD_ERR]);
  c_err_cause_timeout :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_err_cause[HB_CAUSE_TIMEOUT] && !cause_prev_r[HB_CAUSE_TIMEOUT]);
  c_err_cause_bad_cycle :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_err_cause[HB_CAUSE_BAD_CYCLE] && !cause_prev_r[HB_CAUSE_BAD_CYCLE]);
  c_err_first_addr_access :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) acc_fail && status_clear);
  c_err_first_addr_bad :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) bad_cycle && !acc_fail && status_clear);
  c_err_access_and_bad :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) acc_fail && bad_cycle);
  c_err_clr_with_event :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_err_clr && (acc_fail || bad_cycle));
  c_err_irq_rise :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_irq && !irq_prev_r);
  // A fall by reset is not one by a clear.
  c_err_irq_fall :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) !i_irq && irq_prev_r && rst_n_prev_r);
  c_err_bad_saturated :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    bad_cycle && (i_bad_cycles == '1) && !i_err_clr);

  // rdy_n released for a read whose target had zero and more than two wait
  // states (the host then sees 3 + w); and a cycle abandoned: its strobe
  // ends while the host unit is in ISSUE or WAIT, before rdy_n is released.
  c_ready_read_wait0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_host_state == HOST_WAIT) && acc_end && !i_wb_we && (acc_wait_r == '0) ##1 !i_hb_rdy_n);
  c_ready_read_wait_gt2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_host_state == HOST_WAIT) && acc_end && !i_wb_we && (acc_wait_r > HB_TMO_W'(2)) ##1
      !i_hb_rdy_n);
  c_ready_abandoned :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    ((i_host_state == HOST_ISSUE) || (i_host_state == HOST_WAIT)) && !strobe && own_strobe_r);

  // Reset in the middle of a request.
  c_reset_in_wait :
  cover property (@(posedge i_clk) reset_seen_r && !i_rst_n && (i_host_state == HOST_WAIT));
  c_reset_cyc_high :
  cover property (@(posedge i_clk) reset_seen_r && !i_rst_n && i_wb_cyc);

endmodule

bind hb_bridge hb_top_cover #(
    .DATA_W    (DATA_W),
    .ADDR_W    (ADDR_W),
    .WBUF_DEPTH(WBUF_DEPTH)
) u_hb_cover (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_hb_cs_n    (i_hb_cs_n),
    .i_hb_rd_n    (i_hb_rd_n),
    .i_hb_wr_n    (i_hb_wr_n),
    .i_hb_addr    (i_hb_addr),
    .i_hb_rdy_n   (o_hb_rdy_n),
    .i_wb_cyc     (o_wb_cyc),
    .i_wb_we      (o_wb_we),
    .i_wb_ack     (i_wb_ack),
    .i_wb_err     (i_wb_err),
    .i_wb_timeout (i_wb_timeout),
    .i_err_cause  (o_err_cause),
    .i_bad_cycles (o_bad_cycles),
    .i_irq        (o_irq),
    .i_err_clr    (i_err_clr),
    .i_host_state (u_host.state_r),
    .i_queue_count(u_wbuf.count_r),
    .i_req_valid  (req_valid),
    .i_req_we     (req.we)
);
