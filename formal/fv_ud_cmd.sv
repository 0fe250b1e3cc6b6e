// Formal wrapper of ud_cmd with ud_wb_master (ud_port specification,
// Verification, properties 2 to 4) over any RX entry stream, any TX room and
// any Wishbone answer. A shadow parser written from the specification follows
// the entries the engine takes, with its own CRC-8 (an MSB-first register
// over bit-reversed bytes); CHECK selects the property: 2 a Wishbone request
// only from a checked frame, 3 one response per frame, 4 IDLE within the
// bound after a gap or a break (READY 1: TX room in every clock).
module fv_ud_cmd
  import ud_pkg::*;
#(
    parameter int unsigned WR_WORDS   = 2,
    parameter int unsigned WB_TIMEOUT = 3,
    parameter int unsigned CHECK      = 2,
    parameter bit          READY      = 1'b0
) (
    input logic        i_clk,
    input logic        i_rst_n,
    input logic        i_rx_valid,
    input logic [10:0] i_rx_entry,
    input logic        i_tx_ready,
    input logic [31:0] i_wb_dat,
    input logic        i_wb_ack,
    input logic        i_wb_err
);
  logic        rx_pop;
  logic        tx_push;
  logic [ 7:0] tx_data;
  logic        req;
  logic        req_we;
  logic [29:0] req_adr;
  logic [ 3:0] req_sel;
  logic [31:0] req_dat;
  logic        wb_cyc;
  logic        wb_stb;
  logic        wb_we;
  logic [29:0] wb_adr;
  logic [ 3:0] wb_sel;
  logic [31:0] wb_dat;
  logic        end_any;
  logic        end_err;
  logic        end_tmo;
  logic        tx_ready;

  assign tx_ready = READY ? 1'b1 : i_tx_ready;

  ud_cmd #(
      .WR_WORDS(WR_WORDS)
  ) u_dut (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_rx_valid(i_rx_valid),
      .i_rx_entry(i_rx_entry),
      .o_rx_pop  (rx_pop),
      .o_tx_push (tx_push),
      .o_tx_data (tx_data),
      .i_tx_ready(tx_ready),
      .o_req     (req),
      .o_req_we  (req_we),
      .o_req_adr (req_adr),
      .o_req_sel (req_sel),
      .o_req_dat (req_dat),
      .i_end     (end_any),
      .i_end_err (end_err),
      .i_end_tmo (end_tmo),
      .i_end_dat (i_wb_dat)
  );

  ud_wb_master #(
      .WB_TIMEOUT(WB_TIMEOUT)
  ) u_master (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (req),
      .i_req_we (req_we),
      .i_req_adr(req_adr),
      .i_req_sel(req_sel),
      .i_req_dat(req_dat),
      .o_wb_cyc (wb_cyc),
      .o_wb_stb (wb_stb),
      .o_wb_we  (wb_we),
      .o_wb_adr (wb_adr),
      .o_wb_sel (wb_sel),
      .o_wb_dat (wb_dat),
      .i_wb_ack (i_wb_ack),
      .i_wb_err (i_wb_err),
      .o_end    (end_any),
      .o_end_err(end_err),
      .o_end_tmo(end_tmo)
  );

  // ---------------------------------------------------------------- shadow
  // Entry fields: {ovr, kind[1:0], data[7:0]}; kinds BYTE 0, FE 1, GAP 2, BREAK 3.
  localparam logic [1:0] K_BYTE = 2'd0;
  localparam logic [1:0] K_GAP = 2'd2;
  localparam logic [1:0] K_BREAK = 2'd3;
  localparam logic [2:0] S_IDLE = 3'd0;
  localparam logic [2:0] S_HDR = 3'd1;
  localparam logic [2:0] S_WDATA = 3'd2;
  localparam logic [2:0] S_CRC = 3'd3;
  localparam logic [2:0] S_DRAIN = 3'd4;
  localparam logic [2:0] S_BUSY = 3'd5;
  localparam logic [1:0] O_READ = 2'd0;
  localparam logic [1:0] O_WRITE = 2'd1;
  localparam logic [1:0] O_PING = 2'd2;

  function automatic logic [7:0] crc_step(input logic [7:0] crc, input logic [7:0] data);
    // CRC-8/ROHC with the register bit-reversed: MSB-first division by 0x07.
    logic [7:0] rem;
    logic       fb;
    for (int i = 0; i < 8; i++) rem[i] = crc[7-i];
    for (int i = 0; i < 8; i++) begin
      fb  = rem[7] ^ data[i];
      rem = {rem[6:0], 1'b0} ^ (fb ? 8'h07 : 8'h00);
    end
    for (int i = 0; i < 8; i++) crc_step[i] = rem[7-i];
  endfunction

  logic       pop;
  logic       push;
  logic       ovr;
  logic [1:0] kind;
  logic [7:0] data;
  logic       good;
  assign pop  = rx_pop && i_rx_valid;
  assign push = tx_push && tx_ready;
  assign ovr  = i_rx_entry[10];
  assign kind = i_rx_entry[9:8];
  assign data = i_rx_entry[7:0];
  assign good = (kind == K_BYTE) && !ovr;

  logic [2:0] s_st;
  logic [1:0] s_op;
  logic [7:0] s_flags;
  logic [7:0] s_cnt;
  logic [7:0] s_addr      [4];
  logic [2:0] s_hdr_n;
  logic [9:0] s_data_n;
  logic [7:0] s_crc;
  logic       s_lic;
  logic       s_owed;
  // Where the engine goes after the response: DRAIN after an abort by a
  // byte or a framing error and after an unknown opcode, else IDLE.
  logic       s_after;
  // Property 4: a gap or break taken with a frame in progress, its pushes
  // and the clocks since it was taken.
  logic       b_pending;
  logic [2:0] b_pushes;
  logic [5:0] b_clocks;
  logic       b_idle_next;

  logic       fields_bad;
  logic       frame_start;
  logic       k_push;
  always_comb begin
    fields_bad = (s_flags[7:5] != 0) || (s_flags[3:0] == 0) || (s_addr[0][1:0] != 0) ||
                 ((s_op == O_WRITE) && (32'(s_cnt) + 1 > WR_WORDS));
    frame_start = pop && (((s_st == S_IDLE) && !((kind == K_GAP) && !ovr)) ||
                          ((s_st == S_DRAIN) && (kind == K_BREAK)));
    // The K byte of a response is the one pushed in RSP_CRC.
    k_push = push && (u_dut.state_r == CMD_RSP_CRC);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s_st <= S_IDLE;
      s_lic <= 1'b0;
      s_owed <= 1'b0;
      b_pending <= 1'b0;
      b_pushes <= '0;
      b_clocks <= '0;
      b_idle_next <= 1'b0;
    end else begin
      b_idle_next <= 1'b0;
      if (b_pending) begin
        if (b_clocks != '1) b_clocks <= b_clocks + 1'b1;
        if (push) b_pushes <= b_pushes + 1'b1;
        if (push && b_pushes == 3'd3) begin
          b_pending   <= 1'b0;
          b_idle_next <= 1'b1;
        end
      end
      if (frame_start) begin
        s_owed <= 1'b1;
        s_lic  <= 1'b0;
      end
      if (k_push) begin
        s_owed <= 1'b0;
        s_lic  <= 1'b0;
      end
      if (pop) begin
        case (s_st)
          S_IDLE: begin
            if ((kind == K_GAP) && !ovr) begin
              b_idle_next <= 1'b1;
            end else if (!good) begin
              s_st <= S_BUSY;
              s_after <= !(kind == K_GAP || kind == K_BREAK);
              if (kind == K_GAP || kind == K_BREAK) begin
                b_pending <= 1'b1;
                b_pushes  <= '0;
                b_clocks  <= '0;
              end
            end else begin
              s_crc   <= crc_step(8'hFF, data);
              s_hdr_n <= '0;
              if (data == 8'h52 || data == 8'h57) begin
                s_op <= (data == 8'h52) ? O_READ : O_WRITE;
                s_st <= S_HDR;
              end else if (data == 8'h50) begin
                s_op <= O_PING;
                s_st <= S_CRC;
              end else begin
                s_st <= S_BUSY;
                s_after <= 1'b1;
              end
            end
          end
          S_HDR, S_WDATA, S_CRC: begin
            if (!good) begin
              s_st <= S_BUSY;
              s_after <= !(kind == K_GAP || kind == K_BREAK);
              if (kind == K_GAP || kind == K_BREAK) begin
                b_pending <= 1'b1;
                b_pushes  <= '0;
                b_clocks  <= '0;
              end
            end else if (s_st == S_HDR) begin
              s_crc   <= crc_step(s_crc, data);
              s_hdr_n <= s_hdr_n + 1'b1;
              if (s_hdr_n == 3'd0) s_flags <= data;
              if (s_hdr_n == 3'd1) s_cnt <= data;
              if (s_hdr_n >= 3'd2) s_addr[s_hdr_n-3'd2] <= data;
              if (s_hdr_n == 3'd5) begin
                s_data_n <= '0;
                s_st <= (s_op == O_WRITE) ? S_WDATA : S_CRC;
              end
            end else if (s_st == S_WDATA) begin
              s_crc <= crc_step(s_crc, data);
              s_data_n <= s_data_n + 1'b1;
              if (s_data_n == {s_cnt, 2'b11}) s_st <= S_CRC;
            end else begin
              s_st <= S_BUSY;
              s_after <= 1'b0;
              // The licence: the CRC byte equals the frame's CRC, the fields
              // are valid, and the frame is a read or a write.
              s_lic <= (data == s_crc) && (s_op == O_PING || !fields_bad);
            end
          end
          S_DRAIN: begin
            if (kind == K_GAP) begin
              s_st <= S_IDLE;
              b_idle_next <= 1'b1;
            end else if (kind == K_BREAK) begin
              s_st <= S_BUSY;
              s_after <= 1'b0;
              b_pending <= 1'b1;
              b_pushes <= '0;
              b_clocks <= '0;
            end
          end
          default: ;
        endcase
      end
      // The response's K byte ends the busy phase: IDLE, or DRAIN after an
      // abort that asks for it (the engine's after_drain).
      if (k_push) s_st <= s_after ? S_DRAIN : S_IDLE;
    end
  end

  // ---------------------------------------------------------------- properties
  logic [3:0] st;
  logic       rtl_rx;
  logic [3:0] addr_ok;
  always_comb begin
    for (int i = 0; i < 4; i++) begin
      addr_ok[i] = !(s_st == S_WDATA || (s_st == S_CRC && s_op != O_PING) ||
                     (s_st == S_HDR && s_hdr_n >= 3'(i + 3))) || (u_dut.addr_r[8*i+:8] == s_addr[i]);
    end
  end
  assign st = u_dut.state_r;
  assign rtl_rx = (st == CMD_IDLE) || (st == CMD_HDR) || (st == CMD_WDATA) || (st == CMD_CRC) ||
      (st == CMD_DRAIN);

  always_comb begin
    if (i_rst_n) begin
      // Invariants: the shadow parser is where the engine is.
      a_inv_state :
      assert ((s_st == S_IDLE) == (st == CMD_IDLE) && (s_st == S_HDR) == (st == CMD_HDR) &&
              (s_st == S_WDATA) == (st == CMD_WDATA) && (s_st == S_CRC) == (st == CMD_CRC) &&
              (s_st == S_DRAIN) == (st == CMD_DRAIN) && (s_st == S_BUSY) == !rtl_rx);
      if (s_st == S_HDR) a_inv_hdr : assert (u_dut.hdr_idx_r == s_hdr_n && s_hdr_n <= 3'd5);
      if (s_st == S_WDATA)
        a_inv_wdata : assert (u_dut.byte_idx_r == s_data_n && s_data_n <= {s_cnt, 2'b11});
      if (s_st == S_HDR || s_st == S_WDATA || s_st == S_CRC) begin
        a_inv_crc : assert (u_dut.crc_r == s_crc && u_dut.op_r == s_op && !u_dut.crc_ok_r);
      end
      if (s_st == S_WDATA || (s_st == S_CRC && s_op != O_PING) || (s_st == S_HDR && s_hdr_n >= 3'd1)) begin
        a_inv_flags : assert (u_dut.flags_r == s_flags);
      end
      if (s_st == S_WDATA || (s_st == S_CRC && s_op != O_PING) || (s_st == S_HDR && s_hdr_n >= 3'd2)) begin
        a_inv_cnt : assert (u_dut.cnt_m1_r == s_cnt);
      end
      a_inv_addr : assert (addr_ok == 4'hF);
      if (s_st != S_BUSY) a_inv_nolic : assert (!s_lic);
      // A rejected or aborted frame's response: head, status, index, K.
      if (s_st == S_BUSY && !s_lic) begin
        a_inv_reject :
        assert ((st == CMD_RSP_HEAD || st == CMD_RSP_STATUS || st == CMD_RSP_INDEX ||
                                st == CMD_RSP_CRC) && !u_dut.rsp_data_r);
      end
      if (s_st == S_BUSY)
        a_inv_lic : assert (u_dut.crc_ok_r == s_lic && u_dut.after_drain_r == s_after);
      if (s_st == S_BUSY && s_lic) a_inv_op : assert (u_dut.op_r == s_op);
      if (st == CMD_WB_REQ || st == CMD_WB_WAIT) begin
        a_inv_run : assert (u_dut.crc_ok_r && u_dut.op_r != OP_PING);
      end
      a_inv_owed : assert (s_owed == (s_st != S_IDLE && s_st != S_DRAIN));
      a_inv_owed_rtl : assert (u_dut.rsp_owed_r == s_owed);
      if (b_pending) begin
        a_inv_bound :
        assert (b_pushes <= 3'd3 && !s_lic && !s_after && s_st == S_BUSY && (
            (b_pushes == 3'd0 && st == CMD_RSP_HEAD) || (b_pushes == 3'd1 && st == CMD_RSP_STATUS) ||
            (b_pushes == 3'd2 && st == CMD_RSP_INDEX) || (b_pushes == 3'd3 && st == CMD_RSP_CRC)) &&
            (!READY || b_clocks == 6'(b_pushes)));
      end
      // Property 2: a Wishbone request only from a checked read or write
      // frame, with the frame's direction.
      if (CHECK == 2 && req) begin
        a_req_checked :
        assert (s_st == S_BUSY && s_lic && s_op != O_PING && req_we == (s_op == O_WRITE));
      end
      // Property 3: no frame starts while a response is owed, a K byte only
      // while one is owed, none owed in IDLE and DRAIN, no pop while busy.
      if (CHECK == 3) begin
        a_one_start : assert (!(frame_start && s_owed));
        a_one_k : assert (!k_push || s_owed);
        a_one_none : assert (!((st == CMD_IDLE || st == CMD_DRAIN) && s_owed));
        a_one_pop : assert (!(pop && s_st == S_BUSY));
      end
      // Property 4: IDLE in the clock after the fourth push (at m + 5 with
      // room in every clock), and in the next clock after a gap with no
      // frame in progress.
      if (CHECK == 4) begin
        if (b_idle_next) a_bound_idle : assert (st == CMD_IDLE);
        if (b_pending) a_bound_busy : assert (!pop && (!READY || b_clocks <= 6'd3));
      end
    end
  end

  // Reset at the first clock.
  logic init_r = 1'b1;
  always_ff @(posedge i_clk) init_r <= 1'b0;
  always_comb if (init_r) assume (!i_rst_n);

  // Cover: a write run, a read run, a rejected frame, a break response.
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      c_write : cover (req && req_we);
      c_read : cover (req && !req_we);
      c_k : cover (k_push && !s_lic);
      c_bound : cover (b_idle_next && st == CMD_IDLE && s_st == S_IDLE);
    end
  end

endmodule
