// Unit bench of hb_host against a clock-by-clock model of the hb_bridge
// specification (Host side, Address and lane steering, Unit interfaces); it plays
// the host (good, bad, abandoned and chained strobes), the request queue and
// the ends of the Wishbone accesses; the model checks every output each clock.
// +test=directed or random (+cycles=N).
module tb_hb_host #(
    parameter int unsigned        DATA_W    = 16,
    parameter int unsigned        ADDR_W    = 4,
    parameter logic        [31:0] WB_BASE   = 32'h0000_0000,
    parameter bit                 POSTED    = 1'b1,
    parameter logic        [31:0] ERR_VALUE = 32'hDEAD_BEEF
);
  import hb_pkg::*;

  // The model (falling edge) and the drivers (1 and 2 units after the rising
  // edge) update their variables in program order, so blocking; none of them
  // changes at the rising edge the DUT samples on.
  /* verilator lint_off BLKSEQ */

  localparam int unsigned LANES = DATA_W / 8;
  localparam int unsigned HALF = 10;
  localparam int unsigned WATCHDOG_CLOCKS = 4_000_000;
  localparam int unsigned ERRORS_SHOWN = 10;
  // A host that honours rdy_n holds its strobe this long at most; the bench
  // ends long before (the queue side always answers), the watchdog catches a
  // unit that never releases rdy_n.
  localparam int unsigned HONOUR_MAX_LEN = 100_000;

  typedef enum int {
    K_READ,
    K_WRITE,
    K_BAD_NOCS,
    K_BAD_RDWR
  } kind_e;

  // The host-unit states of the specification (Host-unit FSM).
  typedef enum int {
    S_IDLE  = 0,
    S_ISSUE = 1,
    S_WAIT  = 2,
    S_READY = 3
  } state_e;

  typedef struct {
    hb_req_t req;
    longint  push_clk;
  } entry_t;

  logic                   clk;
  logic                   rst_n;
  logic                   hb_cs_n;
  logic                   hb_rd_n;
  logic    [   LANES-1:0] hb_wr_n;
  logic    [  ADDR_W-1:0] hb_addr;
  logic    [  DATA_W-1:0] hb_wdata;
  logic                   hb_rdy_n;
  logic    [  DATA_W-1:0] hb_rdata;
  logic                   hb_data_oe;
  logic                   req_valid;
  hb_req_t                req;
  logic                   req_ready;
  logic                   end_v;
  logic                   end_we;
  logic                   end_fail;
  logic    [WB_DAT_W-1:0] end_dat;
  logic                   bad;
  logic    [        31:0] bad_badr;

  initial clk = 1'b0;
  always #(HALF) clk = ~clk;

  hb_host #(
      .DATA_W   (DATA_W),
      .ADDR_W   (ADDR_W),
      .WB_BASE  (WB_BASE),
      .POSTED   (POSTED),
      .ERR_VALUE(ERR_VALUE)
  ) u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_hb_cs_n   (hb_cs_n),
      .i_hb_rd_n   (hb_rd_n),
      .i_hb_wr_n   (hb_wr_n),
      .i_hb_addr   (hb_addr),
      .i_hb_data   (hb_wdata),
      .o_hb_rdy_n  (hb_rdy_n),
      .o_hb_data   (hb_rdata),
      .o_hb_data_oe(hb_data_oe),
      .o_req_valid (req_valid),
      .o_req       (req),
      .i_req_ready (req_ready),
      .i_end       (end_v),
      .i_end_we    (end_we),
      .i_end_fail  (end_fail),
      .i_end_dat   (end_dat),
      .o_bad       (bad),
      .o_bad_badr  (bad_badr)
  );

  // ---------------------------------------------------------------- model
  // Model state of the current clock: pin registers, FSM, kept request,
  // rdy_n and the read-data register (unknown until its first load: it is
  // not reset).
  bit                       m_valid;
  state_e                   m_state;
  bit                       m_aband;
  hb_req_t                  m_cmd;
  logic                     m_cs;
  logic                     m_rd;
  logic        [ LANES-1:0] m_wr;
  logic        [ADDR_W-1:0] m_addr;
  logic        [DATA_W-1:0] m_wdata;
  logic                     m_rdy_n;
  logic        [DATA_W-1:0] m_rdata;
  bit                       m_rdata_known;
  bit                       m_ready_read;  // READY entered by a read's answer

  int unsigned              n_checks;
  int unsigned              n_fail;
  longint                   n_clk;
  int unsigned              n_rdata_released;  // read data checked with rdy_n low
  int unsigned              n_accepts;
  int unsigned              n_answers;
  int unsigned              n_honoured;
  int unsigned              n_abandoned;
  int unsigned              n_merged;  // a strobe followed by one with no gap

  // Coverage of the model: transitions (from, to), READY entries by kind,
  // lanes and offsets, bad cycles, ignored ends, resets by state.
  int unsigned              cov_tr                                                         [4] [ 4];
  int unsigned              cov_ready_bad;
  int unsigned              cov_ready_posted;
  int unsigned              cov_wr                                                         [4] [16];
  int unsigned              cov_rd_ok                                                      [4];
  int unsigned              cov_rd_fail                                                    [4];
  int unsigned              cov_bad_nocs;
  int unsigned              cov_bad_rdwr;
  int unsigned              cov_ignored_end;
  int unsigned              cov_stray_end;
  int unsigned              cov_rst_state                                                  [4];
  int unsigned              cov_rst_answer;
  int unsigned              cov_abandon_same_clock;
  int unsigned              cov_after_abandon;
  int unsigned              cov_rdy_low;
  int unsigned              cov_strobe_at_release;  // a strobe active as reset is released
  logic                     rst_n_r;

  // DUT-only hold check: the request offered and refused in the last clock.
  bit                       held_pending;
  hb_req_t                  held_req;

  function automatic bit chk(bit ok);
    n_checks++;
    return ok;
  endfunction

  function automatic void fail(string what);
    n_fail++;
    if (n_fail <= ERRORS_SHOWN) $error("clock %0d: %s", n_clk, what);
  endfunction

  // The request of a good first strobe sample (Address and lane steering).
  function automatic hb_req_t exp_req(input logic rd, input logic [LANES-1:0] wr,
                                      input logic [ADDR_W-1:0] addr, input logic [DATA_W-1:0] data);
    hb_req_t        r;
    logic    [31:0] hba;
    logic    [ 3:0] w4;
    logic    [ 1:0] off;
    hba    = 32'(addr) * LANES;
    r.we   = !rd;
    r.badr = WB_BASE + hba;
    off    = r.badr[1:0];
    w4     = 4'(wr);
    case (DATA_W)
      32: r.sel = rd ? 4'b1111 : {w4[3], w4[2], w4[1], w4[0]};
      16:
      if (off == 2'd0) r.sel = rd ? 4'b0011 : {2'b00, w4[1], w4[0]};
      else r.sel = rd ? 4'b1100 : {w4[1], w4[0], 2'b00};
      default: r.sel = 4'b0001 << off;
    endcase
    r.dat = {(WB_DAT_W / DATA_W) {data}};
    return r;
  endfunction

  // The host's read data of an answer (Read data and output enable).
  function automatic logic [DATA_W-1:0] exp_rdata(input logic [1:0] off, input logic fail_v,
                                                  input logic [31:0] dat);
    if (fail_v) return ERR_VALUE[DATA_W-1:0];
    case (DATA_W)
      32: return DATA_W'(dat);
      16: return (off == 2'd2) ? DATA_W'(dat[31:16]) : DATA_W'(dat[15:0]);
      default: return DATA_W'(dat >> (8 * off));
    endcase
  endfunction

  function automatic string req_str(input hb_req_t r);
    return $sformatf("{we %b badr %h sel %b dat %h}", r.we, r.badr, r.sel, r.dat);
  endfunction

  function automatic bit req_equal(input hb_req_t a, input hb_req_t b);
    // A read's data field is not defined (Address and lane steering).
    return a.we === b.we && a.badr === b.badr && a.sel === b.sel && (!b.we || a.dat === b.dat);
  endfunction

  // Queue side: requests accepted and not yet ended, oldest first.
  entry_t vq                                                  [$];
  bit     head_started;
  longint head_due;
  longint last_end_clk;
  bit     end_real;  // this clock's i_end is the queue head's

  always @(negedge clk) begin
    logic                p_cs;
    logic                p_rd;
    logic    [LANES-1:0] p_wr;
    logic                p_strobe;
    logic                strobe;
    bit                  start;
    bit                  bad_e;
    bit                  good;
    bit                  valid_e;
    hb_req_t             req_e;
    bit                  accept;
    bit                  answer;
    bit                  aband_now;
    state_e              nxt;
    n_clk++;
    p_cs     = !hb_cs_n;
    p_rd     = !hb_rd_n;
    p_wr     = ~hb_wr_n;
    p_strobe = p_rd || (|p_wr);
    // The output enable follows the pins (no clock of delay), in every clock.
    if (!chk(hb_data_oe === (p_cs && p_rd && !(|p_wr))))
      fail($sformatf(
           "o_hb_data_oe %b, pins cs_n %b rd_n %b wr_n %b", hb_data_oe, hb_cs_n, hb_rd_n, hb_wr_n));
    if (m_valid) begin
      strobe  = m_rd || (|m_wr);
      start   = (m_state == S_IDLE) && strobe;
      bad_e   = start && (!m_cs || (m_rd && (|m_wr)));
      good    = start && !bad_e;
      valid_e = good || (m_state == S_ISSUE);
      req_e   = good ? exp_req(m_rd, m_wr, m_addr, m_wdata) : m_cmd;
      if (!chk(hb_rdy_n === m_rdy_n))
        fail($sformatf("o_hb_rdy_n %b, expected %b (state %s)", hb_rdy_n, m_rdy_n, m_state.name()));
      if (!m_rdy_n) cov_rdy_low++;
      if (!chk(bad === bad_e)) fail($sformatf("o_bad %b, expected %b", bad, bad_e));
      if (bad_e && !chk(bad_badr === WB_BASE + 32'(m_addr) * LANES))
        fail($sformatf("o_bad_badr %h, expected %h", bad_badr, WB_BASE + 32'(m_addr) * LANES));
      if (!chk(req_valid === valid_e))
        fail($sformatf("o_req_valid %b, expected %b (state %s)", req_valid, valid_e, m_state.name()
             ));
      if (valid_e && !chk(req_equal(req, req_e)))
        fail($sformatf("o_req %s, expected %s", req_str(req), req_str(req_e)));
      if (m_rdata_known) begin
        if (!chk(hb_rdata === m_rdata))
          fail($sformatf("o_hb_data %h, expected %h (rdy_n %b)", hb_rdata, m_rdata, m_rdy_n));
        if (!m_rdy_n && m_ready_read) n_rdata_released++;
      end else if (!m_rdy_n && m_ready_read) begin
        fail("read released with the read-data register never loaded");
      end
      // Next clock.
      accept    = valid_e && (req_ready === 1'b1);
      answer    = (m_state == S_WAIT) && end_v && (!end_we || !POSTED);
      aband_now = m_aband || !strobe;
      if (m_state == S_WAIT && end_v && end_we && POSTED) cov_ignored_end++;
      if (m_state != S_WAIT && end_v && !end_real) cov_stray_end++;
      if (accept) n_accepts++;
      if (answer) n_answers++;
      // The read-data register is loaded with a read's answer, in reset too.
      if (answer && !m_cmd.we) begin
        m_rdata       = exp_rdata(m_cmd.badr[1:0], end_fail, end_dat);
        m_rdata_known = 1'b1;
        if (end_fail) cov_rd_fail[m_cmd.badr[1:0]]++;
        else cov_rd_ok[m_cmd.badr[1:0]]++;
      end
      nxt = m_state;
      case (m_state)
        S_IDLE:
        if (bad_e) begin
          nxt = S_READY;
          cov_ready_bad++;
          if (!m_cs) cov_bad_nocs++;
          else cov_bad_rdwr++;
        end else if (good) begin
          m_cmd   = req_e;
          m_aband = 1'b0;
          if (req_e.we) cov_wr[req_e.badr[1:0]][4'(m_wr)]++;
          if (accept) begin
            nxt = (req_e.we && POSTED) ? S_READY : S_WAIT;
            if (nxt == S_READY) cov_ready_posted++;
          end else begin
            nxt = S_ISSUE;
          end
        end
        S_ISSUE: begin
          if (accept && !m_aband && !strobe && m_cmd.we && POSTED) cov_abandon_same_clock++;
          m_aband = aband_now;
          if (accept) begin
            if (m_cmd.we && POSTED) nxt = aband_now ? S_IDLE : S_READY;
            else nxt = S_WAIT;
          end
        end
        S_WAIT: begin
          if (answer && !m_aband && !strobe) cov_abandon_same_clock++;
          m_aband = aband_now;
          if (answer) nxt = aband_now ? S_IDLE : S_READY;
        end
        default: if (!strobe) nxt = S_IDLE;
      endcase
      if (nxt == S_IDLE && m_state inside {S_ISSUE, S_WAIT} && p_strobe) cov_after_abandon++;
      // DUT-only: a refused offer is held unchanged in the next clock.
      if (held_pending) begin
        if (!chk(req_valid === 1'b1 && req_equal(req, held_req)))
          fail($sformatf(
               "refused request not held: valid %b req %s, was %s",
               req_valid,
               req_str(
                   req
               ),
               req_str(
                   held_req
               )
               ));
      end
      held_pending = rst_n && req_valid && !req_ready;
      held_req     = req;
      if (!rst_n) begin
        cov_rst_state[m_state]++;
        if (answer) cov_rst_answer++;
      end else begin
        cov_tr[m_state][nxt]++;
        // Read data is on the pins from a read's answer until READY is left.
        if (m_state != S_READY) m_ready_read = answer && !m_cmd.we;
        if (nxt != S_READY) m_ready_read = 1'b0;
        m_state = nxt;
        // rdy_n from the next state and the strobe pins (rdy_n).
        m_rdy_n = !((nxt == S_READY) && p_strobe);
      end
    end
    // The first sample after reset is the one of the clock after the last
    // reset clock.
    if (m_valid && rst_n && !rst_n_r && p_strobe) cov_strobe_at_release++;
    rst_n_r = rst_n;
    // Pin registers: address and data are not reset.
    m_addr  = hb_addr;
    m_wdata = hb_wdata;
    if (!rst_n) begin
      m_valid      = 1'b1;
      m_state      = S_IDLE;
      m_aband      = 1'b0;
      m_cs         = 1'b0;
      m_rd         = 1'b0;
      m_wr         = '0;
      m_rdy_n      = 1'b1;
      m_ready_read = 1'b0;
      held_pending = 1'b0;
    end else begin
      m_cs = p_cs;
      m_rd = p_rd;
      m_wr = p_wr;
    end
    // The queue: the top resets it with the unit; an end pops the head, an
    // accept pushes the request the unit offered.
    if (!rst_n) begin
      vq.delete();
      head_started = 1'b0;
    end else begin
      if (end_v && end_real) begin
        void'(vq.pop_front());
        head_started = 1'b0;
        last_end_clk = n_clk;
      end
      if (req_valid && req_ready) vq.push_back('{req: req, push_clk: n_clk});
    end
  end

  // ---------------------------------------------------------------- queue side
  // Knobs, set by the tests. Ready is low when the queue holds k_cap requests,
  // in blocks (a queue full behind a slow target) and at random clocks.
  int unsigned k_cap;
  int unsigned k_block_pct;  // per clock, in 1/1000, to start a block
  int unsigned k_block_min;
  int unsigned k_block_max;
  int unsigned k_deny_pct;
  int unsigned k_wait_min;
  int unsigned k_wait_max;
  int unsigned k_long_pct;  // an access that takes 100 to 300 clocks
  int unsigned k_fail_pct;
  int unsigned k_reset_pct;  // per clock, in 1/10000
  int unsigned k_stray_pct;  // an end with no request, outside WAIT
  int          k_rst_in_state;  // one reset pulse when the model is in it
  bit          k_rst_on_answer;  // one reset pulse in the clock of an answer
  bit          env_on;
  int unsigned block_left;
  int unsigned rst_left;

  function automatic int unsigned rand_wait();
    if ($urandom_range(99) < k_long_pct) return $urandom_range(300, 100);
    return $urandom_range(k_wait_max, k_wait_min);
  endfunction

  // One clock of the queue side, 1 unit after the edge (before the host).
  task automatic env_step();
    longint cur;
    logic   rst_v;
    cur   = n_clk + 1;
    rst_v = 1'b1;
    if (rst_left > 0) begin
      rst_v = 1'b0;
      rst_left--;
    end else if ($urandom_range(9999) < k_reset_pct) begin
      rst_v    = 1'b0;
      rst_left = $urandom_range(2);
    end else if (k_rst_in_state >= 0 && int'(m_state) == k_rst_in_state) begin
      rst_v          = 1'b0;
      k_rst_in_state = -1;
    end
    if (block_left > 0) block_left--;
    else if ($urandom_range(999) < k_block_pct)
      block_left = $urandom_range(k_block_max, k_block_min);
    req_ready = (vq.size() < k_cap) && (block_left == 0) && ($urandom_range(99) >= k_deny_pct);
    end_v     = 1'b0;
    end_real  = 1'b0;
    end_we    = 1'($urandom);
    end_fail  = 1'($urandom);
    end_dat   = $urandom;
    if (vq.size() > 0) begin
      if (!head_started) begin
        longint s;
        s = vq[0].push_clk + 1;
        if (last_end_clk + 2 > s) s = last_end_clk + 2;
        head_due     = s + longint'(rand_wait());
        head_started = 1'b1;
      end
      if (cur >= head_due) begin
        end_v    = 1'b1;
        end_real = 1'b1;
        end_we   = vq[0].req.we;
        end_fail = $urandom_range(99) < k_fail_pct;
        if (k_rst_on_answer && m_state == S_WAIT && (!end_we || !POSTED)) begin
          rst_v           = 1'b0;
          k_rst_on_answer = 1'b0;
        end
      end
    end
    if (!end_v && m_state != S_WAIT && $urandom_range(99) < k_stray_pct) end_v = 1'b1;
    rst_n = rst_v;
  endtask

  always @(posedge clk) begin
    #1;
    if (env_on) env_step();
  end

  task automatic env_defaults();
    k_cap           = POSTED ? 2 : 1;
    k_block_pct     = 0;
    k_block_min     = 1;
    k_block_max     = 1;
    k_deny_pct      = 0;
    k_wait_min      = 0;
    k_wait_max      = 2;
    k_long_pct      = 0;
    k_fail_pct      = 0;
    k_reset_pct     = 0;
    k_stray_pct     = 0;
    k_rst_in_state  = -1;
    k_rst_on_answer = 1'b0;
  endtask

  // ---------------------------------------------------------------- host
  // Pins change 2 units after an edge and are taken at the next one. Each
  // host task starts in a clock, drives the next sample and returns in a
  // clock with the next sample not yet driven.
  function automatic logic [LANES-1:0] rand_lanes();
    logic [LANES-1:0] l;
    do l = LANES'($urandom); while (l == '0);
    return l;
  endfunction

  task automatic drive_idle(input bit keep_cs);
    hb_cs_n  = keep_cs ? 1'b0 : 1'($urandom);
    hb_rd_n  = 1'b1;
    hb_wr_n  = '1;
    hb_addr  = ADDR_W'($urandom);
    hb_wdata = DATA_W'($urandom);
  endtask

  task automatic drive_strobe(input kind_e kind, input logic [LANES-1:0] lanes);
    case (kind)
      K_READ: begin
        hb_cs_n = 1'b0;
        hb_rd_n = 1'b0;
        hb_wr_n = '1;
      end
      K_WRITE: begin
        hb_cs_n = 1'b0;
        hb_rd_n = 1'b1;
        hb_wr_n = ~lanes;
      end
      K_BAD_NOCS: begin
        hb_cs_n = 1'b1;
        case ($urandom_range(
            2
        ))
          0: begin
            hb_rd_n = 1'b0;
            hb_wr_n = '1;
          end
          1: begin
            hb_rd_n = 1'b1;
            hb_wr_n = ~lanes;
          end
          default: begin
            hb_rd_n = 1'b0;
            hb_wr_n = ~lanes;
          end
        endcase
      end
      default: begin
        hb_cs_n = 1'b0;
        hb_rd_n = 1'b0;
        hb_wr_n = ~lanes;
      end
    endcase
  endtask

  // One strobe. ready_clks > 0: the host holds it for that many ready strobe
  // clocks (rdy_n seen low at a strobe sample, as the BFM host counts);
  // max_len: the host ends it after that many samples whatever rdy_n does
  // (abandoned if rdy_n was not released). wiggle: address, data, chip
  // select and the strobe lanes change after the first sample (the unit
  // takes them from the first one).
  task automatic host_strobe(input kind_e kind, input logic [LANES-1:0] lanes,
                             input logic [ADDR_W-1:0] addr, input logic [DATA_W-1:0] data,
                             input int unsigned ready_clks, input int unsigned max_len,
                             input bit wiggle);
    int unsigned len;
    int unsigned n_ready;
    logic        seen_rdy_n;
    drive_strobe(kind, lanes);
    hb_addr    = addr;
    hb_wdata   = data;
    // rdy_n of this clock is what the host sees at the first sample.
    seen_rdy_n = hb_rdy_n;
    len        = 0;
    n_ready    = 0;
    forever begin
      @(posedge clk);
      #2;
      len++;
      if (seen_rdy_n === 1'b0) n_ready++;
      seen_rdy_n = hb_rdy_n;
      if (ready_clks != 0 && n_ready >= ready_clks) break;
      if (len >= max_len) break;
      if (wiggle && $urandom_range(1) == 0) begin
        hb_addr  = ADDR_W'($urandom);
        hb_wdata = DATA_W'($urandom);
        hb_cs_n  = 1'($urandom);
        // Any strobe lanes, as long as the strobe stays active.
        do begin
          hb_rd_n = 1'($urandom);
          hb_wr_n = LANES'($urandom);
        end while (hb_rd_n && hb_wr_n == '1);
      end
    end
    if (ready_clks != 0 && n_ready >= ready_clks) n_honoured++;
    else n_abandoned++;
  endtask

  task automatic host_gap(input int unsigned gap, input bit keep_cs);
    if (gap == 0) n_merged++;
    repeat (gap) begin
      drive_idle(keep_cs);
      @(posedge clk);
      #2;
    end
  endtask

  task automatic host_cycle(input kind_e kind, input logic [LANES-1:0] lanes,
                            input logic [ADDR_W-1:0] addr, input logic [DATA_W-1:0] data,
                            input int unsigned ready_clks, input int unsigned max_len,
                            input bit wiggle, input int unsigned gap, input bit keep_cs);
    host_strobe(kind, lanes, addr, data, ready_clks, max_len, wiggle);
    host_gap(gap, keep_cs);
  endtask

  // A good cycle held until 1 to 3 ready strobe clocks, then a 1-sample gap.
  task automatic good_cycle(input kind_e kind, input logic [LANES-1:0] lanes,
                            input logic [ADDR_W-1:0] addr);
    host_cycle(kind, lanes, addr, DATA_W'($urandom), $urandom_range(3, 1), HONOUR_MAX_LEN, 1'b0, 1,
               1'($urandom));
  endtask

  // Offsets of the host address in the word that ADDR_W and DATA_W reach.
  function automatic bit off_reachable(input int unsigned off);
    case (DATA_W)
      32: return off == 0;
      16: return off == 0 || off == 2;
      default: return ADDR_W > 1 || off < 2;
    endcase
  endfunction

  // A random host address whose Wishbone byte address has offset off.
  function automatic logic [ADDR_W-1:0] addr_at(input logic [1:0] off);
    logic [ADDR_W-1:0] a;
    a = ADDR_W'($urandom);
    case (DATA_W)
      32: a = ADDR_W'($urandom);
      16: a[0] = off[1];
      default: begin
        a[0] = off[0];
        if (ADDR_W > 1) a[ADDR_W>1?1 : 0] = off[1];
      end
    endcase
    return a;
  endfunction

  function automatic bit is_bad_kind(input kind_e k);
    return k == K_BAD_NOCS || k == K_BAD_RDWR;
  endfunction

  // ---------------------------------------------------------------- tests
  int unsigned wait_list[4] = '{0, 1, 5, 40};

  task automatic t_directed();
    // Every lane pattern at every offset, writes and reads, the target with
    // 0 to 2 wait states, the queue with room.
    env_defaults();
    for (int off = 0; off < 4; off++) begin
      if (!off_reachable(off)) continue;
      for (int l = 1; l < (1 << LANES); l++) good_cycle(K_WRITE, LANES'(l), addr_at(2'(off)));
      good_cycle(K_READ, '1, addr_at(2'(off)));
      k_fail_pct = 100;
      good_cycle(K_READ, '1, addr_at(2'(off)));
      good_cycle(K_WRITE, rand_lanes(), addr_at(2'(off)));
      k_fail_pct = 0;
    end
    // The lowest and highest addresses.
    good_cycle(K_WRITE, '1, '0);
    good_cycle(K_READ, '1, '1);
    good_cycle(K_WRITE, '1, '1);
    // Bad cycles: strobe without chip select, read and write together; each
    // followed by a good one after the fastest gap.
    for (int i = 0; i < 6; i++) begin
      host_cycle(K_BAD_NOCS, rand_lanes(), addr_at(0), '0, 2, HONOUR_MAX_LEN, 1'b0, 1, 1'b0);
      good_cycle(K_READ, '1, addr_at(0));
      host_cycle(K_BAD_RDWR, rand_lanes(), addr_at(0), '0, 1, HONOUR_MAX_LEN, 1'b0, 1, 1'b1);
      good_cycle(K_WRITE, rand_lanes(), addr_at(0));
    end
    // Target wait states 0, 1, 5 and 40; failed answers; wiggled pins.
    foreach (wait_list[i]) begin
      k_wait_min = wait_list[i];
      k_wait_max = wait_list[i];
      for (int j = 0; j < 4; j++) begin
        k_fail_pct = (j == 3) ? 100 : 0;
        host_cycle(K_READ, '1, ADDR_W'($urandom), '0, 3, HONOUR_MAX_LEN, 1'b1, 1, 1'b0);
        host_cycle(K_WRITE, rand_lanes(), ADDR_W'($urandom), DATA_W'($urandom), 2, HONOUR_MAX_LEN,
                   1'b1, 1, 1'b1);
      end
    end
    env_defaults();
    // Queue full: ready low for 60 clocks, then room. A write and a read wait
    // in ISSUE, each with the strobe held and abandoned.
    for (int i = 0; i < 4; i++) begin
      block_left = 60;
      host_cycle(i < 2 ? K_WRITE : K_READ, rand_lanes(), ADDR_W'($urandom), DATA_W'($urandom), 2,
                 i % 2 == 0 ? HONOUR_MAX_LEN : 5, 1'b1, 1, 1'b0);
      // A strobe that begins while the abandoned request is pending.
      good_cycle(K_READ, '1, ADDR_W'($urandom));
    end
    // Abandoned in WAIT: a slow target, a strobe of 3 samples; the next
    // strobe begins while the unit still waits and is decoded back in IDLE.
    k_wait_min = 30;
    k_wait_max = 30;
    for (int i = 0; i < 4; i++) begin
      host_cycle(i % 2 == 0 ? K_READ : K_WRITE, rand_lanes(), ADDR_W'($urandom), DATA_W'($urandom),
                 0, 3, 1'b0, 2, 1'b0);
      host_cycle(K_WRITE, rand_lanes(), ADDR_W'($urandom), DATA_W'($urandom), 2, HONOUR_MAX_LEN,
                 1'b1, 1, 1'b0);
    end
    // Strobes of one sample, abandoned at once, each kind.
    k_wait_min = 0;
    k_wait_max = 4;
    for (int i = 0; i < 16; i++)
      host_cycle(kind_e'(i % 4), rand_lanes(), ADDR_W'($urandom), DATA_W'($urandom), 0, 1, 1'b0,
                 1 + i % 3, 1'b0);
    // Posted writes ahead of a read: their ends are not the read's answer.
    k_cap      = POSTED ? 4 : 1;
    k_wait_min = 6;
    k_wait_max = 12;
    for (int i = 0; i < 6; i++) begin
      repeat (3) good_cycle(K_WRITE, rand_lanes(), ADDR_W'($urandom));
      good_cycle(K_READ, '1, ADDR_W'($urandom));
    end
    // Chained strobes under one chip select, with gaps of 1 and of 0 samples
    // (a gap of 0 joins two strobes into one).
    env_defaults();
    for (int i = 0; i < 8; i++) begin
      host_cycle(K_READ, '1, ADDR_W'($urandom), '0, 2, HONOUR_MAX_LEN, 1'b0, i % 2, 1'b1);
      host_cycle(K_WRITE, rand_lanes(), ADDR_W'($urandom), DATA_W'($urandom), 1, HONOUR_MAX_LEN,
                 1'b0, 1, 1'b1);
    end
    // Reset in each state, in the clock of an answer, and with a strobe
    // already active when reset is released.
    for (int s = 0; s < 4; s++) begin
      for (int i = 0; i < 3; i++) begin
        k_rst_in_state = s;
        block_left     = (s == int'(S_ISSUE)) ? 10 : 0;
        k_wait_min     = (s == int'(S_WAIT)) ? 5 : 0;
        k_wait_max     = k_wait_min;
        host_cycle(i == 1 ? K_WRITE : K_READ, rand_lanes(), ADDR_W'($urandom), DATA_W'($urandom), 2,
                   i == 2 ? 12 : HONOUR_MAX_LEN, 1'b0, 1, 1'b0);
        k_rst_in_state = -1;
      end
    end
    env_defaults();
    for (int i = 0; i < 4; i++) begin
      k_rst_on_answer = 1'b1;
      host_cycle(K_READ, '1, ADDR_W'($urandom), '0, 2, 10, 1'b0, 1, 1'b0);
      k_rst_on_answer = 1'b0;
      good_cycle(K_READ, '1, ADDR_W'($urandom));
    end
  endtask

  // Random cycles in phases of random knobs: queue capacity, blocks of ready
  // low (short and long), target wait states (with some 100 to 300 clocks),
  // failures, resets, stray ends; the host mixes good, bad, abandoned,
  // wiggled and chained strobes with gaps of 0 and more.
  task automatic t_random();
    int unsigned cycles = 20000;
    int unsigned bad_pct = 10;
    int unsigned aband_pct = 10;
    int unsigned wiggle_pct = 10;
    void'($value$plusargs("cycles=%d", cycles));
    env_defaults();
    for (int i = 0; i < int'(cycles); i++) begin
      kind_e       kind;
      int unsigned gap;
      int unsigned r;
      if (i % 250 == 0) begin
        k_cap       = POSTED ? $urandom_range(8, 1) : 1;
        k_block_pct = $urandom_range(3) * 5;
        k_block_min = 1;
        k_block_max = ($urandom_range(2) == 0) ? 300 : 20;
        k_deny_pct  = $urandom_range(3) * 15;
        k_wait_min  = 0;
        k_wait_max  = ($urandom_range(2) == 0) ? 0 : $urandom_range(30, 1);
        k_long_pct  = ($urandom_range(3) == 0) ? 5 : 0;
        k_fail_pct  = $urandom_range(3) * 15;
        k_reset_pct = ($urandom_range(1) == 0) ? 0 : $urandom_range(30, 1);
        k_stray_pct = ($urandom_range(2) == 0) ? 10 : 0;
        bad_pct     = $urandom_range(3) * 7;
        aband_pct   = $urandom_range(3) * 12;
        wiggle_pct  = $urandom_range(1) * 30;
      end
      r = $urandom_range(99);
      if (r < bad_pct) kind = ($urandom_range(1) == 0) ? K_BAD_NOCS : K_BAD_RDWR;
      else kind = ($urandom_range(1) == 0) ? K_READ : K_WRITE;
      r = $urandom_range(99);
      if (r < 3) gap = 0;
      else if (r < 50) gap = 1;
      else if (r < 95) gap = $urandom_range(8, 2);
      else gap = $urandom_range(40, 9);
      if ($urandom_range(99) < aband_pct)
        host_cycle(kind, rand_lanes(), ADDR_W'($urandom), DATA_W'($urandom), 0, $urandom_range(12, 1
                   ), $urandom_range(99) < wiggle_pct, gap, 1'($urandom));
      else
        host_cycle(kind, rand_lanes(), ADDR_W'($urandom), DATA_W'($urandom), $urandom_range(4, 1),
                   HONOUR_MAX_LEN, $urandom_range(99) < wiggle_pct, gap, 1'($urandom));
    end
  endtask

  // Scenarios a test must have reached; a missing one fails the test.
  task automatic coverage_report();
    string missing;
    string names[4] = '{"IDLE", "ISSUE", "WAIT", "READY"};
    missing = "";
    $display("coverage: %0d accepts, %0d answers, %0d strobes honoured, %0d abandoned, %0d merged",
             n_accepts, n_answers, n_honoured, n_abandoned, n_merged);
    $display("coverage: %0d ignored write ends in WAIT, %0d stray ends, %0d same-clock abandons,",
             cov_ignored_end, cov_stray_end, cov_abandon_same_clock);
    $display("coverage: %0d strobes taken after an abandon, %0d rdy_n low clocks, %0d read data",
             cov_after_abandon, cov_rdy_low, n_rdata_released);
    $display("coverage: resets in IDLE %0d ISSUE %0d WAIT %0d READY %0d, in an answer clock %0d,",
             cov_rst_state[0], cov_rst_state[1], cov_rst_state[2], cov_rst_state[3],
             cov_rst_answer);
    $display("coverage: %0d resets released with a strobe active", cov_strobe_at_release);
    if (cov_tr[S_IDLE][S_ISSUE] == 0) missing = {missing, " IDLE>ISSUE"};
    if (cov_tr[S_IDLE][S_WAIT] == 0) missing = {missing, " IDLE>WAIT"};
    if (cov_ready_bad == 0) missing = {missing, " IDLE>READY(bad)"};
    if (cov_tr[S_ISSUE][S_WAIT] == 0) missing = {missing, " ISSUE>WAIT"};
    if (cov_tr[S_WAIT][S_READY] == 0) missing = {missing, " WAIT>READY"};
    if (cov_tr[S_WAIT][S_IDLE] == 0) missing = {missing, " WAIT>IDLE"};
    if (cov_tr[S_READY][S_IDLE] == 0) missing = {missing, " READY>IDLE"};
    if (POSTED) begin
      if (cov_ready_posted == 0) missing = {missing, " IDLE>READY(posted)"};
      if (cov_tr[S_ISSUE][S_READY] == 0) missing = {missing, " ISSUE>READY"};
      if (cov_tr[S_ISSUE][S_IDLE] == 0) missing = {missing, " ISSUE>IDLE"};
      if (cov_ignored_end == 0) missing = {missing, " ignored-write-end"};
    end
    for (int s = 0; s < 4; s++)
      if (cov_rst_state[s] == 0) missing = {missing, " reset-in-", names[s]};
    if (cov_rst_answer == 0) missing = {missing, " reset-in-answer"};
    if (cov_bad_nocs == 0) missing = {missing, " bad-no-cs"};
    if (cov_bad_rdwr == 0) missing = {missing, " bad-rd-wr"};
    if (cov_after_abandon == 0) missing = {missing, " strobe-after-abandon"};
    if (n_merged == 0) missing = {missing, " gap-0"};
    if (cov_strobe_at_release == 0) missing = {missing, " strobe-at-reset-release"};
    if (n_rdata_released == 0) missing = {missing, " read-data-released"};
    for (int off = 0; off < 4; off++) begin
      if (!off_reachable(off)) continue;
      if (cov_rd_ok[off] == 0) missing = {missing, $sformatf(" read-ok-off%0d", off)};
      if (cov_rd_fail[off] == 0) missing = {missing, $sformatf(" read-fail-off%0d", off)};
      for (int l = 1; l < (1 << LANES); l++)
      if (cov_wr[off][l] == 0) missing = {missing, $sformatf(" write-off%0d-lanes%0h", off, l)};
    end
    if (missing != "") begin
      n_fail++;
      $error("scenarios not reached:%s", missing);
    end
  endtask

  initial begin
    repeat (WATCHDOG_CLOCKS) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d clocks", WATCHDOG_CLOCKS);
  end

  initial begin
    string       name;
    int unsigned seed;
    name = "random";
    seed = 1;
    n_checks = 0;
    n_fail = 0;
    n_clk = 0;
    m_valid = 1'b0;
    m_rdata_known = 1'b0;
    rst_n_r = 1'b0;
    held_pending = 1'b0;
    env_on = 1'b0;
    block_left = 0;
    rst_left = 0;
    last_end_clk = -10;
    head_started = 1'b0;
    env_defaults();
    void'($value$plusargs("test=%s", name));
    $display("parameters: DATA_W %0d ADDR_W %0d WB_BASE 32'h%h POSTED %0d ERR_VALUE 32'h%h",
             DATA_W, ADDR_W, WB_BASE, POSTED, ERR_VALUE);
    if ($value$plusargs("seed=%d", seed)) process::self().srandom(seed);
    rst_n     = 1'b0;
    req_ready = 1'b0;
    end_v     = 1'b0;
    end_real  = 1'b0;
    end_we    = 1'b0;
    end_fail  = 1'b0;
    end_dat   = '0;
    drive_idle(1'b0);
    repeat (3) @(posedge clk);
    env_on = 1'b1;
    #2;
    if (name == "directed") t_directed();
    else if (name == "random") t_random();
    else begin
      n_fail++;
      $error("unknown test %s", name);
    end
    // Let the last cycle finish.
    drive_idle(1'b0);
    repeat (400) @(posedge clk);
    coverage_report();
    if (n_checks == 0) begin
      n_fail++;
      $error("no checks ran");
    end
    if (n_fail == 0) $display("TEST PASSED: %s, %0d checks", name, n_checks);
    else $display("TEST FAILED: %s, %0d mismatch(es) in %0d checks", name, n_fail, n_checks);
    $finish;
  end

endmodule
