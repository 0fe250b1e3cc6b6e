// Unit bench of ud_cmd, the ud_port command engine, driven alone clock by
// clock (ud_port specification: Command frames, CRC-8, Response frames,
// Command engine, Entries and overrun, Latencies):
// - an RX entry source with the RX FIFO's head behaviour (valid while not
//   empty, the head removed in the clock the engine pops it), entries of every
//   kind with directed or random spacing;
// - a TX FIFO sink with random room (no room for random stretches) that
//   captures every pushed byte;
// - a Wishbone master stub that ends each request with ACK, ERR or timeout
//   after a random or scripted latency, with the master's end interface (end
//   in the last CYC clock, read data of the ACK clock);
// - a clock-exact reference model of the engine written from the
//   specification, with its own CRC-8, that predicts every pop, every request
//   (WE, address, SEL, data, order) and every response byte and its clock,
//   and a latency monitor for the rows of the Latencies table.
// +test=directed|random|reset, +rounds=N, +max_clocks=N (cycle watchdog).
module tb_ud_cmd
  import ud_pkg::ud_entry_t;
#(
    parameter int unsigned WR_WORDS = 16
);
  localparam int unsigned HALF = 10;
  localparam int unsigned ERROR_STOP = 20;
  localparam int unsigned W = WR_WORDS;

  // Values of the specification (Command frames, Response frames, Entries).
  localparam logic [7:0] OP_R = 8'h52;
  localparam logic [7:0] OP_W = 8'h57;
  localparam logic [7:0] OP_P = 8'h50;
  localparam logic [7:0] HD_REJ = 8'h45;
  localparam logic [7:0] ST_OK = 8'h00;
  localparam logic [7:0] ST_WBERR = 8'h01;
  localparam logic [7:0] ST_TMO = 8'h02;
  localparam logic [7:0] ST_BADCRC = 8'h03;
  localparam logic [7:0] ST_BADCMD = 8'h04;
  localparam logic [7:0] ST_FRAMING = 8'h05;
  localparam logic [7:0] ST_OVERRUN = 8'h06;
  localparam logic [7:0] ST_BREAK = 8'h07;
  localparam logic [7:0] ST_GAP = 8'h08;
  localparam logic [31:0] ID_WORD = 32'h5544_0100;
  localparam logic [1:0] K_BYTE = 2'b00;
  localparam logic [1:0] K_FE = 2'b01;
  localparam logic [1:0] K_GAP = 2'b10;
  localparam logic [1:0] K_BREAK = 2'b11;

  typedef logic [7:0] byte_q_t[$];
  // An RX entry as the specification packs it: {ovr, kind[1:0], data[7:0]}.
  typedef struct packed {
    logic       ovr;
    logic [1:0] kind;
    logic [7:0] data;
  } ent_t;
  typedef struct {
    ent_t        e;
    int unsigned dly;
  } item_t;
  typedef struct {
    bit          we;
    logic [29:0] adr;
    logic [3:0]  sel;
    logic [31:0] dat;
  } acc_t;
  typedef acc_t acc_q_t[$];
  // Master stub answer: 0 ACK, 1 ERR, 2 timeout.
  typedef struct {
    int          kind;
    int unsigned lat;
    logic [31:0] dat;
  } ans_t;
  localparam int A_ACK = 0;
  localparam int A_ERR = 1;
  localparam int A_TMO = 2;

  // ---------------------------------------------------------------- CRC-8
  // CRC-8/ROHC as the specification states it: crc ^= byte, then 8 times
  // crc = crc[0] ? (crc >> 1) ^ 0xE0 : crc >> 1; init 0xFF, no final XOR.
  function automatic logic [7:0] crc8(input logic [7:0] crc, input logic [7:0] b);
    logic [7:0] c;
    c = crc ^ b;
    for (int i = 0; i < 8; i++) c = c[0] ? ((c >> 1) ^ 8'hE0) : (c >> 1);
    return c;
  endfunction

  function automatic logic [7:0] crc_of(input byte_q_t q);
    logic [7:0] c;
    c = 8'hFF;
    foreach (q[i]) c = crc8(c, q[i]);
    return c;
  endfunction

  // ---------------------------------------------------------------- DUT
  logic clk;
  initial clk = 1'b0;
  always #(HALF) clk = ~clk;

  logic             rst_n;
  logic             rx_valid;
  logic      [10:0] rx_ent;
  ud_entry_t        rx_ent_s;
  logic             rx_pop;
  logic             tx_push;
  logic      [ 7:0] tx_data;
  logic             tx_ready;
  logic             req;
  logic             req_we;
  logic      [29:0] req_adr;
  logic      [ 3:0] req_sel;
  logic      [31:0] req_dat;
  logic             end_v;
  logic             end_err;
  logic             end_tmo;
  logic      [31:0] end_dat;

  assign rx_ent_s = ud_entry_t'(rx_ent);

  ud_cmd #(
      .WR_WORDS(WR_WORDS)
  ) dut (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_rx_valid(rx_valid),
      .i_rx_entry(rx_ent_s),
      .o_rx_pop  (rx_pop),
      .o_tx_push (tx_push),
      .o_tx_data (tx_data),
      .i_tx_ready(tx_ready),
      .o_req     (req),
      .o_req_we  (req_we),
      .o_req_adr (req_adr),
      .o_req_sel (req_sel),
      .o_req_dat (req_dat),
      .i_end     (end_v),
      .i_end_err (end_err),
      .i_end_tmo (end_tmo),
      .i_end_dat (end_dat)
  );

  // ---------------------------------------------------------------- checks
  longint unsigned now;
  int unsigned     n_checks;
  int unsigned     n_fail;
  string           test_name;

  function automatic void fail(string what);
    n_fail++;
    $error("clock %0d: %s", now, what);
    if (n_fail >= ERROR_STOP) begin
      $display("TEST FAILED: %s, stopped after %0d mismatches", test_name, n_fail);
      $finish;
    end
  endfunction

  function automatic void chk(bit ok, string what);
    n_checks++;
    if (!ok) fail(what);
  endfunction

  // ---------------------------------------------------------------- model
  typedef enum int {
    M_IDLE,
    M_HDR,
    M_WDATA,
    M_CRC,
    M_DRAIN,
    M_WB_REQ,
    M_WB_WAIT,
    M_RSP_HEAD,
    M_RSP_DATA,
    M_RSP_STATUS,
    M_RSP_INDEX,
    M_RSP_CRC
  } mst_e;
  localparam int OPM_R = 0;
  localparam int OPM_W = 1;
  localparam int OPM_P = 2;

  mst_e                   m_st;
  int                     m_op;
  logic            [ 7:0] m_flags;
  logic            [ 7:0] m_cnt;
  logic            [31:0] m_addr;
  int unsigned            m_hi;
  int unsigned            m_j;
  logic            [ 7:0] m_crc;
  logic            [31:0] m_asm;
  logic            [31:0] m_buf         [256];
  int unsigned            m_k;
  int unsigned            m_lane;
  logic            [31:0] m_word;
  bit                     m_stop;
  logic            [ 7:0] m_head;
  logic            [ 7:0] m_status;
  logic            [ 7:0] m_index;
  logic            [ 7:0] m_rcrc;
  bit                     m_has_data;
  bit                     m_drain_after;
  bit                     m_valid;
  // Frames started and responses ended (K pushed), by the model.
  longint unsigned        m_frames;
  longint unsigned        m_rsps;
  // Statistics of what the stimulus reached.
  longint unsigned        n_st_seen     [ 16];
  longint unsigned        n_clocks;
  longint unsigned        n_waited;
  longint unsigned        n_noroom;
  longint unsigned        n_acc;
  longint unsigned        n_acc_w;
  longint unsigned        n_acc_kind    [  3];
  longint unsigned        n_dropped;
  longint unsigned        n_idle_gap;
  longint unsigned        n_resets;
  longint unsigned        n_reset_at    [ 12];
  longint unsigned        n_wrap;
  longint unsigned        n_big_read;
  longint unsigned        n_full_write;

  function automatic bit is_rx(input mst_e s);
    return s inside {M_IDLE, M_HDR, M_WDATA, M_CRC, M_DRAIN};
  endfunction

  function automatic bit is_rsp(input mst_e s);
    return s inside {M_RSP_HEAD, M_RSP_DATA, M_RSP_STATUS, M_RSP_INDEX, M_RSP_CRC};
  endfunction

  function automatic int unsigned m_n();
    return int'(m_cnt) + 1;
  endfunction

  function automatic logic [31:0] m_word_addr(input int unsigned k);
    return m_flags[4] ? m_addr : (m_addr + 32'(4 * k));
  endfunction

  function automatic logic [7:0] m_byte();
    case (m_st)
      M_RSP_HEAD:   return m_head;
      M_RSP_DATA:   return m_word[8*m_lane+:8];
      M_RSP_STATUS: return m_status;
      M_RSP_INDEX:  return m_index;
      default:      return m_rcrc;
    endcase
  endfunction

  // Abort status of an entry, first match (Entries in receive states).
  function automatic logic [7:0] abort_status(input ent_t e);
    if (e.kind == K_BREAK) return ST_BREAK;
    if (e.ovr) return ST_OVERRUN;
    if (e.kind == K_FE) return ST_FRAMING;
    return ST_GAP;
  endfunction

  // ---------------------------------------------------------------- latency monitor
  // Rows of the Latencies table (and the bound after a break or a gap).
  localparam int L_CRC_BAD = 0;  // CRC byte bad or bad command: pushes c+1..c+4, IDLE c+5
  localparam int L_BAD_ENT = 1;  // bad entry (also an unknown opcode): m+1..m+4, IDLE/DRAIN m+5
  localparam int L_BOUND = 2;  // GAP or BREAK in a frame / BREAK in DRAIN: the same, IDLE
  localparam int L_GAP_IDLE = 3;  // GAP with no frame in progress: IDLE m+1
  localparam int L_REQ_CRC = 4;  // checked read or write: WB_REQ c+1
  localparam int L_REQ_NEXT = 5;  // write access ends, burst not done: WB_REQ e+1
  localparam int L_READ0 = 6;  // read word 0 ends: head e+1, data e+2..e+5
  localparam int L_WLAST = 7;  // last write access ends: pushes e+1..e+4
  localparam int L_PING = 8;  // checked ping: RSP_HEAD c+1 (12 pushes)
  localparam int L_N = 9;
  bit              lw_on;
  int unsigned     lw_left;
  bit              lw_rx;
  int              lw_row;
  bit              lw_exact;
  bit              lx_on;
  longint unsigned lx_at;
  int              lx_row;
  bit              lr_on;
  longint unsigned lr_at;
  int              lr_row;
  longint unsigned n_lat      [L_N];
  longint unsigned n_lat_exact[L_N];

  function automatic void lat_win(input int row, input int unsigned pushes, input bit rx_after);
    if (lw_on || lr_on) fail("model: latency windows overlap");
    lw_on = 1'b1;
    lw_left = pushes;
    lw_rx = rx_after;
    lw_row = row;
    lw_exact = 1'b1;
  endfunction

  function automatic void lat_rx(input int row);
    lx_on  = 1'b1;
    lx_at  = now + 1;
    lx_row = row;
  endfunction

  function automatic void lat_req(input int row);
    lr_on  = 1'b1;
    lr_at  = now + 1;
    lr_row = row;
  endfunction

  function automatic void lat_reset();
    lw_on = 1'b0;
    lx_on = 1'b0;
    lr_on = 1'b0;
  endfunction

  // The DUT's outputs of this clock against the open windows.
  function automatic void lat_check();
    if (lw_on) begin
      n_lat[lw_row]++;
      if (tx_ready) begin
        chk(tx_push, $sformatf(
            "latency row %0d: no push in a clock with room (%0d left)", lw_row, lw_left));
        lw_left--;
        if (lw_left == 0) begin
          lw_on = 1'b0;
          if (lw_exact) n_lat_exact[lw_row]++;
          if (lw_rx) begin
            lx_on  = 1'b1;
            lx_at  = now + 1;
            lx_row = lw_row;
          end
        end
      end else begin
        lw_exact = 1'b0;
        chk(!tx_push, $sformatf("latency row %0d: push with no room", lw_row));
      end
      chk(!rx_pop && !req, $sformatf("latency row %0d: pop or request while responding", lw_row));
    end
    if (lr_on) begin
      n_lat[lr_row]++;
      if (now == lr_at) begin
        chk(req, $sformatf("latency row %0d: no request in clock %0d", lr_row, lr_at));
        if (req) n_lat_exact[lr_row]++;
        lr_on = 1'b0;
      end else chk(!req, $sformatf("latency row %0d: early request", lr_row));
    end
    if (lx_on && now == lx_at) begin
      lx_on = 1'b0;
      n_lat[lx_row]++;
      chk(rx_pop == rx_valid && !tx_push && !req, $sformatf(
          "latency row %0d: not in a receive state in clock %0d (pop %b valid %b push %b req %b)",
          lx_row,
          lx_at,
          rx_pop,
          rx_valid,
          tx_push,
          req
          ));
      if (rx_valid && rx_pop) n_lat_exact[lx_row]++;
    end
  endfunction

  // ---------------------------------------------------------------- model step
  function automatic void m_reset();
    m_st = M_IDLE;
    m_drain_after = 1'b0;
    lat_reset();
  endfunction

  function automatic void m_reject(input logic [7:0] st, input bit drain_after);
    m_head = HD_REJ;
    m_status = st;
    m_index = 8'h00;
    m_has_data = 1'b0;
    m_drain_after = drain_after;
    m_st = M_RSP_HEAD;
  endfunction

  // An entry other than a good byte, outside DRAIN.
  function automatic void m_abort(input ent_t e);
    bit gb;
    gb = (e.kind == K_GAP) || (e.kind == K_BREAK);
    m_reject(abort_status(e), !gb);
    lat_win(gb ? L_BOUND : L_BAD_ENT, 4, 1'b1);
  endfunction

  function automatic bit m_field_bad();
    return (m_flags[7:5] != 3'b000) || (m_flags[3:0] == 4'h0) || (m_addr[1:0] != 2'b00) ||
        (m_op == OPM_W && m_n() > W);
  endfunction

  // One clock of the engine: the current inputs (entry, room, access end).
  function automatic void m_step();
    ent_t e;
    bit   take;
    bit   good;
    e = ent_t'(rx_ent);
    take = is_rx(m_st) && rx_valid;
    good = take && (e.kind == K_BYTE) && !e.ovr;
    case (m_st)
      M_IDLE: begin
        if (take) begin
          if (e.kind == K_GAP && !e.ovr) begin
            n_idle_gap++;
            lat_rx(L_GAP_IDLE);
          end else begin
            m_frames++;
            if (good) begin
              m_crc = crc8(8'hFF, e.data);
              if (e.data == OP_R) begin
                m_op = OPM_R;
                m_hi = 0;
                m_st = M_HDR;
              end else if (e.data == OP_W) begin
                m_op = OPM_W;
                m_hi = 0;
                m_st = M_HDR;
              end else if (e.data == OP_P) begin
                m_op = OPM_P;
                m_st = M_CRC;
              end else begin
                m_reject(ST_BADCMD, 1'b1);
                lat_win(L_BAD_ENT, 4, 1'b1);
              end
            end else m_abort(e);
          end
        end
      end
      M_HDR: begin
        if (take) begin
          if (good) begin
            m_crc = crc8(m_crc, e.data);
            case (m_hi)
              0: m_flags = e.data;
              1: m_cnt = e.data;
              default: m_addr[8*(m_hi-2)+:8] = e.data;
            endcase
            m_hi++;
            if (m_hi == 6) begin
              m_j  = 0;
              m_st = (m_op == OPM_R) ? M_CRC : M_WDATA;
            end
          end else m_abort(e);
        end
      end
      M_WDATA: begin
        if (take) begin
          if (good) begin
            m_crc = crc8(m_crc, e.data);
            m_asm[8*(m_j%4)+:8] = e.data;
            if (m_j % 4 == 3 && m_j / 4 < W) m_buf[m_j/4] = m_asm;
            m_j++;
            if (m_j == 4 * m_n()) m_st = M_CRC;
          end else m_abort(e);
        end
      end
      M_CRC: begin
        if (take) begin
          if (good) begin
            if (e.data != m_crc) begin
              m_reject(ST_BADCRC, 1'b0);
              lat_win(L_CRC_BAD, 4, 1'b1);
            end else if (m_op != OPM_P && m_field_bad()) begin
              m_reject(ST_BADCMD, 1'b0);
              lat_win(L_CRC_BAD, 4, 1'b1);
            end else if (m_op == OPM_P) begin
              m_head = OP_P;
              m_has_data = 1'b1;
              m_k = 0;
              m_lane = 0;
              m_word = ID_WORD;
              m_status = ST_OK;
              m_index = 8'h00;
              m_drain_after = 1'b0;
              m_st = M_RSP_HEAD;
              lat_win(L_PING, 12, 1'b1);
            end else begin
              m_k = 0;
              m_stop = 1'b0;
              m_drain_after = 1'b0;
              m_st = M_WB_REQ;
              lat_req(L_REQ_CRC);
            end
          end else m_abort(e);
        end
      end
      M_DRAIN: begin
        if (take) begin
          if (e.kind == K_GAP) begin
            m_st = M_IDLE;
            lat_rx(L_GAP_IDLE);
          end else if (e.kind == K_BREAK) begin
            m_frames++;
            m_reject(ST_BREAK, 1'b0);
            lat_win(L_BOUND, 4, 1'b1);
          end else n_dropped++;
        end
      end
      M_WB_REQ: m_st = M_WB_WAIT;
      M_WB_WAIT: begin
        if (end_v) begin
          bit ok;
          ok = !end_err && !end_tmo;
          if (m_op == OPM_R) begin
            if (ok) m_word = end_dat;
            else begin
              m_status = end_err ? ST_WBERR : ST_TMO;
              m_index  = 8'(m_k);
              m_stop   = 1'b1;
              m_word   = '0;
            end
            m_head = OP_R;
            m_has_data = 1'b1;
            m_lane = 0;
            if (m_k == 0) begin
              m_st = M_RSP_HEAD;
              lat_win(L_READ0, 5, 1'b0);
            end else m_st = M_RSP_DATA;
          end else begin
            if (ok && m_k < m_n() - 1) begin
              m_k++;
              m_st = M_WB_REQ;
              lat_req(L_REQ_NEXT);
            end else begin
              m_status = ok ? ST_OK : (end_err ? ST_WBERR : ST_TMO);
              m_index = 8'(m_k);
              m_head = OP_W;
              m_has_data = 1'b0;
              m_st = M_RSP_HEAD;
              lat_win(L_WLAST, 4, 1'b1);
            end
          end
        end
      end
      M_RSP_HEAD: begin
        if (tx_ready) begin
          m_rcrc = crc8(8'hFF, m_head);
          m_st   = m_has_data ? M_RSP_DATA : M_RSP_STATUS;
        end
      end
      M_RSP_DATA: begin
        if (tx_ready) begin
          m_rcrc = crc8(m_rcrc, m_word[8*m_lane+:8]);
          if (m_lane < 3) m_lane++;
          else begin
            m_lane = 0;
            if (m_op == OPM_P) begin
              if (m_k == 0) begin
                m_k = 1;
                m_word = 32'(W);
              end else m_st = M_RSP_STATUS;
            end else if (m_k == m_n() - 1) begin
              if (!m_stop) begin
                m_status = ST_OK;
                m_index  = 8'(m_k);
              end
              m_st = M_RSP_STATUS;
            end else begin
              m_k++;
              if (m_stop) m_word = '0;
              else m_st = M_WB_REQ;
            end
          end
        end
      end
      M_RSP_STATUS: begin
        if (tx_ready) begin
          m_rcrc = crc8(m_rcrc, m_status);
          n_st_seen[m_status[3:0]]++;
          m_st = M_RSP_INDEX;
        end
      end
      M_RSP_INDEX: begin
        if (tx_ready) begin
          m_rcrc = crc8(m_rcrc, m_index);
          m_st   = M_RSP_CRC;
        end
      end
      M_RSP_CRC: begin
        if (tx_ready) begin
          m_rsps++;
          m_st = m_drain_after ? M_DRAIN : M_IDLE;
        end
      end
      default:  fail("model: bad state");
    endcase
  endfunction

  // ---------------------------------------------------------------- source, sink, stub
  ent_t                   rxq        [$];
  item_t                  pend       [$];
  int unsigned            src_wait;
  // Sink: 0 always room; 1 random stretches of room and no room.
  int                     sk_mode;
  int unsigned            sk_pct;
  int unsigned            sk_stretch;
  int unsigned            sk_left;
  bit                     sk_room;
  bit                     capture_on;
  logic            [ 7:0] cap        [$];
  acc_t                   acc_log    [$];
  // Master stub.
  bit                     sb_busy;
  longint unsigned        sb_end_at;
  int                     sb_kind;
  logic            [31:0] sb_dat;
  int unsigned            sb_t;
  int unsigned            sb_lmax;
  int unsigned            sb_perr;
  int unsigned            sb_ptmo;
  ans_t                   ans_q      [$];

  function automatic void stub_start();
    ans_t a;
    if (ans_q.size() > 0) a = ans_q.pop_front();
    else begin
      int unsigned r;
      r = $urandom_range(99);
      a.kind = (r < sb_perr) ? A_ERR : (r < sb_perr + sb_ptmo) ? A_TMO : A_ACK;
      a.lat = 1 + $urandom_range(((sb_lmax < sb_t) ? sb_lmax : sb_t) - 1);
      a.dat = $urandom;
    end
    // A timeout ends in the T-th CYC clock (ud_wb_master: no answer).
    if (a.kind == A_TMO) a.lat = sb_t;
    sb_busy = 1'b1;
    sb_kind = a.kind;
    sb_dat = a.dat;
    sb_end_at = now + a.lat;
    n_acc_kind[a.kind]++;
  endfunction

  always @(posedge clk) begin
    bit nx_end;
    if (!rst_n) begin
      // Synchronous reset: engine, both FIFOs and the master go idle.
      if (m_valid && m_st != M_IDLE) n_reset_at[m_st]++;
      m_valid = 1'b1;
      m_reset();
      rxq.delete();
      src_wait = 0;
      sb_busy  = 1'b0;
    end else if (m_valid) begin
      n_clocks++;
      if (rx_valid && !is_rx(m_st)) n_waited++;
      if (is_rsp(m_st) && !tx_ready) n_noroom++;
      // This clock's outputs against the model.
      lat_check();
      chk(rx_pop == (is_rx(m_st) && rx_valid), $sformatf(
          "pop %b, expected %b (model state %s, valid %b)",
          rx_pop,
          is_rx(
              m_st
          ) && rx_valid,
          m_st.name(),
          rx_valid
          ));
      if (rx_pop && !rx_valid) fail("pop of an empty RX FIFO");
      chk(tx_push == (is_rsp(m_st) && tx_ready), $sformatf(
          "push %b, expected %b (model state %s, room %b)",
          tx_push,
          is_rsp(
              m_st
          ) && tx_ready,
          m_st.name(),
          tx_ready
          ));
      if (tx_push && !tx_ready) fail("push into a full TX FIFO");
      if (tx_push && tx_ready && is_rsp(m_st))
        chk(tx_data == m_byte(), $sformatf(
            "pushed byte %02h, expected %02h (model state %s)", tx_data, m_byte(), m_st.name()));
      chk(req == (m_st == M_WB_REQ), $sformatf(
          "request %b, expected %b (model state %s)", req, m_st == M_WB_REQ, m_st.name()));
      if (req && m_st == M_WB_REQ) begin
        logic [31:0] a;
        a = m_word_addr(m_k);
        chk(
            req_we == (m_op == OPM_W) && req_adr == a[31:2] && req_sel == m_flags[3:0] &&
                (m_op != OPM_W || req_dat == m_buf[m_k]),
            $sformatf(
            "request word %0d: we %b adr %h sel %h dat %h, expected we %b adr %h sel %h dat %h",
            m_k,
            req_we,
            req_adr,
            req_sel,
            req_dat,
            m_op == OPM_W,
            a[31:2],
            m_flags[3:0],
            m_buf[m_k]
            ));
        if (m_k > 0 && !m_flags[4] && a < m_addr) n_wrap++;
      end
      if (req && sb_busy) fail("request while an access runs");
      // Captures.
      if (tx_push && tx_ready && capture_on) cap.push_back(tx_data);
      if (end_v) sb_busy = 1'b0;
      if (req && !sb_busy) begin
        acc_t ac;
        ac.we  = req_we;
        ac.adr = req_adr;
        ac.sel = req_sel;
        ac.dat = req_dat;
        if (capture_on) acc_log.push_back(ac);
        n_acc++;
        if (req_we) n_acc_w++;
        stub_start();
      end
      // The engine takes the clock.
      m_step();
      // The RX FIFO head goes with the pop.
      if (rx_pop && rx_valid && rxq.size() > 0) void'(rxq.pop_front());
    end
    // Arrivals into the RX FIFO, at most one a clock.
    if (rst_n && pend.size() > 0) begin
      if (src_wait >= pend[0].dly) begin
        rxq.push_back(pend[0].e);
        void'(pend.pop_front());
        src_wait = 0;
      end else src_wait++;
    end
    // Next clock's inputs.
    rx_valid <= (rxq.size() > 0);
    rx_ent   <= (rxq.size() > 0) ? rxq[0] : 11'($urandom);
    if (sk_mode == 0) sk_room = 1'b1;
    else begin
      if (sk_left == 0) begin
        sk_room = ($urandom_range(99) < sk_pct);
        sk_left = 1 + $urandom_range(sk_stretch);
      end
      sk_left--;
    end
    tx_ready <= sk_room;
    nx_end = sb_busy && (now + 1 == sb_end_at);
    end_v   <= nx_end;
    end_err <= nx_end && sb_kind == A_ERR;
    end_tmo <= nx_end && sb_kind == A_TMO;
    end_dat <= (nx_end && sb_kind == A_ACK) ? sb_dat : $urandom;
    now++;
  end

  // ---------------------------------------------------------------- frames
  function automatic byte_q_t f_ping();
    byte_q_t b;
    b = {OP_P};
    b.push_back(crc_of(b));
    return b;
  endfunction

  function automatic byte_q_t f_hdr(input logic [7:0] op, input logic [7:0] flags,
                                    input logic [7:0] cnt, input logic [31:0] addr);
    byte_q_t b;
    b = {op, flags, cnt, addr[7:0], addr[15:8], addr[23:16], addr[31:24]};
    return b;
  endfunction

  function automatic byte_q_t f_read(input logic [7:0] flags, input int unsigned n,
                                     input logic [31:0] addr);
    byte_q_t b;
    b = f_hdr(OP_R, flags, 8'(n - 1), addr);
    b.push_back(crc_of(b));
    return b;
  endfunction

  function automatic byte_q_t f_write(input logic [7:0] flags, input logic [31:0] addr,
                                      input logic [31:0] words[$]);
    byte_q_t b;
    b = f_hdr(OP_W, flags, 8'(words.size() - 1), addr);
    foreach (words[i]) for (int l = 0; l < 4; l++) b.push_back(words[i][8*l+:8]);
    b.push_back(crc_of(b));
    return b;
  endfunction

  // A response: head, data, status, index, K over head to index.
  function automatic byte_q_t r_make(input logic [7:0] head, input byte_q_t data,
                                     input logic [7:0] status, input logic [7:0] index);
    byte_q_t b;
    b = {head};
    foreach (data[i]) b.push_back(data[i]);
    b.push_back(status);
    b.push_back(index);
    b.push_back(crc_of(b));
    return b;
  endfunction

  function automatic byte_q_t r_rej(input logic [7:0] status);
    byte_q_t none;
    return r_make(HD_REJ, none, status, 8'h00);
  endfunction

  function automatic byte_q_t r_ping();
    byte_q_t d;
    d = {ID_WORD[7:0], ID_WORD[15:8], ID_WORD[23:16], ID_WORD[31:24]};
    for (int l = 0; l < 4; l++) d.push_back(8'(W >> (8 * l)));
    return r_make(OP_P, d, ST_OK, 8'h00);
  endfunction

  function automatic byte_q_t words_bytes(input logic [31:0] words[$]);
    byte_q_t d;
    foreach (words[i]) for (int l = 0; l < 4; l++) d.push_back(words[i][8*l+:8]);
    return d;
  endfunction

  function automatic acc_t acc(input bit we, input logic [31:0] a, input logic [3:0] sel,
                               input logic [31:0] dat);
    acc_t x;
    x.we  = we;
    x.adr = a[31:2];
    x.sel = sel;
    x.dat = dat;
    return x;
  endfunction

  function automatic acc_q_t aq1(input acc_t a);
    acc_q_t q;
    q.push_back(a);
    return q;
  endfunction

  function automatic acc_q_t aq2(input acc_t a, input acc_t b);
    acc_q_t q;
    q = aq1(a);
    q.push_back(b);
    return q;
  endfunction

  function automatic acc_q_t aq3(input acc_t a, input acc_t b, input acc_t c);
    acc_q_t q;
    q = aq2(a, b);
    q.push_back(c);
    return q;
  endfunction

  function automatic acc_q_t aq4(input acc_t a, input acc_t b, input acc_t c, input acc_t d);
    acc_q_t q;
    q = aq3(a, b, c);
    q.push_back(d);
    return q;
  endfunction

  function automatic acc_q_t aq5(input acc_t a, input acc_t b, input acc_t c, input acc_t d,
                                 input acc_t f);
    acc_q_t q;
    q = aq4(a, b, c, d);
    q.push_back(f);
    return q;
  endfunction

  // Bytes from a string of hex pairs separated by spaces ("50 A3").
  function automatic byte_q_t hx(input string s);
    byte_q_t q;
    for (int i = 0; i + 1 < s.len(); i += 3) q.push_back(8'(s.substr(i, i + 1).atohex()));
    return q;
  endfunction

  function automatic bit q_eq(input byte_q_t a, input byte_q_t b);
    if (a.size() != b.size()) return 1'b0;
    foreach (a[i]) if (a[i] != b[i]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic ans_t ans(input int kind, input int unsigned lat, input logic [31:0] dat);
    ans_t a;
    a.kind = kind;
    a.lat  = lat;
    a.dat  = dat;
    return a;
  endfunction

  // ---------------------------------------------------------------- stimulus
  task automatic send_ent(input logic ovr, input logic [1:0] kind, input logic [7:0] data,
                          input int unsigned dly = 0);
    item_t it;
    it.e.ovr = ovr;
    it.e.kind = kind;
    it.e.data = data;
    it.dly = dly;
    pend.push_back(it);
  endtask

  task automatic send_bytes(input byte_q_t b, input int unsigned dly = 0);
    foreach (b[i]) send_ent(1'b0, K_BYTE, b[i], dly);
  endtask

  task automatic send_gap(input int unsigned dly = 0);
    send_ent(1'b0, K_GAP, 8'h00, dly);
  endtask

  task automatic clocks(input int unsigned n);
    repeat (n) @(negedge clk);
  endtask

  // Until every entry is taken and the engine rests in IDLE or DRAIN with no
  // access, for four clocks.
  task automatic quiet();
    int unsigned n;
    int unsigned guard;
    n = 0;
    guard = 0;
    while (n < 4) begin
      @(negedge clk);
      if (pend.size() == 0 && rxq.size() == 0 && (m_st == M_IDLE || m_st == M_DRAIN) && !sb_busy)
        n++;
      else n = 0;
      guard++;
      if (guard > 2_000_000) begin
        fail("case did not come to rest");
        break;
      end
    end
  endtask

  // The captured response bytes and accesses since the last call against the
  // case's expectation.
  task automatic expect_out(input string name, input byte_q_t er, input acc_q_t ea);
    string s;
    chk(cap.size() == er.size(), $sformatf(
        "%s: %0d response bytes, expected %0d", name, cap.size(), er.size()));
    for (int i = 0; i < er.size() && i < cap.size(); i++)
      chk(cap[i] == er[i], $sformatf(
          "%s: response byte %0d is %02h, expected %02h", name, i, cap[i], er[i]));
    chk(acc_log.size() == ea.size(), $sformatf(
        "%s: %0d accesses, expected %0d", name, acc_log.size(), ea.size()));
    for (int i = 0; i < ea.size() && i < acc_log.size(); i++)
      chk(
          acc_log[i].we == ea[i].we && acc_log[i].adr == ea[i].adr &&
              acc_log[i].sel == ea[i].sel && (!ea[i].we || acc_log[i].dat == ea[i].dat),
          $sformatf(
          "%s: access %0d we %b adr %h sel %h dat %h, expected we %b adr %h sel %h dat %h",
          name,
          i,
          acc_log[i].we,
          acc_log[i].adr,
          acc_log[i].sel,
          acc_log[i].dat,
          ea[i].we,
          ea[i].adr,
          ea[i].sel,
          ea[i].dat
          ));
    cap.delete();
    acc_log.delete();
  endtask

  task automatic do_reset(input int unsigned n);
    @(negedge clk);
    rst_n = 1'b0;
    clocks(n);
    rst_n = 1'b1;
    n_resets++;
    cap.delete();
    acc_log.delete();
    ans_q.delete();
  endtask

  function automatic logic [31:0] rnd_addr();
    return {$urandom} & 32'hFFFF_FFFC;
  endfunction

  function automatic logic [7:0] rnd_flags();
    logic [3:0] sel;
    sel = 4'(1 + $urandom_range(14));
    return {3'b000, 1'($urandom), sel};
  endfunction

  // ---------------------------------------------------------------- directed
  task automatic t_directed();
    byte_q_t b, e, d, none;
    acc_q_t ea, noacc;
    logic [31:0] wq[$];
    logic [31:0] rq[$];
    logic [31:0] a;
    int unsigned n;

    // Unscripted accesses end with ACK.
    sb_perr = 0;
    sb_ptmo = 0;
    // The bench's CRC-8 against the specification's check value and examples.
    b = {8'h31, 8'h32, 8'h33, 8'h34, 8'h35, 8'h36, 8'h37, 8'h38, 8'h39};
    chk(crc_of(b) == 8'hD0, "CRC-8 check value of 123456789");
    chk(q_eq(f_ping(), hx("50 A3")), "ping frame of the examples");
    chk(q_eq(f_read(8'h0F, 2, 32'h1000), hx("52 0F 01 00 10 00 00 D5")),
        "read frame of the examples");
    wq = {32'h1234_5678};
    chk(q_eq(f_write(8'h0F, 32'h2004, wq), hx("57 0F 00 04 20 00 00 78 56 34 12 1D")),
        "write frame of the examples");
    chk(q_eq(r_rej(ST_BADCRC), hx("45 03 00 1A")), "bad CRC response of the examples");
    chk(q_eq(r_rej(ST_BREAK), hx("45 07 00 6F")), "break response of the examples");
    if (W == 16)
      chk(q_eq(r_ping(), hx("50 00 01 44 55 10 00 00 00 00 00 72")),
          "ping response of the examples");

    // Ping.
    send_bytes(f_ping());
    quiet();
    if (W == 16) e = hx("50 00 01 44 55 10 00 00 00 00 00 72");
    else e = r_ping();
    expect_out("ping", e, noacc);

    // The read example: 2 words from 0x1000, SEL 1111, auto-increment.
    ans_q = {ans(A_ACK, 1, 32'h4433_2211), ans(A_ACK, 3, 32'h8877_6655)};
    send_bytes(hx("52 0F 01 00 10 00 00 D5"));
    quiet();
    expect_out("read example", hx("52 11 22 33 44 55 66 77 88 00 01 71"), aq2(
               acc(0, 32'h1000, 4'hF, 0), acc(0, 32'h1004, 4'hF, 0)));

    // The write example.
    ans_q = {ans(A_ACK, 2, 0)};
    send_bytes(hx("57 0F 00 04 20 00 00 78 56 34 12 1D"));
    quiet();
    expect_out("write example", hx("57 00 00 46"), aq1(acc(1, 32'h2004, 4'hF, 32'h1234_5678)));

    // Bad CRC: nothing run, IDLE after, the next byte a new frame.
    b = f_read(8'h0F, 2, 32'h1000);
    b[$] ^= 8'h01;
    send_bytes(b);
    send_bytes(f_ping());
    quiet();
    e = hx("45 03 00 1A");
    e = {e, r_ping()};
    expect_out("bad CRC then ping", e, noacc);
    wq = {32'hDEAD_BEEF};
    b  = f_write(8'h0F, 32'h40, wq);
    b[$] ^= 8'h80;
    send_bytes(b);
    quiet();
    expect_out("write, bad CRC", r_rej(ST_BADCRC), noacc);

    // A break with no frame in progress, with ovr 0 and 1.
    send_ent(1'b0, K_BREAK, 8'h00);
    quiet();
    expect_out("break in IDLE", hx("45 07 00 6F"), noacc);
    send_ent(1'b1, K_BREAK, 8'h00);
    quiet();
    expect_out("break in IDLE with ovr", r_rej(ST_BREAK), noacc);

    // Gaps with no frame in progress: no response.
    send_gap();
    send_gap(3);
    send_gap(0);
    quiet();
    expect_out("gaps in IDLE", none, noacc);

    // Fixed address, non-contiguous SEL, 3 words.
    ans_q = {
      ans(A_ACK, 1, 32'hA1A2_A3A4), ans(A_ACK, 5, 32'hB1B2_B3B4), ans(A_ACK, 2, 32'hC1C2C3C4)
    };
    send_bytes(f_read(8'h15, 3, 32'h0000_0100));
    quiet();
    rq = {32'hA1A2_A3A4, 32'hB1B2_B3B4, 32'hC1C2C3C4};
    expect_out("read fixed", r_make(OP_R, words_bytes(rq), ST_OK, 8'h02), aq3(
               acc(0, 32'h100, 4'h5, 0), acc(0, 32'h100, 4'h5, 0), acc(0, 32'h100, 4'h5, 0)));

    // Auto-increment across 2^32.
    rq = {1, 2, 3, 4};
    foreach (rq[i]) ans_q.push_back(ans(A_ACK, 1 + i, rq[i]));
    send_bytes(f_read(8'h03, 4, 32'hFFFF_FFF8));
    quiet();
    expect_out("read wrap", r_make(OP_R, words_bytes(rq), ST_OK, 8'h03), aq4(
               acc(
                   0, 32'hFFFF_FFF8, 4'h3, 0
               ),
               acc(
                   0, 32'hFFFF_FFFC, 4'h3, 0
               ),
               acc(
                   0, 32'h0, 4'h3, 0
               ),
               acc(
                   0, 32'h4, 4'h3, 0)
               ));
    n = (W >= 2) ? 2 : 1;
    wq.delete();
    ea.delete();
    for (int i = 0; i < int'(n); i++) begin
      wq.push_back($urandom);
      ea.push_back(acc(1, 32'hFFFF_FFFC + 32'(4 * i), 4'hC, wq[i]));
    end
    send_bytes(f_write(8'h0C, 32'hFFFF_FFFC, wq));
    quiet();
    expect_out("write wrap", r_make(OP_W, none, ST_OK, 8'(n - 1)), ea);
    // Fixed-address write burst.
    wq.delete();
    ea.delete();
    for (int i = 0; i < int'(n); i++) begin
      wq.push_back($urandom);
      ea.push_back(acc(1, 32'h8000_0010, 4'h9, wq[i]));
    end
    send_bytes(f_write(8'h19, 32'h8000_0010, wq));
    quiet();
    expect_out("write fixed", r_make(OP_W, none, ST_OK, 8'(n - 1)), ea);

    // Read counts 1 and 256.
    ans_q = {ans(A_ACK, 1, 32'h0BAD_F00D)};
    send_bytes(f_read(8'h01, 1, 32'h0000_0004));
    quiet();
    rq = {32'h0BAD_F00D};
    expect_out("read 1", r_make(OP_R, words_bytes(rq), ST_OK, 8'h00), aq1(acc(0, 32'h4, 4'h1, 0)));
    rq.delete();
    ea.delete();
    a = 32'h0000_F000;
    for (int i = 0; i < 256; i++) begin
      rq.push_back($urandom);
      ans_q.push_back(ans(A_ACK, 1 + $urandom_range(4), rq[i]));
      ea.push_back(acc(0, a + 32'(4 * i), 4'hF, 0));
    end
    send_bytes(f_read(8'h0F, 256, a));
    quiet();
    expect_out("read 256", r_make(OP_R, words_bytes(rq), ST_OK, 8'hFF), ea);
    n_big_read++;

    // Write counts 1 and WR_WORDS.
    wq = {32'hCAFE_0001};
    send_bytes(f_write(8'h01, 32'h0000_0020, wq));
    quiet();
    expect_out("write 1", r_make(OP_W, none, ST_OK, 8'h00), aq1(acc(1, 32'h20, 4'h1, 32'hCAFE_0001)
               ));
    wq.delete();
    ea.delete();
    a = 32'h1234_0000;
    for (int i = 0; i < int'(W); i++) begin
      wq.push_back($urandom);
      ans_q.push_back(ans(A_ACK, 1 + $urandom_range(6), 0));
      ea.push_back(acc(1, a + 32'(4 * i), 4'hF, wq[i]));
    end
    send_bytes(f_write(8'h0F, a, wq));
    quiet();
    expect_out("write WR_WORDS", r_make(OP_W, none, ST_OK, 8'(W - 1)), ea);
    n_full_write++;

    // A write count over WR_WORDS: bad command after the CRC, nothing
    // written, the length from the header (a ping right after is answered).
    wq.delete();
    for (int i = 0; i < int'(W) + 1; i++) wq.push_back($urandom);
    send_bytes(f_write(8'h0F, 32'h100, wq));
    send_bytes(f_ping());
    quiet();
    e = r_rej(ST_BADCMD);
    e = {e, r_ping()};
    expect_out("write over WR_WORDS", e, noacc);
    if (W < 32) begin
      // The largest count, 256 words, also a bad command at any WR_WORDS.
      wq.delete();
      for (int i = 0; i < 256; i++) wq.push_back($urandom);
      send_bytes(f_write(8'h0F, 32'h100, wq));
      quiet();
      expect_out("write 256 words", r_rej(ST_BADCMD), noacc);
    end

    // Field rules: reserved flag bits, SEL 0, address bits 1:0; IDLE after.
    for (int i = 0; i < 5; i++) begin
      logic [7:0] fl;
      case (i)
        0: fl = 8'h2F;
        1: fl = 8'h4F;
        2: fl = 8'h8F;
        3: fl = 8'h00;
        default: fl = 8'h10;
      endcase
      send_bytes(f_read(fl, 1, 32'h100));
      wq = {32'h1};
      send_bytes(f_write(fl, 32'h100, wq));
    end
    send_bytes(f_read(8'h0F, 1, 32'h101));
    send_bytes(f_read(8'h0F, 1, 32'h102));
    wq = {32'h1};
    send_bytes(f_write(8'h0F, 32'h103, wq));
    send_bytes(f_ping());
    quiet();
    e.delete();
    for (int i = 0; i < 13; i++) e = {e, r_rej(ST_BADCMD)};
    e = {e, r_ping()};
    expect_out("field rules", e, noacc);

    // Unknown opcodes: BAD_CMD, then DRAIN drops bytes (a whole ping, a
    // framing error, an overrun byte) until a gap; out by a break too.
    send_bytes(hx("00"));
    send_bytes(f_ping());
    send_ent(1'b0, K_FE, 8'h50);
    send_ent(1'b1, K_BYTE, 8'h50);
    send_gap();
    send_bytes(f_ping());
    send_bytes(hx("FF 52 0F"));
    send_ent(1'b0, K_BREAK, 8'h00);
    send_bytes(hx("51"));
    send_ent(1'b1, K_BREAK, 8'h00);
    send_bytes(f_ping());
    quiet();
    e = r_rej(ST_BADCMD);
    e = {e, r_ping()};
    e = {e, r_rej(ST_BADCMD)};
    e = {e, r_rej(ST_BREAK)};
    e = {e, r_rej(ST_BADCMD)};
    e = {e, r_rej(ST_BREAK)};
    e = {e, r_ping()};
    expect_out("unknown opcodes, DRAIN", e, noacc);

    // Access ends: ERR and timeout on reads (at word 0, in the middle, at the
    // last word) and on writes.
    ans_q = {ans(A_ERR, 1, 0)};
    send_bytes(f_read(8'h0F, 3, 32'h200));
    quiet();
    rq = {0, 0, 0};
    expect_out("read ERR at 0", r_make(OP_R, words_bytes(rq), ST_WBERR, 8'h00), aq1(
               acc(0, 32'h200, 4'hF, 0)));
    ans_q = {ans(A_ACK, 2, 32'h1111_1111), ans(A_TMO, 0, 0)};
    send_bytes(f_read(8'h0F, 4, 32'h200));
    quiet();
    rq = {32'h1111_1111, 0, 0, 0};
    expect_out("read timeout at 1", r_make(OP_R, words_bytes(rq), ST_TMO, 8'h01), aq2(
               acc(0, 32'h200, 4'hF, 0), acc(0, 32'h204, 4'hF, 0)));
    ans_q = {ans(A_ACK, 1, 32'h2222_2222), ans(A_ACK, 1, 32'h3333_3333), ans(A_ERR, 4, 0)};
    send_bytes(f_read(8'h0F, 3, 32'h300));
    quiet();
    rq = {32'h2222_2222, 32'h3333_3333, 0};
    expect_out("read ERR at last", r_make(OP_R, words_bytes(rq), ST_WBERR, 8'h02), aq3(
               acc(0, 32'h300, 4'hF, 0), acc(0, 32'h304, 4'hF, 0), acc(0, 32'h308, 4'hF, 0)));
    ans_q = {ans(A_TMO, 0, 0)};
    send_bytes(f_read(8'h0F, 1, 32'h300));
    quiet();
    rq = {0};
    expect_out("read timeout at 0", r_make(OP_R, words_bytes(rq), ST_TMO, 8'h00), aq1(
               acc(0, 32'h300, 4'hF, 0)));
    n = (W >= 3) ? 3 : 1;
    wq.delete();
    ea.delete();
    for (int i = 0; i < int'(n); i++) wq.push_back($urandom);
    for (int i = 0; i < int'(n) - 1; i++) begin
      ans_q.push_back(ans(A_ACK, 1, 0));
      ea.push_back(acc(1, 32'h400 + 32'(4 * i), 4'hF, wq[i]));
    end
    ans_q.push_back(ans(A_ERR, 3, 0));
    ea.push_back(acc(1, 32'h400 + 32'(4 * (n - 1)), 4'hF, wq[n-1]));
    send_bytes(f_write(8'h0F, 32'h400, wq));
    quiet();
    expect_out("write ERR at last", r_make(OP_W, none, ST_WBERR, 8'(n - 1)), ea);
    ans_q = {ans(A_TMO, 0, 0)};
    send_bytes(f_write(8'h0F, 32'h400, wq));
    quiet();
    expect_out("write timeout at 0", r_make(OP_W, none, ST_TMO, 8'h00), aq1(
               acc(1, 32'h400, 4'hF, wq[0])));
    if (W >= 3) begin
      ans_q = {ans(A_ACK, 1, 0), ans(A_ERR, 1, 0)};
      send_bytes(f_write(8'h0F, 32'h500, wq));
      quiet();
      expect_out("write ERR at 1", r_make(OP_W, none, ST_WBERR, 8'h01), aq2(
                 acc(1, 32'h500, 4'hF, wq[0]), acc(1, 32'h504, 4'hF, wq[1])));
    end

    // Framing errors: in IDLE, in HDR, as the CRC byte (DRAIN after).
    send_ent(1'b0, K_FE, 8'h52);
    send_bytes(hx("0F 00"));
    send_gap();
    b = f_read(8'h0F, 1, 32'h10);
    for (int i = 0; i < 3; i++) send_ent(1'b0, K_BYTE, b[i]);
    send_ent(1'b0, K_FE, b[3]);
    for (int i = 4; i < b.size(); i++) send_ent(1'b0, K_BYTE, b[i]);
    send_gap();
    for (int i = 0; i < b.size() - 1; i++) send_ent(1'b0, K_BYTE, b[i]);
    send_ent(1'b0, K_FE, b[$]);
    send_gap();
    quiet();
    e.delete();
    for (int i = 0; i < 3; i++) e = {e, r_rej(ST_FRAMING)};
    expect_out("framing", e, noacc);

    // Overrun: a byte with ovr in IDLE, in WDATA (DRAIN after); a GAP and a
    // FE with ovr (OVERRUN, first match), the GAP back to IDLE.
    send_ent(1'b1, K_BYTE, 8'h50);
    send_bytes(hx("A3"));
    send_gap();
    wq = {32'h5555_AAAA};
    b  = f_write(8'h0F, 32'h10, wq);
    for (int i = 0; i < 9; i++) send_ent(1'b0, K_BYTE, b[i]);
    send_ent(1'b1, K_BYTE, b[9]);
    for (int i = 10; i < b.size(); i++) send_ent(1'b0, K_BYTE, b[i]);
    send_gap();
    send_ent(1'b1, K_GAP, 8'h00);
    send_bytes(b[0:3]);
    send_ent(1'b1, K_GAP, 8'h00);
    send_bytes(f_ping());
    send_bytes(b[0:1]);
    send_ent(1'b1, K_FE, b[2]);
    send_gap();
    quiet();
    d = r_ping();
    // Responses: byte in IDLE, byte in WDATA, GAP ovr in IDLE, GAP ovr in HDR, then ping, FE ovr.
    e.delete();
    for (int i = 0; i < 4; i++) e = {e, r_rej(ST_OVERRUN)};
    foreach (d[i]) e.push_back(d[i]);
    e = {e, r_rej(ST_OVERRUN)};
    expect_out("overrun", e, noacc);

    // Gaps inside a frame: in HDR, in WDATA, before the CRC byte; IDLE after.
    b = f_write(8'h0F, 32'h10, wq);
    send_bytes(b[0:2]);
    send_gap();
    send_bytes(b[0:8]);
    send_gap();
    send_bytes(b[0:$-1]);
    send_gap();
    send_bytes(f_ping());
    quiet();
    e.delete();
    for (int i = 0; i < 3; i++) e = {e, r_rej(ST_GAP)};
    foreach (d[i]) e.push_back(d[i]);
    expect_out("gap in frame", e, noacc);

    // Breaks inside a frame: in HDR, in WDATA, at the CRC byte; a break in
    // DRAIN; IDLE after.
    send_bytes(b[0:4]);
    send_ent(1'b0, K_BREAK, 8'h00);
    send_bytes(b[0:9]);
    send_ent(1'b1, K_BREAK, 8'h00);
    send_bytes(b[0:$-1]);
    send_ent(1'b0, K_BREAK, 8'h00);
    send_bytes(hx("99 01"));
    send_ent(1'b0, K_BREAK, 8'h00);
    send_bytes(f_ping());
    quiet();
    e.delete();
    for (int i = 0; i < 2; i++) e = {e, r_rej(ST_BREAK)};
    e = {e, r_rej(ST_BREAK)};
    e = {e, r_rej(ST_BADCMD)};
    e = {e, r_rej(ST_BREAK)};
    foreach (d[i]) e.push_back(d[i]);
    expect_out("break in frame", e, noacc);

    // Entries arriving while a command runs wait in the RX FIFO: a read of
    // 4 words with slow answers, then a write and a ping sent right behind it.
    begin
      longint unsigned w0;
      w0 = n_waited;
      rq = {32'h0101_0101, 32'h0202_0202, 32'h0303_0303, 32'h0404_0404};
      foreach (rq[i]) ans_q.push_back(ans(A_ACK, 20 + i, rq[i]));
      ans_q.push_back(ans(A_ACK, 9, 0));
      wq = {32'h7777_8888};
      send_bytes(f_read(8'h0F, 4, 32'h600));
      send_bytes(f_write(8'h0F, 32'h700, wq));
      send_bytes(f_ping());
      quiet();
      e = r_make(OP_R, words_bytes(rq), ST_OK, 8'h03);
      e = {e, r_make(OP_W, none, ST_OK, 8'h00)};
      foreach (d[i]) e.push_back(d[i]);
      expect_out("entries wait", e, aq5(
                 acc(
                     0, 32'h600, 4'hF, 0
                 ),
                 acc(
                     0, 32'h604, 4'hF, 0
                 ),
                 acc(
                     0, 32'h608, 4'hF, 0
                 ),
                 acc(
                     0, 32'h60C, 4'hF, 0
                 ),
                 acc(
                     1, 32'h700, 4'hF, wq[0])
                 ));
      chk(n_waited - w0 > 100, $sformatf("entries waited only %0d clocks", n_waited - w0));
    end

    // The same cases again with the TX FIFO short of room.
    sk_mode = 1;
    sk_pct = 40;
    sk_stretch = 12;
    ans_q = {ans(A_ACK, 1, 32'h4433_2211), ans(A_ACK, 3, 32'h8877_6655)};
    send_bytes(f_read(8'h0F, 2, 32'h1000));
    b = f_read(8'h0F, 2, 32'h1000);
    b[$] ^= 8'h01;
    send_bytes(b);
    send_ent(1'b0, K_FE, 8'h00);
    send_ent(1'b0, K_BREAK, 8'h00);
    send_bytes(f_ping());
    quiet();
    e = hx("52 11 22 33 44 55 66 77 88 00 01 71");
    e = {e, r_rej(ST_BADCRC)};
    e = {e, r_rej(ST_FRAMING)};
    e = {e, r_rej(ST_BREAK)};
    foreach (d[i]) e.push_back(d[i]);
    expect_out("short of room", e, aq2(acc(0, 32'h1000, 4'hF, 0), acc(0, 32'h1004, 4'hF, 0)));
    sk_mode = 0;

    // Every status code in a response, and every latency row reached.
    for (int s = 0; s <= 8; s++)
      chk(n_st_seen[s] > 0, $sformatf("status %0d never in a response", s));
    // (At WR_WORDS 1 a write burst has one access: no next request.)
    for (int r = 0; r < L_N; r++)
      if (r != L_REQ_NEXT || W > 1)
        chk(n_lat_exact[r] > 0, $sformatf("latency row %0d never checked with room", r));
  endtask

  // ---------------------------------------------------------------- random
  int unsigned rd_spacing;  // 0 back to back, else the largest spacing

  function automatic int unsigned rnd_dly();
    if (rd_spacing == 0) return 0;
    return ($urandom_range(3) == 0) ? $urandom_range(rd_spacing) : 0;
  endfunction

  function automatic int unsigned rnd_count(input int unsigned top);
    int unsigned r;
    r = $urandom_range(99);
    if (r < 60) return 1 + $urandom_range((top < 4 ? top : 4) - 1);
    if (r < 85) return 1 + $urandom_range(top - 1);
    return top;
  endfunction

  // A good frame of a random kind with valid fields.
  function automatic byte_q_t rnd_good();
    int unsigned r;
    logic [31:0] wq[$];
    logic [31:0] a;
    r = $urandom_range(9);
    a = ($urandom_range(9) == 0) ? (32'hFFFF_FFFC - 32'(4 * $urandom_range(3))) : rnd_addr();
    if (r < 4) begin
      int unsigned n;
      n = ($urandom_range(40) == 0) ? 256 : rnd_count(16);
      return f_read(rnd_flags(), n, a);
    end
    if (r < 8) begin
      int unsigned n;
      n = rnd_count(W);
      for (int i = 0; i < int'(n); i++) wq.push_back($urandom);
      return f_write(rnd_flags(), a, wq);
    end
    return f_ping();
  endfunction

  // One random frame, good or corrupted, with its spacing.
  task automatic rnd_frame();
    byte_q_t b;
    int unsigned r;
    int unsigned pos;
    r   = $urandom_range(99);
    b   = rnd_good();
    pos = $urandom_range(b.size() - 1);
    if (r < 55) send_bytes_rnd(b);
    else if (r < 62) begin
      // Bad CRC.
      b[$] ^= 8'(1 + $urandom_range(254));
      send_bytes_rnd(b);
    end else if (r < 68) begin
      // A field rule broken, CRC good.
      logic [31:0] wq[$];
      int unsigned f;
      f = $urandom_range(4);
      if (f == 4) begin
        int unsigned n;
        n = W + 1 + $urandom_range(3);
        if (n > 256) n = 256;
        for (int i = 0; i < int'(n); i++) wq.push_back($urandom);
        b = f_write(8'h0F, rnd_addr(), wq);
      end else begin
        logic [ 7:0] fl;
        logic [31:0] a;
        fl = rnd_flags();
        a  = rnd_addr();
        case (f)
          0: fl[7:5] = 3'(1 + $urandom_range(6));
          1: fl[3:0] = 4'h0;
          default: a[1:0] = 2'(1 + $urandom_range(2));
        endcase
        if ($urandom_range(1) == 0) b = f_read(fl, 1 + $urandom_range(3), a);
        else begin
          wq.push_back($urandom);
          b = f_write(fl, a, wq);
        end
      end
      send_bytes_rnd(b);
    end else if (r < 72) begin
      // Unknown opcode and some bytes.
      logic [7:0] op;
      op = 8'($urandom);
      if (op inside {OP_R, OP_W, OP_P}) op = 8'h00;
      send_ent(1'b0, K_BYTE, op, rnd_dly());
      repeat ($urandom_range(6)) send_ent(1'b0, K_BYTE, 8'($urandom), rnd_dly());
    end else if (r < 78) begin
      // Cut short by a gap.
      for (int i = 0; i < int'(pos); i++) send_ent(1'b0, K_BYTE, b[i], rnd_dly());
      send_ent(1'($urandom_range(5) == 0), K_GAP, 8'h00, rnd_dly());
    end else if (r < 86) begin
      // A framing error or a lost byte at pos, the rest sent.
      for (int i = 0; i < b.size(); i++)
      if (i == int'(pos)) begin
        if ($urandom_range(1) == 0) send_ent(1'($urandom_range(3) == 0), K_FE, b[i], rnd_dly());
        else send_ent(1'b1, K_BYTE, b[i], rnd_dly());
      end else send_ent(1'b0, K_BYTE, b[i], rnd_dly());
    end else if (r < 92) begin
      // A break at pos, the rest dropped or sent.
      bit rest;
      rest = 1'($urandom);
      for (int i = 0; i < b.size(); i++) begin
        if (i == int'(pos)) send_ent(1'($urandom_range(5) == 0), K_BREAK, 8'h00, rnd_dly());
        if (i >= int'(pos) && !rest) break;
        send_ent(1'b0, K_BYTE, b[i], rnd_dly());
      end
    end else begin
      // Stray entries: gaps, breaks, random bytes.
      repeat (1 + $urandom_range(
          3
      )) begin
        int unsigned k;
        k = $urandom_range(3);
        send_ent(1'($urandom_range(7) == 0), 2'(k), (k < 2) ? 8'($urandom) : 8'h00, rnd_dly());
      end
    end
    // The host waits for a gap now and then.
    if ($urandom_range(2) == 0) send_ent(1'b0, K_GAP, 8'h00, rnd_dly());
  endtask

  task automatic send_bytes_rnd(input byte_q_t b);
    foreach (b[i]) send_ent(1'b0, K_BYTE, b[i], rnd_dly());
  endtask

  task automatic rnd_knobs();
    rd_spacing = ($urandom_range(2) == 0) ? 0 : $urandom_range(30);
    sk_mode = ($urandom_range(2) == 0) ? 0 : 1;
    sk_pct = 10 + $urandom_range(80);
    sk_stretch = 1 + $urandom_range(40);
    sb_t = 1 + $urandom_range(24);
    sb_lmax = 1 + $urandom_range(8);
    sb_perr = $urandom_range(8);
    sb_ptmo = $urandom_range(8);
  endtask

  task automatic t_random();
    int unsigned rounds = 40;
    void'($value$plusargs("rounds=%d", rounds));
    capture_on = 1'b0;
    for (int r = 0; r < int'(rounds); r++) begin
      rnd_knobs();
      repeat (20 + $urandom_range(
          20
      )) begin
        rnd_frame();
        // Keep a few frames ahead of the engine.
        while (pend.size() > 200) clocks(8);
      end
      quiet();
    end
    sk_mode = 0;
    for (int s = 0; s <= 8; s++)
      chk(n_st_seen[s] > 0, $sformatf("status %0d never in a response", s));
    chk(
        n_acc_kind[A_ACK] > 100 && n_acc_kind[A_ERR] > 5 && n_acc_kind[A_TMO] > 5 &&
            n_acc_w > 50 && n_noroom > 100 && n_waited > 100 && n_dropped > 5 && n_wrap > 0,
        "random stimulus too weak");
  endtask

  // ---------------------------------------------------------------- reset
  // A reset at a chosen point of a command (in HDR, WDATA, during an access,
  // during a response, at a random clock), the model reset in step; after it
  // the engine answers a ping, a write and a read exactly.
  task automatic after_reset_check(input string name);
    byte_q_t e, none;
    logic [31:0] wq[$];
    logic [31:0] rq[$];
    sk_mode = 0;
    wq = {$urandom};
    rq = {$urandom};
    ans_q = {ans(A_ACK, 1 + $urandom_range(3), 0), ans(A_ACK, 1 + $urandom_range(3), rq[0])};
    // The first frame after the reset is a write or a read as often as a ping.
    if ($urandom_range(1) == 0) begin
      send_bytes(f_ping());
      e = r_ping();
    end
    send_bytes(f_write(8'h0F, 32'h900, wq));
    send_bytes(f_read(8'h0F, 1, 32'h904));
    quiet();
    e = {e, r_make(OP_W, none, ST_OK, 8'h00)};
    e = {e, r_make(OP_R, words_bytes(rq), ST_OK, 8'h00)};
    expect_out(name, e, aq2(acc(1, 32'h900, 4'hF, wq[0]), acc(0, 32'h904, 4'hF, 0)));
  endtask

  task automatic t_reset();
    int unsigned rounds = 60;
    void'($value$plusargs("rounds=%d", rounds));
    capture_on = 1'b1;
    for (int r = 0; r < int'(rounds); r++) begin
      int unsigned target;
      int unsigned guard;
      bit hit;
      rnd_knobs();
      sb_lmax = 1 + $urandom_range(20);
      sb_t = sb_lmax + $urandom_range(10);
      target = r % 5;
      // Traffic: a long write and a long read first, then random frames.
      begin
        logic [31:0] wq[$];
        for (int i = 0; i < int'(W); i++) wq.push_back($urandom);
        send_bytes_rnd(f_write(8'h0F, rnd_addr(), wq));
        send_bytes_rnd(f_read(8'h0F, 2 + $urandom_range(30), rnd_addr()));
        repeat (10) rnd_frame();
      end
      hit   = 1'b0;
      guard = 0;
      if (target == 4) begin
        clocks($urandom_range(3000));
        hit = 1'b1;
      end else
        while (!hit && guard < 200_000) begin
          @(negedge clk);
          guard++;
          case (target)
            0: hit = (m_st == M_HDR) && ($urandom_range(3) == 0);
            1: hit = (m_st == M_WDATA) && ($urandom_range(7) == 0);
            2: hit = sb_busy && ($urandom_range(3) == 0);
            default: hit = (m_st == M_RSP_DATA) && ($urandom_range(7) == 0);
          endcase
          if (pend.size() == 0 && rxq.size() == 0 && m_st inside {M_IDLE, M_DRAIN}) begin
            // Nothing left to hit: more traffic.
            repeat (5) rnd_frame();
          end
        end
      chk(hit, $sformatf("round %0d: reset point %0d never reached", r, target));
      pend.delete();
      do_reset(1 + $urandom_range(2));
      after_reset_check($sformatf("after reset %0d (point %0d)", r, target));
    end
    chk(
        n_reset_at[M_HDR] > 0 && n_reset_at[M_WDATA] > 0 && n_reset_at[M_WB_WAIT] > 0 &&
            n_reset_at[M_RSP_DATA] > 0,
        "no reset in HDR, WDATA, an access or a response");
  endtask

  // ---------------------------------------------------------------- run
  initial begin
    longint unsigned limit_clocks = 4_000_000;
    void'($value$plusargs("max_clocks=%d", limit_clocks));
    repeat (limit_clocks) @(posedge clk);
    $display("TEST FAILED: watchdog, no end after %0d clocks", limit_clocks);
    $fatal(1, "watchdog: no end after %0d clocks", limit_clocks);
  end

  initial begin
    int unsigned seed = 1;
    n_checks = 0;
    n_fail = 0;
    now = 0;
    m_valid = 1'b0;
    m_frames = 0;
    m_rsps = 0;
    m_st = M_IDLE;
    lat_reset();
    foreach (n_st_seen[i]) n_st_seen[i] = 0;
    foreach (n_lat[i]) begin
      n_lat[i] = 0;
      n_lat_exact[i] = 0;
    end
    foreach (n_acc_kind[i]) n_acc_kind[i] = 0;
    foreach (n_reset_at[i]) n_reset_at[i] = 0;
    n_clocks = 0;
    n_waited = 0;
    n_noroom = 0;
    n_acc = 0;
    n_acc_w = 0;
    n_dropped = 0;
    n_idle_gap = 0;
    n_resets = 0;
    n_wrap = 0;
    n_big_read = 0;
    n_full_write = 0;
    src_wait = 0;
    sk_mode = 0;
    sk_pct = 50;
    sk_stretch = 10;
    sk_left = 0;
    sk_room = 1'b1;
    capture_on = 1'b1;
    sb_busy = 1'b0;
    sb_t = 16;
    sb_lmax = 6;
    sb_perr = 5;
    sb_ptmo = 5;
    rd_spacing = 0;
    test_name = "directed";
    void'($value$plusargs("test=%s", test_name));
    if ($value$plusargs("seed=%d", seed)) process::self().srandom(seed);
    rst_n = 1'b0;
    rx_valid = 1'b0;
    rx_ent = '0;
    tx_ready = 1'b1;
    end_v = 1'b0;
    end_err = 1'b0;
    end_tmo = 1'b0;
    end_dat = '0;
    clocks(3);
    rst_n = 1'b1;
    if (test_name == "directed") t_directed();
    else if (test_name == "random") t_random();
    else if (test_name == "reset") t_reset();
    else fail($sformatf("unknown test %s", test_name));
    clocks(10);
    $display(
        "WR_WORDS %0d: %0d clocks, %0d frames, %0d responses, %0d accesses (%0d writes; ACK %0d ERR %0d timeout %0d), %0d resets",
        W, n_clocks, m_frames, m_rsps, n_acc, n_acc_w, n_acc_kind[A_ACK], n_acc_kind[A_ERR],
        n_acc_kind[A_TMO], n_resets);
    $display(
        "statuses: OK %0d WB_ERR %0d TIMEOUT %0d BAD_CRC %0d BAD_CMD %0d FRAMING %0d OVERRUN %0d BREAK %0d GAP %0d",
        n_st_seen[0], n_st_seen[1], n_st_seen[2], n_st_seen[3], n_st_seen[4], n_st_seen[5],
        n_st_seen[6], n_st_seen[7], n_st_seen[8]);
    $display(
        "clocks with entries waiting %0d, response clocks with no room %0d, drained %0d, wraps %0d",
        n_waited, n_noroom, n_dropped, n_wrap);
    $display(
        "resets taken in HDR %0d, WDATA %0d, CRC %0d, DRAIN %0d, WB_REQ %0d, WB_WAIT %0d, RSP_HEAD %0d, RSP_DATA %0d, RSP_STATUS %0d, RSP_INDEX %0d, RSP_CRC %0d",
        n_reset_at[M_HDR], n_reset_at[M_WDATA], n_reset_at[M_CRC], n_reset_at[M_DRAIN],
        n_reset_at[M_WB_REQ], n_reset_at[M_WB_WAIT], n_reset_at[M_RSP_HEAD], n_reset_at[M_RSP_DATA],
        n_reset_at[M_RSP_STATUS], n_reset_at[M_RSP_INDEX], n_reset_at[M_RSP_CRC]);
    for (int r = 0; r < L_N; r++)
    $display(
        "latency row %0d: %0d clocks checked, %0d exact with room", r, n_lat[r], n_lat_exact[r]
    );
    chk(n_checks > 0, "no checks");
    if (n_fail == 0 && n_checks > 0)
      $display("TEST PASSED: %s WR_WORDS %0d, %0d checks", test_name, W, n_checks);
    else $display("TEST FAILED: %s, %0d mismatch(es)", test_name, n_fail);
    $finish;
  end

endmodule
