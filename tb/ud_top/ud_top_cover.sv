// Cover points of the ud_port test plan (doc/ud_port.rst, Test plan: cover
// points), bound into every ud_port of the benches; each is a cover property
// whose count lands in the coverage data (make coverage counts the bins).
module ud_top_cover
  import ud_pkg::*;
/* verilator tracing_off */
#(
    parameter int unsigned CLK_DIV  = 139,
    parameter int unsigned WR_WORDS = 16,
    parameter int unsigned RX_DEPTH = 80,
    parameter int unsigned TX_DEPTH = 32
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic                 i_rx,
    input logic                 i_tx,
    input logic                 i_wb_cyc,
    input logic                 i_wb_we,
    input logic          [29:0] i_wb_adr,
    input logic          [ 3:0] i_wb_sel,
    input logic                 i_wb_ack,
    input logic                 i_wb_err,
    input ud_rx_state_e         i_rx_state,
    input logic                 i_rx_valid,
    input ud_entry_t            i_rx_entry,
    input logic                 i_rx_ready,
    input logic                 i_rxf_pop,
    input ud_entry_t            i_rxf_entry,
    input logic                 i_rxf_ready,
    input logic                 i_rxf_valid,
    input logic                 i_txf_ready,
    input logic                 i_txf_valid,
    input logic                 i_txf_push,
    input logic          [ 7:0] i_txf_data,
    input ud_cmd_state_e        i_cmd_state,
    input logic          [ 7:0] i_flags,
    input logic          [ 7:0] i_cnt_m1,
    input logic          [ 7:0] i_word_idx,
    input logic                 i_req,
    input logic                 i_end,
    input logic                 i_end_err,
    input logic                 i_end_tmo,
    input logic          [15:0] i_wait
);

  // Clocks since the last good byte's entry, for a start edge right after a
  // stop sample; the status byte of a response, by the state that pushes it.
  logic          [15:0] since_byte_r;
  logic                 rx_was_idle_r;
  ud_rx_state_e         rx_state_r;
  ud_cmd_state_e        cmd_state_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_byte_r  <= '1;
      rx_was_idle_r <= 1'b1;
      rx_state_r    <= RX_IDLE;
      cmd_state_r   <= CMD_IDLE;
    end else begin
      if (i_rx_valid && i_rx_entry.kind == ENT_BYTE) since_byte_r <= '0;
      else if (since_byte_r != '1) since_byte_r <= since_byte_r + 1'b1;
      rx_was_idle_r <= (i_rx_state == RX_IDLE);
      rx_state_r    <= i_rx_state;
      cmd_state_r   <= i_cmd_state;
    end
  end

  logic taken;
  logic good;
  logic rsp_status;
  logic frame_start;
  assign taken = i_rxf_pop && i_rxf_valid;
  assign good = i_rxf_entry.kind == ENT_BYTE && !i_rxf_entry.ovr;
  assign rsp_status = i_txf_push && i_txf_ready && i_cmd_state == CMD_RSP_STATUS;

  // Receiver.
  c_rx_byte :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_rx_valid && i_rx_entry.kind == ENT_BYTE);
  c_rx_glitch :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) rx_state_r == RX_START &&
                  i_rx_state == RX_IDLE);
  c_rx_framing :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_rx_valid && i_rx_entry.kind == ENT_FE);
  c_rx_break :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_rx_valid && i_rx_entry.kind == ENT_BREAK);
  c_rx_gap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_rx_valid && i_rx_entry.kind == ENT_GAP);
  c_rx_entry_lost :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_rx_valid && !i_rx_ready);
  c_rx_ovr_carried :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_rx_valid && i_rx_ready && i_rx_entry.ovr);
  c_rx_back_to_back :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) rx_was_idle_r && i_rx_state != RX_IDLE &&
                  since_byte_r < 16'(CLK_DIV));

  // Opcodes, as the engine takes them in IDLE.
  c_op_read :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) taken && good && i_cmd_state == CMD_IDLE &&
                  i_rxf_entry.data == 8'h52);
  c_op_write :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) taken && good && i_cmd_state == CMD_IDLE &&
                  i_rxf_entry.data == 8'h57);
  c_op_ping :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) taken && good && i_cmd_state == CMD_IDLE &&
                  i_rxf_entry.data == 8'h50);
  c_op_unknown :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) taken && good && i_cmd_state == CMD_IDLE &&
                  i_rxf_entry.data != 8'h50 && i_rxf_entry.data != 8'h52 && i_rxf_entry.data != 8'h57);

  // Counts and address modes, at a run's first request.
  logic run_start;
  assign run_start = i_req && i_word_idx == 8'd0;
  c_count_1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) run_start && i_cnt_m1 == 8'd0);
  // A run of 256 words is a read: a write that long is a bad command.
  c_count_256_read :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) run_start && i_cnt_m1 == 8'hFF);
  c_count_wr_words :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_req && i_cnt_m1 == 8'(WR_WORDS - 1) &&
                  i_word_idx == 8'(WR_WORDS - 1));
  c_count_over_wr_words :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cmd_state == CMD_WDATA &&
                  32'(i_cnt_m1) + 1 > WR_WORDS);
  c_addr_increment :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_req && i_word_idx != 8'd0 && !i_flags[4]);
  c_addr_fixed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_req && i_word_idx != 8'd0 && i_flags[4]);
  c_addr_wrap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_wb_cyc && i_wb_adr == 30'h0 &&
                  cmd_state_r == CMD_WB_WAIT && i_word_idx != 8'd0);

  // SEL patterns of the accesses, and SEL 0 in a checked frame.
  c_sel_0001 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_wb_cyc && i_wb_sel == 4'b0001);
  c_sel_1111 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_wb_cyc && i_wb_sel == 4'b1111);
  c_sel_gapped :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_wb_cyc && (i_wb_sel == 4'b0101 ||
                  i_wb_sel == 4'b1010 || i_wb_sel == 4'b1001 || i_wb_sel == 4'b1011 ||
                  i_wb_sel == 4'b1101));
  c_sel_0000 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cmd_state == CMD_CRC && i_flags[3:0] == 0);

  // Every status code in a response.
  c_status_ok :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) rsp_status && i_txf_data == 8'h00);
  c_status_wb_err :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) rsp_status && i_txf_data == 8'h01);
  c_status_timeout :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) rsp_status && i_txf_data == 8'h02);
  c_status_bad_crc :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) rsp_status && i_txf_data == 8'h03);
  c_status_bad_cmd :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) rsp_status && i_txf_data == 8'h04);
  c_status_framing :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) rsp_status && i_txf_data == 8'h05);
  c_status_overrun :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) rsp_status && i_txf_data == 8'h06);
  c_status_break :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) rsp_status && i_txf_data == 8'h07);
  c_status_gap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) rsp_status && i_txf_data == 8'h08);

  // Abort points: a bad entry taken in each receive state.
  logic bad_taken;
  assign bad_taken = taken && !good && !(i_rxf_entry.kind == ENT_GAP && !i_rxf_entry.ovr &&
                                         i_cmd_state == CMD_IDLE);
  c_abort_hdr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) bad_taken && i_cmd_state == CMD_HDR);
  c_abort_wdata :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) bad_taken && i_cmd_state == CMD_WDATA);
  c_abort_crc :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) bad_taken && i_cmd_state == CMD_CRC);
  c_abort_idle :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) bad_taken && i_cmd_state == CMD_IDLE);
  c_drain_break :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) taken && i_cmd_state == CMD_DRAIN &&
                  i_rxf_entry.kind == ENT_BREAK);
  c_drain_gap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) taken && i_cmd_state == CMD_DRAIN &&
                  i_rxf_entry.kind == ENT_GAP);

  // How accesses end.
  c_end_ack_no_wait :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_end && !i_end_err && !i_end_tmo &&
                  i_wait == 16'd0);
  c_end_ack_waited :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_end && !i_end_err && !i_end_tmo &&
                  i_wait != 16'd0);
  c_end_err_read :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_end && i_end_err && !i_wb_we);
  c_end_err_write :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_end && i_end_err && i_wb_we);
  c_end_ack_and_err :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_wb_cyc && i_wb_ack && i_wb_err);
  c_end_timeout_read :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_end && i_end_tmo && !i_wb_we);
  c_end_timeout_write :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_end && i_end_tmo && i_wb_we);
  c_stop_word_0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_end && (i_end_err || i_end_tmo) &&
                  i_word_idx == 8'd0 && i_cnt_m1 != 8'd0);
  c_stop_last_word :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_end && (i_end_err || i_end_tmo) &&
                  i_word_idx == i_cnt_m1 && i_cnt_m1 != 8'd0);

  // Engine states, and a response waiting for TX room.
  c_st_idle :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cmd_state == CMD_IDLE);
  c_st_hdr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cmd_state == CMD_HDR);
  c_st_wdata :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cmd_state == CMD_WDATA);
  c_st_crc :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cmd_state == CMD_CRC);
  c_st_drain :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cmd_state == CMD_DRAIN);
  c_st_wb_req :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cmd_state == CMD_WB_REQ);
  c_st_wb_wait :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cmd_state == CMD_WB_WAIT);
  c_st_rsp_head :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cmd_state == CMD_RSP_HEAD);
  c_st_rsp_data :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cmd_state == CMD_RSP_DATA);
  c_st_rsp_status :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cmd_state == CMD_RSP_STATUS);
  c_st_rsp_index :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cmd_state == CMD_RSP_INDEX);
  c_st_rsp_crc :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cmd_state == CMD_RSP_CRC);
  c_rsp_wait_room :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) !i_txf_ready && (i_cmd_state == CMD_RSP_HEAD ||
                  i_cmd_state == CMD_RSP_DATA || i_cmd_state == CMD_RSP_STATUS ||
                  i_cmd_state == CMD_RSP_INDEX || i_cmd_state == CMD_RSP_CRC));

  // FIFOs.
  c_rx_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) !i_rxf_ready);
  c_tx_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) !i_txf_ready);
  c_both_empty :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) !i_rxf_valid && !i_txf_valid);
  c_both_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) !i_rxf_ready && !i_txf_ready);

  // Reset in a frame, in an access, in a response and while o_tx sends.
  c_reset_hdr :
  cover property (@(posedge i_clk) !i_rst_n && cmd_state_r == CMD_HDR);
  c_reset_wdata :
  cover property (@(posedge i_clk) !i_rst_n && cmd_state_r == CMD_WDATA);
  c_reset_access :
  cover property (@(posedge i_clk) !i_rst_n && i_wb_cyc);
  c_reset_response :
  cover property (@(posedge i_clk) !i_rst_n && (cmd_state_r == CMD_RSP_DATA ||
                  cmd_state_r == CMD_RSP_HEAD));
  c_reset_sending :
  cover property (@(posedge i_clk) !i_rst_n && !i_tx);

endmodule

bind ud_port ud_top_cover #(
    .CLK_DIV (CLK_DIV),
    .WR_WORDS(WR_WORDS),
    .RX_DEPTH(RX_DEPTH),
    .TX_DEPTH(TX_DEPTH)
) u_ud_cover (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_rx       (i_rx),
    .i_tx       (o_tx),
    .i_wb_cyc   (o_wb_cyc),
    .i_wb_we    (o_wb_we),
    .i_wb_adr   (o_wb_adr),
    .i_wb_sel   (o_wb_sel),
    .i_wb_ack   (i_wb_ack),
    .i_wb_err   (i_wb_err),
    .i_rx_state (u_rx.state_r),
    .i_rx_valid (rx_valid),
    .i_rx_entry (rx_entry),
    .i_rx_ready (rx_ready),
    .i_rxf_pop  (rxf_pop),
    .i_rxf_entry(rxf_entry),
    .i_rxf_ready(rx_ready),
    .i_rxf_valid(rxf_valid),
    .i_txf_ready(txf_ready),
    .i_txf_valid(txf_valid),
    .i_txf_push (txf_push),
    .i_txf_data (txf_data),
    .i_cmd_state(u_cmd.state_r),
    .i_flags    (u_cmd.flags_r),
    .i_cnt_m1   (u_cmd.cnt_m1_r),
    .i_word_idx (u_cmd.word_idx_r),
    .i_req      (req),
    .i_end      (acc_end),
    .i_end_err  (acc_end_err),
    .i_end_tmo  (acc_end_tmo),
    .i_wait     (16'(u_master.wait_r))
);
