// ud_port command engine: parses RX entries into command frames, holds write
// data in the write buffer until the frame's CRC-8 checks, runs the burst on
// the Wishbone master and builds the one response of every frame.
module ud_cmd
  import ud_pkg::*;
#(
    parameter int unsigned WR_WORDS = 16
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    // RX FIFO head
    input  logic                     i_rx_valid,
    input  ud_entry_t                i_rx_entry,
    output logic                     o_rx_pop,
    // TX FIFO tail
    output logic                     o_tx_push,
    output logic      [         7:0] o_tx_data,
    input  logic                     i_tx_ready,
    // request to the Wishbone master
    output logic                     o_req,
    output logic                     o_req_we,
    output logic      [WB_ADR_W-1:0] o_req_adr,
    output logic      [WB_SEL_W-1:0] o_req_sel,
    output logic      [WB_DAT_W-1:0] o_req_dat,
    // end of the access
    input  logic                     i_end,
    input  logic                     i_end_err,
    input  logic                     i_end_tmo,
    input  logic      [WB_DAT_W-1:0] i_end_dat
);

  if (WR_WORDS < 1 || WR_WORDS > UD_WR_WORDS_MAX) begin : g_bad_wr_words
    $fatal(1, "ud_cmd: WR_WORDS must be 1 to 32, not %0d", WR_WORDS);
  end

  localparam int unsigned BUF_AW = (WR_WORDS > 1) ? $clog2(WR_WORDS) : 1;
  localparam logic [7:0] WR_WORDS_B = 8'(WR_WORDS);

  ud_cmd_state_e                state_r;
  ud_cmd_state_e                state_nxt;
  ud_op_e                       op_r;
  ud_op_e                       op_nxt;
  // Command fields: data, loaded from the frame before they are used.
  logic          [         7:0] flags_r;
  logic          [         7:0] flags_nxt;
  logic          [         7:0] cnt_m1_r;
  logic          [         7:0] cnt_m1_nxt;
  logic          [        31:0] addr_r;
  logic          [        31:0] addr_nxt;
  // Low three bytes of the write word being assembled; data.
  logic          [        23:0] asm_r;
  logic          [        23:0] asm_nxt;
  // Word register: read data or ping data being sent; data.
  logic          [WB_DAT_W-1:0] word_r;
  logic          [WB_DAT_W-1:0] word_nxt;
  // Parser position: header byte, write data byte.
  logic          [         2:0] hdr_idx_r;
  logic          [         2:0] hdr_idx_nxt;
  logic          [         9:0] byte_idx_r;
  logic          [         9:0] byte_idx_nxt;
  logic          [         7:0] crc_r;
  logic          [         7:0] crc_nxt;
  // Run position: word k and byte lane of the response data.
  logic          [         7:0] word_idx_r;
  logic          [         7:0] word_idx_nxt;
  logic          [         1:0] lane_r;
  logic          [         1:0] lane_nxt;
  // Response: head, status, index, its CRC, and what follows the head.
  logic          [         7:0] head_r;
  logic          [         7:0] head_nxt;
  logic          [         7:0] status_r;
  logic          [         7:0] status_nxt;
  logic          [         7:0] index_r;
  logic          [         7:0] index_nxt;
  logic          [         7:0] rsp_crc_r;
  logic          [         7:0] rsp_crc_nxt;
  logic                         rsp_data_r;
  logic                         rsp_data_nxt;
  logic                         after_drain_r;
  logic                         after_drain_nxt;
  // The burst stopped at word index_r (ERR or timeout).
  logic                         stopped_r;
  logic                         stopped_nxt;
  // The frame's CRC byte matched: the only licence for an access.
  logic                         crc_ok_r;
  logic                         crc_ok_nxt;
  // A frame has started and its response is not complete yet.
  logic                         rsp_owed_r;
  logic                         rsp_owed_nxt;

  logic                         rx_state;
  logic                         rsp_state;
  logic                         take;
  logic                         good;
  logic                         marker;
  logic          [         7:0] abort_status;
  logic                         abort_to_idle;
  logic                         fields_bad;
  logic                         frame_start;
  logic          [         7:0] rsp_byte;
  logic                         buf_wr_en;
  logic          [  BUF_AW-1:0] buf_wr_addr;
  logic          [WB_DAT_W-1:0] buf_wr_data;
  logic          [  BUF_AW-1:0] buf_rd_addr;
  logic          [WB_DAT_W-1:0] buf_rd_data;
  logic                         end_ok;
  logic                         last_word;

  // Write buffer: a frame's write words, used only once its CRC checks.
  ud_flop_ram #(
      .WIDTH(WB_DAT_W),
      .DEPTH(WR_WORDS)
  ) u_wbuf (
      .i_clk    (i_clk),
      .i_wr_en  (buf_wr_en),
      .i_wr_addr(buf_wr_addr),
      .i_wr_data(buf_wr_data),
      .i_rd_addr(buf_rd_addr),
      .o_rd_data(buf_rd_data)
  );

  always_comb begin
    rx_state = (state_r == CMD_IDLE) || (state_r == CMD_HDR) || (state_r == CMD_WDATA) ||
               (state_r == CMD_CRC) || (state_r == CMD_DRAIN);
    rsp_state = (state_r == CMD_RSP_HEAD) || (state_r == CMD_RSP_DATA) ||
                (state_r == CMD_RSP_STATUS) || (state_r == CMD_RSP_INDEX) ||
                (state_r == CMD_RSP_CRC);
    o_rx_pop = rx_state && i_rx_valid;
    take = o_rx_pop;
    good = (i_rx_entry.kind == ENT_BYTE) && !i_rx_entry.ovr;
    marker = (i_rx_entry.kind == ENT_GAP) || (i_rx_entry.kind == ENT_BREAK);
    // The first match names the abort.
    if (i_rx_entry.kind == ENT_BREAK) abort_status = UD_ST_BREAK;
    else if (i_rx_entry.ovr) abort_status = UD_ST_OVERRUN;
    else if (i_rx_entry.kind == ENT_FE) abort_status = UD_ST_FRAMING;
    else abort_status = UD_ST_GAP;
    // A gap or a break puts the line back in step; anything else is drained.
    abort_to_idle = marker;
    fields_bad = (flags_r[7:UD_FLAG_RSVD_LSB] != '0) || (flags_r[WB_SEL_W-1:0] == '0) ||
                 (addr_r[1:0] != 2'b00) || ((op_r == OP_WRITE) && (cnt_m1_r >= WR_WORDS_B));
    frame_start = take && (((state_r == CMD_IDLE) &&
                            !((i_rx_entry.kind == ENT_GAP) && !i_rx_entry.ovr)) ||
                           ((state_r == CMD_DRAIN) && (i_rx_entry.kind == ENT_BREAK)));

    case (state_r)
      CMD_RSP_HEAD:   rsp_byte = head_r;
      CMD_RSP_DATA:   rsp_byte = word_r[8*lane_r+:8];
      CMD_RSP_STATUS: rsp_byte = status_r;
      CMD_RSP_INDEX:  rsp_byte = index_r;
      default:        rsp_byte = rsp_crc_r;
    endcase
    o_tx_push = rsp_state && i_tx_ready;
    o_tx_data = rsp_byte;

    // Write data byte j of the frame: lane j mod 4 of word j / 4.
    buf_wr_en = (state_r == CMD_WDATA) && take && good && (byte_idx_r[1:0] == 2'd3) &&
                (byte_idx_r[9:2] < WR_WORDS_B);
    buf_wr_addr = BUF_AW'(byte_idx_r[9:2]);
    buf_wr_data = {i_rx_entry.data, asm_r};
    buf_rd_addr = BUF_AW'(word_idx_r);

    o_req = (state_r == CMD_WB_REQ);
    o_req_we = (op_r == OP_WRITE);
    o_req_adr = addr_r[31:2];
    o_req_sel = flags_r[WB_SEL_W-1:0];
    o_req_dat = buf_rd_data;

    end_ok = !i_end_err && !i_end_tmo;
    last_word = (word_idx_r == cnt_m1_r);
  end

  always_comb begin
    state_nxt       = state_r;
    op_nxt          = op_r;
    flags_nxt       = flags_r;
    cnt_m1_nxt      = cnt_m1_r;
    addr_nxt        = addr_r;
    asm_nxt         = asm_r;
    word_nxt        = word_r;
    hdr_idx_nxt     = hdr_idx_r;
    byte_idx_nxt    = byte_idx_r;
    crc_nxt         = crc_r;
    word_idx_nxt    = word_idx_r;
    lane_nxt        = lane_r;
    head_nxt        = head_r;
    status_nxt      = status_r;
    index_nxt       = index_r;
    rsp_crc_nxt     = rsp_crc_r;
    rsp_data_nxt    = rsp_data_r;
    after_drain_nxt = after_drain_r;
    stopped_nxt     = stopped_r;
    crc_ok_nxt      = crc_ok_r;
    rsp_owed_nxt    = rsp_owed_r;

    if (frame_start) begin
      rsp_owed_nxt = 1'b1;
      crc_ok_nxt   = 1'b0;
    end

    // A bad entry in a receive state (other than DRAIN) aborts the frame.
    if (take && !good && (state_r != CMD_DRAIN) &&
        !((state_r == CMD_IDLE) && (i_rx_entry.kind == ENT_GAP) && !i_rx_entry.ovr)) begin
      state_nxt       = CMD_RSP_HEAD;
      head_nxt        = UD_HEAD_REJECT;
      status_nxt      = abort_status;
      index_nxt       = '0;
      rsp_data_nxt    = 1'b0;
      after_drain_nxt = !abort_to_idle;
    end else begin
      case (state_r)
        CMD_IDLE: begin
          if (take && good) begin
            crc_nxt     = ud_crc8(UD_CRC_INIT, i_rx_entry.data);
            hdr_idx_nxt = UD_HDR_FLAGS;
            case (i_rx_entry.data)
              UD_OP_READ: begin
                op_nxt    = OP_READ;
                state_nxt = CMD_HDR;
              end
              UD_OP_WRITE: begin
                op_nxt    = OP_WRITE;
                state_nxt = CMD_HDR;
              end
              UD_OP_PING: begin
                op_nxt    = OP_PING;
                state_nxt = CMD_CRC;
              end
              default: begin
                // Unknown opcode: the frame's length is unknown, so drain.
                state_nxt       = CMD_RSP_HEAD;
                head_nxt        = UD_HEAD_REJECT;
                status_nxt      = UD_ST_BAD_CMD;
                index_nxt       = '0;
                rsp_data_nxt    = 1'b0;
                after_drain_nxt = 1'b1;
              end
            endcase
          end
        end
        CMD_HDR: begin
          if (take) begin
            crc_nxt     = ud_crc8(crc_r, i_rx_entry.data);
            hdr_idx_nxt = hdr_idx_r + 1'b1;
            case (hdr_idx_r)
              UD_HDR_FLAGS: flags_nxt = i_rx_entry.data;
              UD_HDR_COUNT: cnt_m1_nxt = i_rx_entry.data;
              default: begin
                for (int i = 0; i < 4; i++) begin
                  if (hdr_idx_r == UD_HDR_ADDR0 + 3'(i)) addr_nxt[8*i+:8] = i_rx_entry.data;
                end
              end
            endcase
            if (hdr_idx_r == UD_HDR_LAST) begin
              byte_idx_nxt = '0;
              state_nxt    = (op_r == OP_WRITE) ? CMD_WDATA : CMD_CRC;
            end
          end
        end
        CMD_WDATA: begin
          if (take) begin
            crc_nxt      = ud_crc8(crc_r, i_rx_entry.data);
            byte_idx_nxt = byte_idx_r + 1'b1;
            for (int i = 0; i < 3; i++) begin
              if (byte_idx_r[1:0] == 2'(i)) asm_nxt[8*i+:8] = i_rx_entry.data;
            end
            if (byte_idx_r == {cnt_m1_r, 2'b11}) state_nxt = CMD_CRC;
          end
        end
        CMD_CRC: begin
          if (take) begin
            head_nxt        = UD_HEAD_REJECT;
            index_nxt       = '0;
            rsp_data_nxt    = 1'b0;
            // A rejected frame's length came from its header: no drain.
            after_drain_nxt = 1'b0;
            word_idx_nxt    = '0;
            lane_nxt        = '0;
            stopped_nxt     = 1'b0;
            if (i_rx_entry.data != crc_r) begin
              state_nxt  = CMD_RSP_HEAD;
              status_nxt = UD_ST_BAD_CRC;
            end else if ((op_r != OP_PING) && fields_bad) begin
              state_nxt  = CMD_RSP_HEAD;
              status_nxt = UD_ST_BAD_CMD;
            end else begin
              crc_ok_nxt = 1'b1;
              status_nxt = UD_ST_OK;
              case (op_r)
                OP_READ: begin
                  head_nxt     = UD_OP_READ;
                  rsp_data_nxt = 1'b1;
                  state_nxt    = CMD_WB_REQ;
                end
                OP_WRITE: begin
                  head_nxt  = UD_OP_WRITE;
                  state_nxt = CMD_WB_REQ;
                end
                default: begin
                  // Ping: two words, the ID and WR_WORDS, no access.
                  head_nxt     = UD_OP_PING;
                  rsp_data_nxt = 1'b1;
                  cnt_m1_nxt   = 8'd1;
                  word_nxt     = UD_ID;
                  state_nxt    = CMD_RSP_HEAD;
                end
              endcase
            end
          end
        end
        CMD_DRAIN: begin
          if (take) begin
            if (i_rx_entry.kind == ENT_GAP) begin
              state_nxt = CMD_IDLE;
            end else if (i_rx_entry.kind == ENT_BREAK) begin
              state_nxt       = CMD_RSP_HEAD;
              head_nxt        = UD_HEAD_REJECT;
              status_nxt      = UD_ST_BREAK;
              index_nxt       = '0;
              rsp_data_nxt    = 1'b0;
              after_drain_nxt = 1'b0;
            end
          end
        end
        CMD_WB_REQ: begin
          state_nxt = CMD_WB_WAIT;
        end
        CMD_WB_WAIT: begin
          if (i_end) begin
            index_nxt = word_idx_r;
            if (i_end_err) status_nxt = UD_ST_WB_ERR;
            else if (i_end_tmo) status_nxt = UD_ST_TIMEOUT;
            else status_nxt = UD_ST_OK;
            if (end_ok && !flags_r[UD_FLAG_FIXED]) addr_nxt[31:2] = addr_r[31:2] + 1'b1;
            if (op_r == OP_READ) begin
              word_nxt    = end_ok ? i_end_dat : '0;
              stopped_nxt = !end_ok;
              lane_nxt    = '0;
              state_nxt   = (word_idx_r == '0) ? CMD_RSP_HEAD : CMD_RSP_DATA;
            end else if (end_ok && !last_word) begin
              word_idx_nxt = word_idx_r + 1'b1;
              state_nxt    = CMD_WB_REQ;
            end else begin
              state_nxt = CMD_RSP_HEAD;
            end
          end
        end
        CMD_RSP_HEAD: begin
          if (o_tx_push) begin
            rsp_crc_nxt = ud_crc8(UD_CRC_INIT, rsp_byte);
            lane_nxt    = '0;
            state_nxt   = rsp_data_r ? CMD_RSP_DATA : CMD_RSP_STATUS;
          end
        end
        CMD_RSP_DATA: begin
          if (o_tx_push) begin
            rsp_crc_nxt = ud_crc8(rsp_crc_r, rsp_byte);
            lane_nxt    = lane_r + 1'b1;
            if (lane_r == 2'd3) begin
              if (last_word) begin
                state_nxt = CMD_RSP_STATUS;
              end else begin
                word_idx_nxt = word_idx_r + 1'b1;
                if (op_r == OP_PING) begin
                  word_nxt = {24'h0, WR_WORDS_B};
                end else if (stopped_r) begin
                  // Words after the stop are sent as zeros, with no access.
                  word_nxt = '0;
                end else begin
                  state_nxt = CMD_WB_REQ;
                end
              end
            end
          end
        end
        CMD_RSP_STATUS: begin
          if (o_tx_push) begin
            rsp_crc_nxt = ud_crc8(rsp_crc_r, rsp_byte);
            state_nxt   = CMD_RSP_INDEX;
          end
        end
        CMD_RSP_INDEX: begin
          if (o_tx_push) begin
            rsp_crc_nxt = ud_crc8(rsp_crc_r, rsp_byte);
            state_nxt   = CMD_RSP_CRC;
          end
        end
        CMD_RSP_CRC: begin
          if (o_tx_push) begin
            rsp_owed_nxt = 1'b0;
            crc_ok_nxt   = 1'b0;
            state_nxt    = after_drain_r ? CMD_DRAIN : CMD_IDLE;
          end
        end
        default: state_nxt = CMD_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r       <= CMD_IDLE;
      op_r          <= OP_READ;
      hdr_idx_r     <= '0;
      byte_idx_r    <= '0;
      crc_r         <= UD_CRC_INIT;
      word_idx_r    <= '0;
      lane_r        <= '0;
      head_r        <= UD_HEAD_REJECT;
      status_r      <= UD_ST_OK;
      index_r       <= '0;
      rsp_crc_r     <= UD_CRC_INIT;
      rsp_data_r    <= 1'b0;
      after_drain_r <= 1'b0;
      stopped_r     <= 1'b0;
      crc_ok_r      <= 1'b0;
      rsp_owed_r    <= 1'b0;
    end else begin
      state_r       <= state_nxt;
      op_r          <= op_nxt;
      hdr_idx_r     <= hdr_idx_nxt;
      byte_idx_r    <= byte_idx_nxt;
      crc_r         <= crc_nxt;
      word_idx_r    <= word_idx_nxt;
      lane_r        <= lane_nxt;
      head_r        <= head_nxt;
      status_r      <= status_nxt;
      index_r       <= index_nxt;
      rsp_crc_r     <= rsp_crc_nxt;
      rsp_data_r    <= rsp_data_nxt;
      after_drain_r <= after_drain_nxt;
      stopped_r     <= stopped_nxt;
      crc_ok_r      <= crc_ok_nxt;
      rsp_owed_r    <= rsp_owed_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    flags_r  <= flags_nxt;
    cnt_m1_r <= cnt_m1_nxt;
    addr_r   <= addr_nxt;
    asm_r    <= asm_nxt;
    word_r   <= word_nxt;
  end

`ifndef SYNTHESIS
  // Entries are taken only in receive states, bytes pushed only in response
  // states.
  a_pop_rx_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rx_pop |-> rx_state && i_rx_valid);
  a_push_rsp_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tx_push |-> rsp_state && i_tx_ready);
  // No access, and above all no write, before the frame's CRC has checked.
  a_req_checked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_req |-> crc_ok_r && (op_r != OP_PING));
  a_write_checked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_req && o_req_we |-> crc_ok_r && (op_r == OP_WRITE) && (cnt_m1_r < WR_WORDS_B));
  a_crc_ok_rise :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      crc_ok_r
  ) |-> $past(
      (state_r == CMD_CRC) && take && good && (i_rx_entry.data == crc_r)
  ));
  // The licence lasts only while the checked frame is run and answered.
  a_crc_ok_states :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) crc_ok_r |-> !rx_state);
  a_wbuf_wdata :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    buf_wr_en |-> (state_r == CMD_WDATA) && (32'(buf_wr_addr) < WR_WORDS));
  // Exactly one response per frame.
  a_frame_not_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) frame_start |-> !rsp_owed_r);
  a_rsp_end_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == CMD_RSP_CRC) && o_tx_push |-> rsp_owed_r);
  a_owed_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rsp_owed_r == !((state_r == CMD_IDLE) || (state_r == CMD_DRAIN)));
  // A response state waits for room and moves on after its push.
  a_rsp_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rsp_state && !o_tx_push |=> $stable(
      state_r
  ));
  // Back in IDLE within the bound after a gap or a break: at once with no
  // frame in progress, else after the four bytes of the abort response.
  a_marker_idle_now :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take && (i_rx_entry.kind == ENT_GAP) &&
    ((state_r == CMD_DRAIN) || ((state_r == CMD_IDLE) && !i_rx_entry.ovr)) |=>
    (state_r == CMD_IDLE));
  a_marker_idle_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take && marker && !frame_start && (state_r != CMD_IDLE) && (state_r != CMD_DRAIN) ##1
      i_tx_ready [* 4] |=> (state_r == CMD_IDLE));
  a_marker_idle_bound_new :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    frame_start && marker ##1 i_tx_ready [* 4] |=> (state_r == CMD_IDLE));
`endif

endmodule
