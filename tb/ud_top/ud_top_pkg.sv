// Reference models of ud_port, written from doc/ud_port.rst: CRC-8/ROHC by
// an MSB-first register over bit-reversed bytes (not the specification's
// reflected form), the receiver clock by clock from the pin samples (start
// edge, sample clocks, glitch, framing error, break, gap), the command engine
// over the receiver's entries (every Wishbone access and every response byte),
// and the command frames a host sends.
package ud_top_pkg;
  import ud_line_pkg::*;

  // Opcodes, heads, status codes and the ID of the specification.
  localparam logic [7:0] OP_READ = 8'h52;
  localparam logic [7:0] OP_WRITE = 8'h57;
  localparam logic [7:0] OP_PING = 8'h50;
  localparam logic [7:0] HEAD_REJECT = 8'h45;
  localparam logic [7:0] ST_OK = 8'h00;
  localparam logic [7:0] ST_WB_ERR = 8'h01;
  localparam logic [7:0] ST_TIMEOUT = 8'h02;
  localparam logic [7:0] ST_BAD_CRC = 8'h03;
  localparam logic [7:0] ST_BAD_CMD = 8'h04;
  localparam logic [7:0] ST_FRAMING = 8'h05;
  localparam logic [7:0] ST_OVERRUN = 8'h06;
  localparam logic [7:0] ST_BREAK = 8'h07;
  localparam logic [7:0] ST_GAP = 8'h08;
  localparam logic [31:0] UD_ID = 32'h5544_0100;

  // RX entry kinds.
  typedef enum logic [1:0] {
    E_BYTE  = 2'b00,
    E_FE    = 2'b01,
    E_GAP   = 2'b10,
    E_BREAK = 2'b11
  } ekind_e;

  typedef struct {
    bit              ovr;
    ekind_e          kind;
    logic [7:0]      data;
    longint unsigned clk;   // the clock the receiver's output register holds it
  } entry_t;

  typedef logic [7:0] byte_q_t[$];

  // ---------------------------------------------------------------- CRC-8
  function automatic logic [7:0] bit_reverse(logic [7:0] value);
    logic [7:0] r;
    for (int i = 0; i < 8; i++) r[i] = value[7-i];
    return r;
  endfunction

  // CRC-8/ROHC (poly 0x07, init 0xFF, reflected in and out, no final XOR) as
  // the plain MSB-first division of the bit stream in line order: each byte's
  // bits LSB first into a left-shifting register, the remainder reversed.
  function automatic logic [7:0] crc8(byte_q_t bytes);
    logic [7:0] rem = 8'hFF;
    foreach (bytes[k]) begin
      for (int i = 0; i < 8; i++) begin
        logic fb = rem[7] ^ bytes[k][i];
        rem = {rem[6:0], 1'b0};
        if (fb) rem = rem ^ 8'h07;
      end
    end
    return bit_reverse(rem);
  endfunction

  // ---------------------------------------------------------------- frames
  function automatic byte_q_t frame_hdr(logic [7:0] opcode, logic [7:0] flags, int unsigned n,
                                        logic [31:0] addr);
    byte_q_t q;
    q.push_back(opcode);
    q.push_back(flags);
    q.push_back(8'(n - 1));
    for (int i = 0; i < 4; i++) q.push_back(addr[8*i+:8]);
    return q;
  endfunction

  function automatic byte_q_t with_crc(byte_q_t q);
    byte_q_t r = q;
    r.push_back(crc8(q));
    return r;
  endfunction

  function automatic logic [7:0] flags_of(logic [3:0] sel, bit fixed);
    return {3'b000, fixed, sel};
  endfunction

  function automatic byte_q_t read_frame(logic [3:0] sel, bit fixed, int unsigned n,
                                         logic [31:0] addr);
    return with_crc(frame_hdr(OP_READ, flags_of(sel, fixed), n, addr));
  endfunction

  function automatic byte_q_t write_frame(logic [3:0] sel, bit fixed, logic [31:0] addr,
                                          logic [31:0] words[$]);
    byte_q_t q = frame_hdr(OP_WRITE, flags_of(sel, fixed), words.size(), addr);
    foreach (words[k]) for (int i = 0; i < 4; i++) q.push_back(words[k][8*i+:8]);
    return with_crc(q);
  endfunction

  function automatic byte_q_t ping_frame();
    byte_q_t q;
    q.push_back(OP_PING);
    return with_crc(q);
  endfunction

  // ---------------------------------------------------------------- receiver
  // Clock by clock, from the pin samples: sync in clock n is pin sample n-1.
  // step() takes the pin sample and reset of the next edge and moves the
  // model from clock n to clock n+1; entries are stamped with their clock.
  typedef enum int {
    RX_IDLE,
    RX_FRAME,
    RX_STOP_LOW,
    RX_BREAK
  } rx_state_e;

  class ud_rx_model;
    int unsigned           div;
    int unsigned           half;
    longint unsigned       gap_clocks;
    longint unsigned       clk;
    logic                  meta;
    logic                  sync;
    rx_state_e             state;
    longint unsigned       start;
    logic            [7:0] shift;
    bit                    armed;
    longint unsigned       gap_cnt;
    entry_t                out_q      [ $];
    int unsigned           n_glitch;
    int unsigned           n_starts;
    // The clock of each bit sample of the last frame, and its bit values.
    longint unsigned       sample_clk [10];

    function new(int unsigned clk_div, int unsigned gap_bits);
      div = clk_div;
      half = clk_div / 2;
      gap_clocks = longint'(gap_bits) * clk_div;
      clk = 0;
      n_glitch = 0;
      n_starts = 0;
      reset();
    endfunction

    function void reset();
      meta = 1'b1;
      sync = 1'b1;
      state = RX_IDLE;
      armed = 1'b0;
      gap_cnt = 0;
    endfunction

    function void emit(ekind_e kind, logic [7:0] data);
      entry_t e;
      e.ovr  = 1'b0;
      e.kind = kind;
      e.data = data;
      e.clk  = clk + 1;
      out_q.push_back(e);
    endfunction

    function void step(bit rst_n, logic pin);
      rx_state_e next = state;
      if (!rst_n) begin
        reset();
        clk++;
        return;
      end
      case (state)
        RX_IDLE: begin
          if (sync == 1'b0) begin
            start = clk;
            next  = RX_FRAME;
            n_starts++;
          end else begin
            gap_cnt++;
            if (armed && gap_cnt == gap_clocks) begin
              emit(E_GAP, 8'h00);
              armed = 1'b0;
            end
          end
        end
        RX_FRAME: begin
          longint unsigned pos = clk - start;
          int unsigned b = int'(pos / div);
          if (pos % div == half) begin
            if (b < 10) sample_clk[b] = clk;
            if (b == 0) begin
              if (sync == 1'b1) begin
                next = RX_IDLE;
                n_glitch++;
              end
            end else if (b <= 8) begin
              shift[b-1] = sync;
            end else begin
              if (sync == 1'b1) begin
                emit(E_BYTE, shift);
                armed = 1'b1;
                next  = RX_IDLE;
              end else begin
                next = RX_STOP_LOW;
              end
            end
          end
        end
        RX_STOP_LOW: begin
          if (sync == 1'b1) begin
            emit(E_FE, shift);
            armed = 1'b1;
            next  = RX_IDLE;
          end else if (clk == start + 10 * div + half) begin
            emit(E_BREAK, 8'h00);
            armed = 1'b0;
            next  = RX_BREAK;
          end
        end
        default: begin
          if (sync == 1'b1) next = RX_IDLE;
        end
      endcase
      if (next == RX_IDLE && state != RX_IDLE) gap_cnt = 0;
      state = next;
      sync  = meta;
      meta  = pin;
      clk++;
    endfunction
  endclass

  // ---------------------------------------------------------------- engine
  typedef enum int {
    C_IDLE,
    C_HDR,
    C_WDATA,
    C_CRC,
    C_DRAIN
  } cmd_state_e;

  // One Wishbone access the engine should make.
  typedef struct {
    bit          we;
    logic [29:0] adr;
    logic [3:0]  sel;
    logic [31:0] dat;
  } acc_exp_t;

  // Over the entry stream, in line order. Accesses are taken from acc_in
  // (the memory model's log, moved in by the bench) as a run needs them:
  // the request is compared and the planned answer decides the run. Every
  // expected response is appended to rsp_q.
  class ud_cmd_model;
    int unsigned            wr_words;
    int unsigned            timeout;
    cmd_state_e             state;
    logic            [ 7:0] opcode;
    logic            [ 7:0] hdr      [6];
    int unsigned            hdr_n;
    int unsigned            data_n;
    logic            [31:0] wbuf     [$];
    byte_q_t                frame;
    mem_access_t            acc_in   [$];
    byte_q_t                rsp_q    [$];
    string                  err_q    [$];
    int unsigned            n_checks;
    int unsigned            n_frames;
    int unsigned            n_access;
    // Statuses of the responses made, by code, for the coverage summary.
    int unsigned            n_status [9];
    // Per response, the clock its start bit is due on o_tx when the FIFOs
    // hold nothing else and the transmitter is idle (0: not predicted), and
    // per run, the CRC entry's clock and the first access's first CYC clock.
    longint unsigned        rsp_due_q[$];
    longint unsigned        run_crc_q[$];
    longint unsigned        run_cyc_q[$];
    longint unsigned        due;
    // Prefix mode, for the entries, accesses and bytes up to a reset in
    // operation: the port made only the accesses before the reset, so a run
    // whose next access is not in acc_in, or whose access was in flight at
    // the reset edge (dropped then, in the clock before cut_clk), is cut
    // there (cut set), its request still compared; the bench feeds nothing
    // after a cut.
    bit                     prefix;
    bit                     cut;
    longint unsigned        cut_clk;

    function new(int unsigned wr_words_p, int unsigned timeout_p);
      wr_words = wr_words_p;
      timeout = timeout_p;
      n_checks = 0;
      n_frames = 0;
      n_access = 0;
      prefix = 1'b0;
      cut = 1'b0;
      cut_clk = 0;
      foreach (n_status[i]) n_status[i] = 0;
      reset();
    endfunction

    // A reset of the port: the frame in progress is dropped.
    function void reset();
      state = C_IDLE;
      frame.delete();
      wbuf.delete();
    endfunction

    function void check(bit ok, string what);
      n_checks++;
      if (!ok) err_q.push_back(what);
    endfunction

    function void respond(byte_q_t body);
      byte_q_t r = body;
      r.push_back(crc8(body));
      rsp_q.push_back(r);
      rsp_due_q.push_back(due);
      if (body.size() >= 3 && body[body.size()-2] < 9) n_status[body[body.size()-2]]++;
    endfunction

    function void reject(logic [7:0] status);
      byte_q_t b;
      b.push_back(HEAD_REJECT);
      b.push_back(status);
      b.push_back(8'h00);
      respond(b);
    endfunction

    function logic [7:0] abort_status(entry_t e);
      if (e.kind == E_BREAK) return ST_BREAK;
      if (e.ovr) return ST_OVERRUN;
      if (e.kind == E_FE) return ST_FRAMING;
      return ST_GAP;
    endfunction

    function void abort(entry_t e);
      due = e.clk + 4;
      reject(abort_status(e));
      state = (e.kind == E_GAP || e.kind == E_BREAK) ? C_IDLE : C_DRAIN;
    endfunction

    function int unsigned count_of();
      return int'(hdr[1]) + 1;
    endfunction

    // One access of a run: compares the logged request with the expected
    // one and returns the outcome (ST_OK with the read data, WB_ERR or
    // TIMEOUT) from the memory's plan.
    function logic [7:0] access (acc_exp_t exp, output logic [31:0] rdata);
      mem_access_t got;
      int unsigned clocks;
      logic [7:0] result;
      rdata = '0;
      n_access++;
      if (acc_in.size() == 0 && prefix) begin
        // Not started before the reset.
        cut = 1'b1;
        return ST_TIMEOUT;
      end
      if (acc_in.size() == 0) begin
        check(1'b0, $sformatf(
              "access %s adr=%h sel=%b dat=%h expected, none made",
              exp.we ? "write" : "read",
              exp.adr,
              exp.sel,
              exp.dat
              ));
        return ST_TIMEOUT;
      end
      got = acc_in.pop_front();
      if (n_run_acc == 0) run_cyc_q.push_back(got.start_clk);
      n_run_acc++;
      // A read's response starts after its first word, a write's after its
      // last access.
      if (!exp.we && n_run_acc == 1) due = got.end_clk + 3;
      if (exp.we) due = got.end_clk + 3;
      check(
          got.we == exp.we && got.adr == exp.adr && got.sel == exp.sel &&
                (!exp.we || got.dat_w == exp.dat),
          $sformatf(
          "access: we=%b adr=%h sel=%b dat=%h, expected we=%b adr=%h sel=%b dat=%h",
          got.we,
          got.adr,
          got.sel,
          got.dat_w,
          exp.we,
          exp.adr,
          exp.sel,
          exp.dat
          ));
      if (prefix && got.result == ANS_NONE && got.end_clk + 1 == cut_clk) begin
        // In flight at the reset edge: dropped with no answer.
        cut = 1'b1;
        return ST_TIMEOUT;
      end
      if (got.plan.kind == ANS_NONE || got.plan.waits >= timeout) begin
        result = ST_TIMEOUT;
        clocks = timeout;
        check(got.result == ANS_NONE, $sformatf(
              "access at %h: answered (%0d) where the timeout of %0d clocks should end it",
              got.adr,
              got.result,
              timeout
              ));
      end else begin
        result = (got.plan.kind == ANS_ACK) ? ST_OK : ST_WB_ERR;
        clocks = got.plan.waits + 1;
        check(got.result == got.plan.kind, $sformatf(
              "access at %h: ended %0d, planned %0d after %0d waits",
              got.adr,
              got.result,
              got.plan.kind,
              got.plan.waits
              ));
      end
      check(got.end_clk + 1 - got.start_clk == clocks, $sformatf(
            "access at %h: CYC high %0d clocks, expected %0d",
            got.adr,
            got.end_clk + 1 - got.start_clk,
            clocks
            ));
      if (result == ST_OK && !exp.we) rdata = got.dat_r;
      return result;
    endfunction

    int unsigned n_run_acc;

    function void run();
      int unsigned n = count_of();
      logic [3:0] sel = hdr[0][3:0];
      bit fixed = hdr[0][4];
      logic [31:0] addr = {hdr[5], hdr[4], hdr[3], hdr[2]};
      bit write = (opcode == OP_WRITE);
      logic [7:0] status = ST_OK;
      int unsigned index = n - 1;
      byte_q_t body;
      body.push_back(opcode);
      n_run_acc = 0;
      due = 0;
      for (int k = 0; k < int'(n); k++) begin
        acc_exp_t exp;
        logic [31:0] rdata = '0;
        logic [31:0] badr = fixed ? addr : addr + 32'(4 * k);
        if (status == ST_OK) begin
          exp.we  = write;
          exp.adr = badr[31:2];
          exp.sel = sel;
          exp.dat = write ? wbuf[k] : '0;
          status  = access (exp, rdata);
          if (status != ST_OK) begin
            index = k;
            rdata = '0;
          end
        end
        if (!write) for (int i = 0; i < 4; i++) body.push_back(rdata[8*i+:8]);
        if (write && status != ST_OK) break;
      end
      body.push_back(status);
      body.push_back(8'(index));
      respond(body);
    endfunction

    function void ping();
      byte_q_t body;
      body.push_back(OP_PING);
      for (int i = 0; i < 4; i++) body.push_back(UD_ID[8*i+:8]);
      for (int i = 0; i < 4; i++) body.push_back(8'(wr_words >> (8 * i)));
      body.push_back(ST_OK);
      body.push_back(8'h00);
      respond(body);
    endfunction

    function bit fields_bad();
      if (opcode == OP_PING) return 1'b0;
      return hdr[0][7:5] != 0 || hdr[0][3:0] == 0 || hdr[2][1:0] != 0 ||
          (opcode == OP_WRITE && count_of() > wr_words);
    endfunction

    function void feed(entry_t e);
      bit good = e.kind == E_BYTE && !e.ovr;
      case (state)
        C_IDLE: begin
          if (e.kind == E_GAP && !e.ovr) begin
            // Nothing: a gap between frames.
          end else begin
            n_frames++;
            frame.delete();
            if (!good) begin
              abort(e);
            end else if (e.data == OP_READ || e.data == OP_WRITE || e.data == OP_PING) begin
              opcode = e.data;
              frame.push_back(e.data);
              hdr_n  = 0;
              data_n = 0;
              wbuf.delete();
              state = (e.data == OP_PING) ? C_CRC : C_HDR;
            end else begin
              due = e.clk + 4;
              reject(ST_BAD_CMD);
              state = C_DRAIN;
            end
          end
        end
        C_HDR, C_WDATA, C_CRC: begin
          if (!good) begin
            abort(e);
          end else if (state == C_HDR) begin
            frame.push_back(e.data);
            hdr[hdr_n] = e.data;
            hdr_n++;
            if (hdr_n == 6) state = (opcode == OP_READ) ? C_CRC : C_WDATA;
          end else if (state == C_WDATA) begin
            frame.push_back(e.data);
            if (data_n % 4 == 0) wbuf.push_back('0);
            wbuf[data_n/4][8*(data_n%4)+:8] = e.data;
            data_n++;
            if (data_n == 4 * count_of()) state = C_CRC;
          end else begin
            due = e.clk + 4;
            if (e.data != crc8(frame)) begin
              reject(ST_BAD_CRC);
            end else if (fields_bad()) begin
              reject(ST_BAD_CMD);
            end else if (opcode == OP_PING) begin
              ping();
            end else begin
              run_crc_q.push_back(e.clk);
              run();
            end
            state = C_IDLE;
          end
        end
        default: begin
          if (e.kind == E_GAP) begin
            state = C_IDLE;
          end else if (e.kind == E_BREAK) begin
            n_frames++;
            due = e.clk + 4;
            reject(ST_BREAK);
            state = C_IDLE;
          end
        end
      endcase
    endfunction
  endclass

endpackage
