// Clock-exact reference model of hb_bridge, written from doc/hb_bridge.rst:
// pin registers, host-unit FSM, request queue, Wishbone master with its
// timeout, error unit, rdy_n and read data; plus the per-host-cycle and
// per-access predictions the benches compare.
package hb_top_pkg;

  // Host-unit states (doc/hb_bridge.rst, Host-unit FSM).
  localparam int unsigned H_IDLE = 0;
  localparam int unsigned H_ISSUE = 1;
  localparam int unsigned H_WAIT = 2;
  localparam int unsigned H_READY = 3;

  // Error-cause bits.
  localparam int unsigned C_WR_ERR = 0;
  localparam int unsigned C_RD_ERR = 1;
  localparam int unsigned C_TIMEOUT = 2;
  localparam int unsigned C_BAD = 3;

  // How an access ended.
  localparam int unsigned R_ACK = 0;
  localparam int unsigned R_ERR = 1;
  localparam int unsigned R_TIMEOUT = 2;
  localparam int unsigned R_RESET = 3;  // cut by a reset of the bridge

  // Host-cycle kinds.
  localparam int unsigned K_READ = 0;
  localparam int unsigned K_WRITE = 1;
  localparam int unsigned K_BAD = 2;
  localparam int unsigned K_NONE = 3;  // ended before the host unit decoded it

  // Answers of the Wishbone memory model (hb_wb_mem_if) for one access.
  localparam int unsigned ANS_ACK = 0;
  localparam int unsigned ANS_ERR = 1;
  localparam int unsigned ANS_NONE = 2;
  localparam int unsigned ANS_BOTH = 3;  // ACK and ERR together (a faulty target)

  // One planned answer: kind and the wait states before it (0: ACK or ERR
  // in the first clock of the access, combinationally).
  typedef struct {
    int unsigned kind;
    int unsigned waits;
  } plan_t;

  // One access as the memory model saw it.
  typedef struct {
    bit              we;
    logic [29:0]     adr;
    logic [3:0]      sel;
    logic [31:0]     dat_w;
    logic [31:0]     dat_r;
    int unsigned     result;     // ANS_ACK, ANS_ERR, or ANS_NONE (dropped by the master)
    longint unsigned start_clk;  // first clock with CYC and STB
    longint unsigned end_clk;    // answer clock, or the last clock before the drop
  } mem_access_t;

  localparam int unsigned BAD_MAX = 65535;
  localparam int unsigned T_ZERO = 256;  // i_wb_timeout 0 means 256

  // One request: a queue entry.
  typedef struct {
    bit          we;
    logic [31:0] badr;
    logic [3:0]  sel;
    logic [31:0] dat;
    bit          waited;  // the host unit waits on it (read, non-posted write)
  } req_t;

  // One Wishbone access as predicted.
  typedef struct {
    bit              we;
    logic [29:0]     adr;
    logic [3:0]      sel;
    logic [31:0]     dat;
    int unsigned     result;
    longint unsigned start_clk;
    longint unsigned end_clk;
  } acc_t;

  // One host strobe as the host sees it.
  typedef struct {
    int unsigned     kind;
    int unsigned     waits;      // strobe samples with rdy_n high at the edge before
    bit              answered;   // a read's data was loaded before the strobe ended
    logic [31:0]     rdata;      // expected read value
    longint unsigned first_clk;
    longint unsigned last_clk;
    int unsigned     n_ahead;    // queue count at the first strobe sample
    int unsigned     teff_max;   // largest T_eff since reset, at the end
    bit              reset_in;   // a reset came during the strobe: no bound applies
  } strobe_t;

  // What the model takes each clock: the pins and reset as the next edge
  // samples them, and the Wishbone answer and side inputs of this clock.
  typedef struct {
    bit          rst_n;
    bit          cs_n;
    bit          rd_n;
    logic [3:0]  wr_n;
    logic [15:0] addr;
    logic [31:0] data;
    bit          ack;
    bit          err;
    logic [31:0] wb_dat;
    logic [7:0]  timeout;
    bit          err_clr;
  } step_in_t;

  class hb_model #(
      int unsigned        DATA_W     = 16,
      int unsigned        ADDR_W     = 4,
      logic        [31:0] WB_BASE    = 32'h0000_0000,
      int unsigned        WBUF_DEPTH = 2,
      logic        [31:0] ERR_VALUE  = 32'hDEAD_BEEF
  );
    localparam int unsigned LANES = DATA_W / 8;
    localparam int unsigned LANE_SH = $clog2(LANES);
    localparam int unsigned ENTRIES = (WBUF_DEPTH == 0) ? 1 : WBUF_DEPTH;
    localparam logic [31:0] DMASK = (DATA_W == 32) ? 32'hFFFF_FFFF : ((32'h1 << DATA_W) - 1);
    localparam logic [15:0] AMASK = (ADDR_W == 16) ? 16'hFFFF : ((16'h1 << ADDR_W) - 1);
    localparam logic [3:0] LMASK = (4'h1 << LANES) - 1;

    longint unsigned clk;  // the clock the state describes
    bit valid;  // a reset has been seen

    // Pin registers: sample of this clock.
    bit s_cs;
    bit s_rd;
    logic [3:0] s_wr;
    logic [15:0] s_addr;
    logic [31:0] s_data;

    // Host unit.
    int unsigned hstate;
    req_t cmd;
    bit abandoned;
    bit rdy_n;
    logic [31:0] hb_data;
    bit hb_data_valid;

    // Queue and master.
    req_t queue[$];
    bit access;
    int unsigned wcnt;
    int unsigned teff;
    int unsigned teff_max;

    // Error unit.
    logic [3:0] cause;
    logic [31:0] err_addr;
    int unsigned bad_cycles;
    bit irq;

    // Predictions for the benches.
    acc_t acc_q[$];  // accesses in start order, completed as they end
    acc_t cur_acc;
    strobe_t strobe_q[$];  // host strobes, pushed when they end
    strobe_t cur_strobe;
    bit in_strobe;  // the pins showed a strobe at the last sample
    bit first_pending;  // the sample of this clock is a strobe's first
    logic [31:0] pend_rdata;  // answer of the strobe in progress
    bit pend_answered;
    int unsigned max_n_ahead;  // largest queue count at a first strobe sample
    int unsigned n_bad;
    int unsigned n_abandoned;

    function new();
      clk = 1;
      valid = 1'b0;
      hb_data = '0;
      hb_data_valid = 1'b0;
      in_strobe = 1'b0;
      first_pending = 1'b0;
      max_n_ahead = 0;
      n_bad = 0;
      n_abandoned = 0;
      teff_max = 0;
      reset_state();
      valid = 1'b0;
    endfunction

    function void reset_state();
      valid = 1'b1;
      s_cs = 1'b0;
      s_rd = 1'b0;
      s_wr = '0;
      hstate = H_IDLE;
      abandoned = 1'b0;
      rdy_n = 1'b1;
      queue.delete();
      access = 1'b0;
      wcnt = 0;
      teff = T_ZERO;
      teff_max = 0;
      cause = '0;
      err_addr = '0;
      bad_cycles = 0;
      irq = 1'b0;
    endfunction

    function bit s_strobe();
      return s_rd || ((s_wr & LMASK) != 0);
    endfunction

    // Wishbone byte address of a host word address.
    function logic [31:0] badr_of(logic [15:0] word_addr);
      logic [31:0] hba = 32'(word_addr & AMASK) << LANE_SH;
      return WB_BASE + hba;
    endfunction

    // The request of the first strobe sample (doc/hb_bridge.rst, Address and
    // lane steering).
    function req_t make_req();
      req_t r;
      logic [1:0] off;
      logic [3:0] wr = s_wr & LMASK;
      r.badr = badr_of(s_addr);
      off = r.badr[1:0];
      r.we = wr != 0;
      case (DATA_W)
        32: begin
          r.sel = r.we ? wr : 4'hF;
          r.dat = s_data;
        end
        16: begin
          r.sel = (r.we ? wr : 4'h3) << off;
          r.dat = {2{s_data[15:0]}};
        end
        default: begin
          r.sel = 4'h1 << off;
          r.dat = {4{s_data[7:0]}};
        end
      endcase
      r.waited = !r.we || WBUF_DEPTH == 0;
      return r;
    endfunction

    function logic [31:0] steer_read(logic [31:0] word, logic [31:0] badr);
      logic [1:0] off = badr[1:0];
      return (word >> (8 * off)) & DMASK;
    endfunction

    function int unsigned eff_timeout(logic [7:0] value);
      return (value == 0) ? T_ZERO : int'(value);
    endfunction

    // Expected outputs of the clock the state describes.
    function bit out_cyc();
      return access;
    endfunction

    function req_t out_head();
      return queue[0];
    endfunction

    // The data output enable for the pins of this clock (combinational).
    function bit oe_of(bit cs_n, bit rd_n, logic [3:0] wr_n);
      return !cs_n && !rd_n && ((~wr_n & LMASK) == 0);
    endfunction

    function int unsigned w_max(int unsigned n_ahead, int unsigned t_eff);
      return (n_ahead + 1) * (t_eff + 2) + 1;
    endfunction

    // Advance from this clock to the next.
    function void step(step_in_t in);
      bit strobe = s_strobe();
      bit acc_end = 1'b0;
      int unsigned acc_res = R_ACK;
      req_t head;
      bit offer;
      bit accept;
      bit answer = 1'b0;
      logic [31:0] answer_data = '0;
      bit load_data = 1'b0;
      int unsigned hnext = hstate;
      bit abandon_next = abandoned;
      bit ev_acc = 1'b0;
      logic [3:0] ev_cause = '0;
      logic [31:0] ev_acc_addr = '0;
      bit ev_bad = 1'b0;
      logic [31:0] ev_bad_addr = '0;
      req_t new_req;
      bit start_access = 1'b0;
      bit p_strobe;
      bit rdy_n_next;

      // N of the bound: the queue count in the clock that sees the strobe's
      // first sample (a request abandoned before it still counts).
      // A request abandoned before it and still held by the host unit (ISSUE,
      // the queue was full) counts too.
      if (first_pending) begin
        cur_strobe.n_ahead = queue.size() + ((hstate == H_ISSUE) ? 1 : 0);
        first_pending = 1'b0;
      end
      // Host's view of rdy_n on the next sample, before anything moves.
      p_strobe = !in.rd_n || ((~in.wr_n & LMASK) != 0);
      if (p_strobe) begin
        if (!in_strobe) begin
          cur_strobe = '{default: 0};
          cur_strobe.first_clk = clk + 1;
          first_pending = 1'b1;
          cur_strobe.kind = K_NONE;
          pend_answered = 1'b0;
          pend_rdata = '0;
        end
        if (rdy_n) cur_strobe.waits++;
        cur_strobe.last_clk = clk + 1;
      end else if (in_strobe) begin
        cur_strobe.answered = pend_answered;
        cur_strobe.rdata = pend_rdata;
        cur_strobe.teff_max = teff_max;
        strobe_q.push_back(cur_strobe);
      end
      in_strobe = p_strobe;

      if (!in.rst_n || !valid) begin
        if (in_strobe) cur_strobe.reset_in = 1'b1;
        if (!in.rst_n) begin
          // The read-data register is not reset: a read's answer in this
          // clock is still loaded, though rdy_n stays high.
          if (valid && access && hstate == H_WAIT && queue.size() > 0 && queue[0].waited &&
              !queue[0].we) begin
            if (in.err || in.ack || wcnt == teff) begin
              hb_data = (!in.err && in.ack) ?
                  steer_read(in.wb_dat, queue[0].badr) : (ERR_VALUE & DMASK);
              hb_data_valid = 1'b1;
            end
          end
          if (access) begin
            // The target still saw an answer given in this clock.
            cur_acc.result  = in.err ? R_ERR : (in.ack ? R_ACK : R_RESET);
            cur_acc.end_clk = clk;
            acc_q.push_back(cur_acc);
          end
          reset_state();
        end
        s_addr = in.addr & AMASK;
        s_data = in.data & DMASK;
        clk++;
        return;
      end

      // Wishbone master: does the access of this clock end?
      if (access) begin
        head = queue[0];
        if (in.err) begin
          acc_end = 1'b1;
          acc_res = R_ERR;
        end else if (in.ack) begin
          acc_end = 1'b1;
          acc_res = R_ACK;
        end else if (wcnt == teff) begin
          acc_end = 1'b1;
          acc_res = R_TIMEOUT;
        end
        if (acc_end) begin
          cur_acc.result  = acc_res;
          cur_acc.end_clk = clk;
          acc_q.push_back(cur_acc);
          ev_acc = 1'b1;
          ev_acc_addr = head.badr;
          if (acc_res == R_ERR) ev_cause[head.we?C_WR_ERR : C_RD_ERR] = 1'b1;
          if (acc_res == R_TIMEOUT) ev_cause[C_TIMEOUT] = 1'b1;
          if (head.waited) begin
            answer = 1'b1;
            if (!head.we) begin
              load_data = 1'b1;
              answer_data = (acc_res == R_ACK) ?
                  steer_read(in.wb_dat, head.badr) : (ERR_VALUE & DMASK);
            end
          end
        end
      end

      // Host unit: the request offered in this clock and its accept.
      offer   = 1'b0;
      new_req = cmd;
      if (hstate == H_IDLE && strobe) begin
        bit bad = !s_cs || (s_rd && ((s_wr & LMASK) != 0));
        if (queue.size() > max_n_ahead) max_n_ahead = queue.size();
        if (bad) begin
          cur_strobe.kind = K_BAD;
          ev_bad = 1'b1;
          ev_bad_addr = badr_of(s_addr);
          hnext = H_READY;
          n_bad++;
        end else begin
          new_req = make_req();
          cmd = new_req;
          offer = 1'b1;
          cur_strobe.kind = new_req.we ? K_WRITE : K_READ;
        end
        abandon_next = 1'b0;
      end else if (hstate == H_ISSUE) begin
        offer = 1'b1;
      end
      // Accepted only below ENTRIES: an entry freed by an access that ends in
      // this clock is free from the next one.
      accept = offer && queue.size() < ENTRIES;

      case (hstate)
        H_IDLE: begin
          if (strobe && offer) begin
            if (accept) hnext = cmd.waited ? H_WAIT : H_READY;
            else hnext = H_ISSUE;
          end
        end
        H_ISSUE: begin
          abandon_next = abandoned || !strobe;
          if (accept) begin
            if (cmd.waited) hnext = H_WAIT;
            else hnext = abandon_next ? H_IDLE : H_READY;
          end
        end
        H_WAIT: begin
          abandon_next = abandoned || !strobe;
          if (answer) hnext = abandon_next ? H_IDLE : H_READY;
        end
        default: begin
          if (!strobe) hnext = H_IDLE;
        end
      endcase
      if ((hstate == H_ISSUE || hstate == H_WAIT) && hnext == H_IDLE) n_abandoned++;
      if (answer && hstate != H_WAIT) begin
        $error("model: answer for a waited request while the host unit is not in WAIT (clock %0d)",
               clk);
      end
      if (load_data) begin
        hb_data = answer_data;
        hb_data_valid = 1'b1;
        if (!(abandon_next && hstate == H_WAIT)) begin
          pend_answered = 1'b1;
          pend_rdata = answer_data;
        end
      end

      // Master next state and the queue.
      if (access) begin
        if (acc_end) access = 1'b0;
        else wcnt++;
      end else if (queue.size() > 0 || accept) begin
        start_access = 1'b1;
      end
      if (acc_end) void'(queue.pop_front());
      if (accept) queue.push_back(cmd);
      if (start_access) begin
        access = 1'b1;
        wcnt   = 0;
        teff   = eff_timeout(in.timeout);
        if (teff > teff_max) teff_max = teff;
        head = queue[0];
        cur_acc.we = head.we;
        cur_acc.adr = head.badr[31:2];
        cur_acc.sel = head.sel;
        cur_acc.dat = head.dat;
        cur_acc.start_clk = clk + 1;
        cur_acc.result = R_ACK;
        cur_acc.end_clk = 0;
      end
      if (queue.size() > ENTRIES) $error("model: queue above %0d entries", ENTRIES);

      // Error unit.
      begin
        bit any_ev = ev_acc && ev_cause != 0 || ev_bad;
        logic [31:0] ev_addr = (ev_acc && ev_cause != 0) ? ev_acc_addr : ev_bad_addr;
        logic [3:0] ev_bits = ev_cause | (ev_bad ? 4'b1000 : 4'b0000);
        if (in.err_clr) begin
          cause = ev_bits;
          err_addr = any_ev ? ev_addr : '0;
          bad_cycles = ev_bad ? 1 : 0;
        end else begin
          if (cause == 0 && any_ev) err_addr = ev_addr;
          cause = cause | ev_bits;
          if (ev_bad && bad_cycles < BAD_MAX) bad_cycles++;
        end
        irq = cause != 0;
      end

      hstate = hnext;
      abandoned = abandon_next;
      rdy_n_next = !(hstate == H_READY && p_strobe);
      rdy_n = rdy_n_next;

      // Pin registers load the next sample.
      s_cs = !in.cs_n;
      s_rd = !in.rd_n;
      s_wr = ~in.wr_n & LMASK;
      s_addr = in.addr & AMASK;
      s_data = in.data & DMASK;
      clk++;
    endfunction
  endclass

endpackage
