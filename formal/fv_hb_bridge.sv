// Formal wrapper of hb_bridge (hb_bridge specification, Verification): the
// four block properties at the top-level ports, i_wb_timeout free, and the
// invariants on the design's state that make them inductive. CHECK selects the
// property: 1 one access per host cycle, 2 rdy_n only after the answer, 3 the
// wait-state bound, 4 the Wishbone master (0: the invariants only). HOLD 1: the
// host holds each strobe until it has seen ready; HOLD 0: any host, which may
// end a strobe at any clock and so abandon its cycle.
module fv_hb_bridge
  import hb_pkg::*;
#(
    parameter  int unsigned        DATA_W     = 8,
    parameter  int unsigned        ADDR_W     = 2,
    parameter  logic        [31:0] WB_BASE    = 32'h0000_0100,
    parameter  int unsigned        WBUF_DEPTH = 2,
    parameter  logic        [31:0] ERR_VALUE  = 32'hDEAD_BEEF,
    parameter  int unsigned        CHECK      = 1,
    parameter  bit                 HOLD       = 1'b1,
    localparam int unsigned        LANES      = DATA_W / 8
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic              i_hb_cs_n,
    input logic              i_hb_rd_n,
    input logic [ LANES-1:0] i_hb_wr_n,
    input logic [ADDR_W-1:0] i_hb_addr,
    input logic [DATA_W-1:0] i_hb_data,
    input logic [      31:0] i_wb_dat,
    input logic              i_wb_ack,
    input logic              i_wb_err,
    input logic [       7:0] i_wb_timeout,
    input logic              i_err_clr
);
  localparam int unsigned ENTRIES = (WBUF_DEPTH == 0) ? 1 : WBUF_DEPTH;
  localparam int unsigned LANE_SH = (LANES == 4) ? 2 : ((LANES == 2) ? 1 : 0);
  localparam int unsigned CNT_W = 6;  // host-cycle and access counters, differences only
  // Wait states: the bound (N + 1) x (T_eff + 2) + 1 with N up to ENTRIES + 1
  // is at most 10 x 258 + 1 = 2581.
  localparam int unsigned WAIT_W = 12;

  logic              hb_rdy_n;
  logic [DATA_W-1:0] hb_data;
  logic              hb_data_oe;
  logic              wb_cyc;
  logic              wb_stb;
  logic              wb_we;
  logic [      29:0] wb_adr;
  logic [       3:0] wb_sel;
  logic [      31:0] wb_dat;
  logic [       3:0] err_cause;
  logic [      31:0] err_addr;
  logic [      15:0] bad_cycles;
  logic              irq;

  hb_bridge #(
      .DATA_W    (DATA_W),
      .ADDR_W    (ADDR_W),
      .WB_BASE   (WB_BASE),
      .WBUF_DEPTH(WBUF_DEPTH),
      .ERR_VALUE (ERR_VALUE)
  ) u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_hb_cs_n   (i_hb_cs_n),
      .i_hb_rd_n   (i_hb_rd_n),
      .i_hb_wr_n   (i_hb_wr_n),
      .i_hb_addr   (i_hb_addr),
      .i_hb_data   (i_hb_data),
      .o_hb_rdy_n  (hb_rdy_n),
      .o_hb_data   (hb_data),
      .o_hb_data_oe(hb_data_oe),
      .o_wb_cyc    (wb_cyc),
      .o_wb_stb    (wb_stb),
      .o_wb_we     (wb_we),
      .o_wb_adr    (wb_adr),
      .o_wb_sel    (wb_sel),
      .o_wb_dat    (wb_dat),
      .i_wb_dat    (i_wb_dat),
      .i_wb_ack    (i_wb_ack),
      .i_wb_err    (i_wb_err),
      .i_wb_timeout(i_wb_timeout),
      .o_err_cause (err_cause),
      .o_err_addr  (err_addr),
      .o_bad_cycles(bad_cycles),
      .o_irq       (irq),
      .i_err_clr   (i_err_clr)
  );

  // Formal-only initial values: every trace starts with a reset clock.
  logic first_clk_r = 1'b1;
  always_ff @(posedge i_clk) first_clk_r <= 1'b0;

  // ------------------------------------------------------------ the host's side
  // The wrapper's own copy of the pin registers (sample n in clock n).
  logic              pin_strobe;
  logic              s_cs_r;
  logic              s_rd_r;
  logic [ LANES-1:0] s_wr_r;
  logic [ADDR_W-1:0] s_addr_r;
  logic              s_strobe;
  logic              p_strobe_r;  // sample n-1 had the strobe
  assign pin_strobe = !i_hb_rd_n || !(&i_hb_wr_n);
  assign s_strobe   = s_rd_r || (|s_wr_r);
  always_ff @(posedge i_clk) begin
    s_addr_r <= i_hb_addr;
    if (!i_rst_n) begin
      s_cs_r     <= 1'b0;
      s_rd_r     <= 1'b0;
      s_wr_r     <= '0;
      p_strobe_r <= 1'b0;
    end else begin
      s_cs_r     <= !i_hb_cs_n;
      s_rd_r     <= !i_hb_rd_n;
      s_wr_r     <= ~i_hb_wr_n;
      p_strobe_r <= s_strobe;
    end
  end

  // First strobe sample of a strobe, and the class of a sample.
  logic first;
  logic first_bad;
  logic first_waited;  // a read, or a write that is not posted
  assign first = s_strobe && !p_strobe_r;
  assign first_bad = !s_cs_r || (s_rd_r && (|s_wr_r));
  assign first_waited = s_rd_r || (WBUF_DEPTH == 0);

  // The sample the bridge takes a host cycle from (hb_bridge specification,
  // Host cycle): the first strobe sample, but while the host unit is still
  // busy with an abandoned request, the strobe's sample of the first clock it
  // is back in IDLE (with that sample's class, address and data). A strobe
  // that begins and ends meanwhile is not taken. mdl_state_r is that FSM as
  // the specification states it (Host-unit FSM), driven by the pins and by
  // the queue count the wrapper derives from the Wishbone pins; an invariant
  // ties it to the host unit. With HOLD 1 it is the first strobe sample.
  hb_host_state_e mdl_state_r;
  logic           take;
  logic           strobe_taken_r;  // the strobe of the previous sample was taken
  assign take = HOLD ? first : (s_strobe && (mdl_state_r == HOST_IDLE));

  // The host holds each strobe until it has seen rdy_n low (since the last
  // reset): ready_seen_r is rdy_n low in a clock of this strobe before this one.
  logic ready_seen_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !pin_strobe) ready_seen_r <= 1'b0;
    else if (s_strobe && !hb_rdy_n) ready_seen_r <= 1'b1;
  end

  // The current cycle: class, expected Wishbone byte address, wait states.
  logic              cyc_good_r;
  logic              cyc_waited_r;
  logic              cyc_read_r;
  logic [      31:0] cyc_badr_r;
  logic [WAIT_W-1:0] waits_r;  // strobe samples whose previous clock had rdy_n high
  logic              rdy_n_prev_r;
  logic              released_r;  // rdy_n has been low in this strobe
  logic [WAIT_W-1:0] waits_now;  // including this sample
  logic [      31:0] first_badr;
  assign waits_now  = (first ? '0 : waits_r) + ((rdy_n_prev_r && waits_r != '1) ? 1'b1 : 1'b0);
  assign first_badr = WB_BASE + (32'(s_addr_r) << LANE_SH);
  always_ff @(posedge i_clk) begin
    rdy_n_prev_r <= hb_rdy_n;
    if (!i_rst_n) begin
      rdy_n_prev_r <= 1'b1;
      cyc_good_r   <= 1'b0;
      cyc_waited_r <= 1'b0;
      cyc_read_r   <= 1'b0;
      cyc_badr_r   <= '0;
      waits_r      <= '0;
      released_r   <= 1'b0;
    end else begin
      if (take) begin
        cyc_good_r   <= !first_bad;
        cyc_waited_r <= !first_bad && first_waited;
        cyc_read_r   <= !first_bad && s_rd_r;
        cyc_badr_r   <= first_badr;
      end
      if (first) begin
        waits_r    <= waits_now;
        released_r <= !hb_rdy_n;
      end else if (s_strobe) begin
        waits_r <= waits_now;
        if (!hb_rdy_n) released_r <= 1'b1;
      end
    end
  end

  // Counters since reset: good host cycles, accesses started, accesses ended.
  logic [CNT_W-1:0] n_good_r;
  logic [CNT_W-1:0] n_start_r;
  logic [CNT_W-1:0] n_end_r;
  logic             cyc_prev_r;
  logic             acc_start;
  logic             acc_end_seen;  // an access ended in the previous clock
  assign acc_start = wb_cyc && !cyc_prev_r;
  assign acc_end_seen = cyc_prev_r && !wb_cyc;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      n_good_r   <= '0;
      n_start_r  <= '0;
      n_end_r    <= '0;
      cyc_prev_r <= 1'b0;
    end else begin
      cyc_prev_r <= wb_cyc;
      if (take && !first_bad) n_good_r <= n_good_r + 1'b1;
      if (acc_start) n_start_r <= n_start_r + 1'b1;
      if (acc_end_seen) n_end_r <= n_end_r + 1'b1;
    end
  end

  // Requests ahead of the cycle at its first strobe sample (the queue count
  // then, and a request still held by the host unit after an abandoned
  // cycle): good cycles taken before it, less the accesses ended before this
  // clock.
  logic [CNT_W-1:0] n_pending;
  logic [CNT_W-1:0] n_ahead_r;
  assign n_pending = n_good_r - n_end_r - (acc_end_seen ? CNT_W'(1) : CNT_W'(0));
  logic [CNT_W-1:0] n_unstarted;
  assign n_unstarted = n_good_r - n_start_r;

  // The largest effective timeout since reset.
  logic [8:0] teff_in;
  logic [8:0] teff_max_r;
  assign teff_in = (i_wb_timeout == 0) ? 9'd256 : {1'b0, i_wb_timeout};
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) teff_max_r <= teff_in;
    else if (teff_in > teff_max_r) teff_max_r <= teff_in;
  end
  logic [WAIT_W-1:0] w_max;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) n_ahead_r <= '0;
    else if (first) n_ahead_r <= n_pending;
  end
  logic [CNT_W-1:0] n_ahead;
  assign n_ahead = first ? n_pending : n_ahead_r;
  // (N + 1) x (T_eff + 2) + 1 with adders only (N is at most ENTRIES + 1).
  logic [WAIT_W-1:0] t_plus2;
  assign t_plus2 = WAIT_W'(teff_max_r) + WAIT_W'(2);
  always_comb begin
    w_max = WAIT_W'(1);
    for (int k = 0; k <= int'(ENTRIES) + 1; k++) begin
      if (k <= int'(n_ahead)) w_max = w_max + t_plus2;
    end
  end

  // ------------------------------------------------------------ the Wishbone side
  // The access in progress: clocks so far, its latched timeout (the value of
  // the clock before CYC rises), what an answer gives the host.
  logic [       8:0] acc_clk_r;
  logic [       8:0] acc_teff_r;
  logic [       8:0] teff_prev_r;
  logic              acc_we_r;
  logic [      29:0] acc_adr_r;
  logic [       3:0] acc_sel_r;
  logic [      31:0] acc_dat_r;
  logic              acc_end_now;
  logic [       8:0] acc_teff;
  // What the host is owed if the access ends in this clock: the addressed
  // lanes of an ACK, else ERR_VALUE (ERR, or the timeout). Registered every
  // CYC clock, so in the clock after CYC falls it is the last access
  // clock's (property 4 proves that clock is the access's end).
  logic [DATA_W-1:0] last_ans_r;
  assign acc_teff = acc_start ? teff_prev_r : acc_teff_r;
  assign acc_end_now = wb_cyc && (i_wb_ack || i_wb_err || (acc_start ? 9'd0 : acc_clk_r) == acc_teff);
  always_ff @(posedge i_clk) begin
    teff_prev_r <= teff_in;
    if (wb_cyc) begin
      acc_clk_r  <= (acc_start ? 9'd0 : acc_clk_r) + 9'd1;
      acc_teff_r <= acc_teff;
      acc_we_r   <= wb_we;
      acc_adr_r  <= wb_adr;
      acc_sel_r  <= wb_sel;
      acc_dat_r  <= wb_dat;
    end
    if (wb_cyc) begin
      last_ans_r <= (i_wb_ack && !i_wb_err) ?
          DATA_W'(i_wb_dat >> (8 * (cyc_badr_r[1:0]))) : ERR_VALUE[DATA_W-1:0];
    end
  end

  // ------------------------------------------------------------ the host unit as specified
  // The Host-unit FSM of the specification, for HOLD 0: the queue accepts a
  // request when fewer than ENTRIES are in it (the pending requests less one
  // held in ISSUE); a waited request is answered when its access ends, the
  // only one pending; a strobe sample without strobe in ISSUE or WAIT
  // abandons the cycle, which then ends in IDLE, not READY.
  logic                       mdl_gone_r;
  logic                       mdl_gone_now;
  logic                       mdl_room;
  logic                       mdl_answer;
  hb_host_state_e             mdl_state_nxt;
  logic           [CNT_W-1:0] mdl_q_count;
  always_comb begin
    mdl_q_count   = n_pending - CNT_W'(mdl_state_r == HOST_ISSUE);
    mdl_room      = mdl_q_count < CNT_W'(ENTRIES);
    mdl_answer    = (mdl_state_r == HOST_WAIT) && acc_end_now && (n_pending == CNT_W'(1));
    mdl_gone_now  = mdl_gone_r || !s_strobe;
    mdl_state_nxt = mdl_state_r;
    case (mdl_state_r)
      HOST_IDLE: begin
        if (s_strobe) begin
          if (first_bad) mdl_state_nxt = HOST_READY;
          else if (!mdl_room) mdl_state_nxt = HOST_ISSUE;
          else if (!first_waited) mdl_state_nxt = HOST_READY;
          else mdl_state_nxt = HOST_WAIT;
        end
      end
      HOST_ISSUE: begin
        if (mdl_room) begin
          if (cyc_waited_r) mdl_state_nxt = HOST_WAIT;
          else if (mdl_gone_now) mdl_state_nxt = HOST_IDLE;
          else mdl_state_nxt = HOST_READY;
        end
      end
      HOST_WAIT: begin
        if (mdl_answer) mdl_state_nxt = mdl_gone_now ? HOST_IDLE : HOST_READY;
      end
      default: begin
        if (!s_strobe) mdl_state_nxt = HOST_IDLE;
      end
    endcase
  end
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mdl_state_r    <= HOST_IDLE;
      mdl_gone_r     <= 1'b0;
      strobe_taken_r <= 1'b0;
    end else begin
      mdl_state_r    <= mdl_state_nxt;
      mdl_gone_r     <= ((mdl_state_r == HOST_ISSUE) || (mdl_state_r == HOST_WAIT)) && mdl_gone_now;
      strobe_taken_r <= s_strobe && (take || strobe_taken_r);
    end
  end

  // ------------------------------------------------------------ invariants
  // Strengthening invariants for the k-induction: the observers above tied to
  // the design's state, read by hierarchical reference. They are proven with
  // the properties (so they hold in every reachable state) and constrain no
  // input; with them each property is inductive in a few clocks, whatever the
  // length of the accesses.
  localparam bit POSTED = (WBUF_DEPTH != 0);
  localparam int unsigned PTR_W = (ENTRIES > 1) ? $clog2(ENTRIES) : 1;

  hb_host_state_e                  host_state;
  hb_req_t                         host_cmd;
  hb_req_t                         q_entry    [ENTRIES];
  logic           [     PTR_W-1:0] q_rd_ptr;
  logic           [     PTR_W-1:0] q_wr_ptr;
  logic           [HB_COUNT_W-1:0] q_count;
  logic           [  HB_TMO_W-1:0] m_wait;
  logic           [  HB_TMO_W-1:0] m_teff;
  assign host_state = u_dut.u_host.state_r;
  assign host_cmd   = u_dut.u_host.cmd_r;
  assign q_rd_ptr   = u_dut.u_wbuf.rd_ptr_r;
  assign q_wr_ptr   = u_dut.u_wbuf.wr_ptr_r;
  assign q_count    = u_dut.u_wbuf.count_r;
  assign m_wait     = u_dut.u_master.wait_r;
  assign m_teff     = hb_tmo_eff(u_dut.u_master.tmo_r);
  for (genvar i = 0; i < ENTRIES; i++) begin : g_entry
    assign q_entry[i] = u_dut.u_wbuf.entry_r[i];
  end

  // The current strobe's own request is outside the queue (first strobe
  // sample, or kept in ISSUE while the queue is full). With HOLD 0 it is
  // outside until taken, and a request kept in ISSUE (its own, or an
  // abandoned cycle's) is counted apart.
  logic host_busy;  // ISSUE or WAIT: the strobe is held
  logic own_out;
  assign host_busy = (host_state == HOST_ISSUE) || (host_state == HOST_WAIT);
  assign own_out = HOLD ? ((host_state == HOST_IDLE) || (host_state == HOST_ISSUE)) :
      !strobe_taken_r;

  // Queue shape: the write pointer is count entries past the read pointer;
  // the last entry is the one before the write pointer. Every entry held is a
  // posted write, but for the request the host waits on, which is the last.
  logic [PTR_W:0] q_wr_sum;
  logic [PTR_W-1:0] q_wr_exp;
  logic [PTR_W-1:0] q_last_ptr;
  logic q_shape_ok;
  logic q_kinds_ok;
  hb_req_t q_last;
  always_comb begin
    q_wr_sum   = {1'b0, q_rd_ptr} + (PTR_W + 1)'(q_count);
    q_wr_exp   = (32'(q_wr_sum) >= ENTRIES) ? PTR_W'(32'(q_wr_sum) - ENTRIES) : PTR_W'(q_wr_sum);
    q_last_ptr = (q_wr_ptr == '0) ? PTR_W'(ENTRIES - 1) : q_wr_ptr - 1'b1;
    q_last     = q_entry[0];
    for (int i = 0; i < ENTRIES; i++) begin
      if (32'(q_last_ptr) == i) q_last = q_entry[i];
    end
    q_shape_ok = (32'(q_count) <= ENTRIES) && (32'(q_rd_ptr) < ENTRIES) &&
        (32'(q_wr_ptr) < ENTRIES) && (q_wr_ptr == q_wr_exp);
    q_kinds_ok = 1'b1;
    for (int i = 0; i < ENTRIES; i++) begin
      // Entry i is held if it is fewer than count entries past the head.
      if (((i >= 32'(q_rd_ptr)) ? (i - 32'(q_rd_ptr)) : (i + ENTRIES - 32'(q_rd_ptr))) <
          32'(q_count)) begin
        if (!q_entry[i].we && !((host_state == HOST_WAIT) && (32'(q_last_ptr) == i))) begin
          q_kinds_ok = 1'b0;
        end
      end
    end
  end

  // Bound budget. Of the cycle's set (the N requests ahead and its own),
  // set_started accesses have started, each given T_eff + 2 clocks of the
  // bound; the running one has rem_running of them left (its CYC clocks after
  // this one and the idle clock after its end). Until rdy_n is released, the
  // waits so far and rem_running fit set_started x (T_eff + 2) + 1: a larger
  // timeout later only widens the budget, and each start adds T_eff + 2.
  logic [ CNT_W-1:0] set_unstarted;
  logic [ CNT_W-1:0] set_started;
  logic [WAIT_W-1:0] rem_running;
  logic [WAIT_W-1:0] budget_started;
  assign set_unstarted = CNT_W'(q_count) - CNT_W'(wb_cyc) + CNT_W'(own_out) +
      CNT_W'(!HOLD && (host_state == HOST_ISSUE));
  assign set_started = n_ahead + CNT_W'(1) - set_unstarted;
  assign rem_running = wb_cyc ? (WAIT_W'(m_teff) - WAIT_W'(m_wait) + WAIT_W'(1)) : '0;
  always_comb begin
    budget_started = WAIT_W'(1);
    for (int k = 1; k <= int'(ENTRIES) + 2; k++) begin
      if (k <= int'(set_started)) budget_started = budget_started + t_plus2;
    end
  end

  always_comb begin
    if (!first_clk_r && i_rst_n) begin
      // The wrapper's pin registers are the design's.
      a_hb_inv_pins :
      assert (s_cs_r == u_dut.u_host.cs_r && s_rd_r == u_dut.u_host.rd_r &&
              s_wr_r == u_dut.u_host.wr_r && s_addr_r == u_dut.u_host.addr_r);
      a_hb_inv_rdy_exact : assert (hb_rdy_n == !((host_state == HOST_READY) && s_strobe));
      a_hb_inv_gap_rdy : assert (p_strobe_r || rdy_n_prev_r);
      if (HOLD) begin
        // No cycle is abandoned, as the host holds each strobe until ready;
        // IDLE only after a sample without strobe.
        a_hb_inv_not_gone : assert (!u_dut.u_host.gone_r);
        a_hb_inv_idle_gap : assert ((host_state == HOST_IDLE) == !p_strobe_r);
      end else begin
        // The host unit is the specified FSM; it holds the cycle of the
        // strobe of the previous sample unless that cycle is abandoned.
        a_hb_inv_model : assert (host_state == mdl_state_r && u_dut.u_host.gone_r == mdl_gone_r);
        // Once a waited request is answered nothing is pending until the
        // next cycle is taken.
        if (((host_state == HOST_IDLE) || (host_state == HOST_READY)) && cyc_waited_r) begin
          a_hb_inv_waited_done : assert (q_count == '0 && !wb_cyc);
        end
        a_hb_inv_taken :
        assert ((host_state != HOST_IDLE || !strobe_taken_r) &&
                (host_state != HOST_READY || strobe_taken_r) &&
                (!host_busy || strobe_taken_r == !mdl_gone_r));
      end
      if (host_busy) begin
        if (HOLD) begin
          a_hb_inv_busy : assert (s_strobe && !ready_seen_r && rdy_n_prev_r);
        end else begin
          a_hb_inv_busy_any : assert (rdy_n_prev_r && !released_r);
        end
        // The kept request is the cycle's own.
        a_hb_inv_cmd :
        assert (cyc_good_r && host_cmd.badr == cyc_badr_r && host_cmd.we == !cyc_read_r &&
                cyc_waited_r == !(POSTED && host_cmd.we));
      end
      if (host_state == HOST_WAIT) begin
        a_hb_inv_wait_kind : assert (!(POSTED && host_cmd.we));
        // The request waited on is in the queue, the last entry.
        a_hb_inv_wait_own :
        assert (q_count != '0 && q_last.we == host_cmd.we && q_last.badr == host_cmd.badr);
      end
      if (ready_seen_r) begin
        a_hb_inv_seen : assert ((host_state == HOST_READY) && s_strobe);
      end
      if (released_r && p_strobe_r) begin
        a_hb_inv_released : assert (host_state == HOST_READY);
      end
      a_hb_inv_class : assert ((!cyc_read_r || cyc_waited_r) && (!cyc_waited_r || cyc_good_r));
      a_hb_inv_align : assert ((cyc_badr_r[1:0] & 2'(LANES - 1)) == 2'b00);
      // Queue.
      a_hb_inv_q_shape : assert (q_shape_ok);
      a_hb_inv_q_kinds : assert (q_kinds_ok);
      if (!POSTED) begin
        a_hb_inv_q_np : assert (q_count == HB_COUNT_W'(host_state == HOST_WAIT));
      end
      // Master: the wrapper's access clock and timeout are the master's.
      if (wb_cyc) begin
        a_hb_inv_m_count : assert (q_count != '0);
        a_hb_inv_m_wait : assert (m_wait <= m_teff && m_teff <= teff_max_r);
        if (cyc_prev_r) begin
          a_hb_inv_m_run : assert (acc_clk_r == m_wait && acc_teff_r == m_teff);
        end else begin
          a_hb_inv_m_start : assert (m_wait == '0 && m_teff == teff_prev_r);
        end
      end
      a_hb_inv_teff_max : assert (teff_max_r != '0 && teff_max_r <= 9'd256);
      // Counters since reset against the queue; N is at most the queue's size
      // (and one request an abandoned cycle keeps in ISSUE, with HOLD 0).
      a_hb_inv_ahead : assert (n_ahead <= CNT_W'(HOLD ? ENTRIES : ENTRIES + 1));
      a_hb_inv_n_end :
      assert (n_good_r - n_end_r - CNT_W'(acc_end_seen) ==
              CNT_W'(q_count) + CNT_W'(host_state == HOST_ISSUE));
      a_hb_inv_n_start :
      assert (n_good_r - n_start_r == CNT_W'(q_count) - CNT_W'(wb_cyc && cyc_prev_r) +
              CNT_W'(host_state == HOST_ISSUE));
      // Until released, the waits so far and the clocks left fit the budget
      // (summed one bit wider than the counter, so the sum cannot wrap).
      if (s_strobe && host_state != HOST_READY) begin
        a_hb_inv_budget :
        assert (set_unstarted <= n_ahead + CNT_W'(1) &&
                (WAIT_W + 1)'(waits_now) + (WAIT_W + 1)'(rem_running) <=
                (WAIT_W + 1)'(budget_started));
      end
    end
  end

  // ------------------------------------------------------------ environment
  // With HOLD 0 the host is free: only the reset at the first clock.
  always_comb begin
    if (first_clk_r) assume (!i_rst_n);
    if (HOLD && !first_clk_r && s_strobe && !ready_seen_r) begin
      // Sample n has the strobe and the host has not seen ready at an edge
      // of this strobe yet (rdy_n of clocks up to n-1): sample n+1 keeps it.
      assume (pin_strobe);
    end
  end

  // ------------------------------------------------------------ properties
  logic rdy_fall;  // rdy_n released in this clock
  assign rdy_fall = !hb_rdy_n && rdy_n_prev_r;

  always_comb begin
    if (!first_clk_r && i_rst_n) begin
      if (CHECK == 1) begin
        // No access without a good host cycle; at most ENTRIES + 1 waiting.
        a_hb_no_extra_access : assert (n_unstarted <= CNT_W'(ENTRIES + 1));
        // When the host is released on an answer, every good cycle has had
        // exactly one access and none is running.
        if (rdy_fall && cyc_waited_r) begin
          a_hb_one_access_each : assert (n_unstarted == '0 && !wb_cyc);
        end
        if (rdy_fall && cyc_good_r && !cyc_waited_r) begin
          a_hb_posted_room : assert (n_unstarted <= CNT_W'(ENTRIES));
        end
        if (take && first_bad) begin
          a_hb_bad_no_room : assert (n_unstarted <= CNT_W'(ENTRIES));
        end
        // An abandoned cycle's request still runs, once: when the bridge
        // takes its next cycle, the previous one's request has been accepted
        // and, if waited on, its access has run and ended.
        if (!HOLD && take) begin
          if (cyc_waited_r) begin
            a_hb_prev_done : assert (n_pending == '0 && n_unstarted == '0 && !wb_cyc);
          end else if (cyc_good_r) begin
            a_hb_prev_accepted : assert (n_pending <= CNT_W'(ENTRIES));
          end
        end
      end
      if (CHECK == 2) begin
        // rdy_n low only on a sampled strobe.
        if (!hb_rdy_n) begin
          a_hb_rdy_on_strobe : assert (s_strobe);
          // ... and only to the strobe's own cycle, never to a strobe that
          // began while an abandoned request was still running.
          if (!HOLD) begin
            a_hb_rdy_own_cycle : assert (strobe_taken_r);
          end
        end
        // A read or non-posted write is released only in the clock after
        // its own access ended (CYC fell; the access's address is that of the
        // last CYC clock), with the answer's data for a read.
        if (rdy_fall && cyc_waited_r) begin
          a_hb_rdy_after_answer : assert (acc_end_seen && acc_adr_r == cyc_badr_r[31:2]);
          // The access that ended is the last one taken (nothing is pending),
          // not an abandoned cycle's to the same address.
          if (!HOLD) begin
            a_hb_rdy_own_answer : assert (n_pending == '0);
          end
          if (cyc_read_r) begin
            a_hb_rdy_read_data : assert (!acc_we_r && hb_data == last_ans_r);
          end
        end
        // Once released, rdy_n stays low until the strobe ends.
        if (released_r && s_strobe && !first) begin
          a_hb_rdy_held : assert (!hb_rdy_n);
        end
      end
      if (CHECK == 3) begin
        // The wait states of a strobe never exceed the bound.
        a_hb_ahead_range : assert (n_ahead <= CNT_W'(ENTRIES + 1));
        if (s_strobe) begin
          a_hb_wait_bound : assert (waits_now <= w_max);
        end
      end
      if (CHECK == 4) begin
        a_hb_stb_eq_cyc : assert (wb_stb == wb_cyc);
        if (cyc_prev_r && !first_clk_r) begin
          // held until the end, dropped in the clock after it
          if (wb_cyc && !acc_start) begin
            a_hb_req_stable :
            assert (wb_we == acc_we_r && wb_adr == acc_adr_r && wb_sel == acc_sel_r &&
                                    (!wb_we || wb_dat == acc_dat_r));
          end
        end
        if (wb_cyc) begin
          a_hb_access_len : assert ((acc_start ? 9'd0 : acc_clk_r) <= acc_teff);
        end
      end
    end
  end

  // Held until ACK, ERR or the timeout, dropped in the next clock.
  logic end_prev_r;
  logic cyc_run_prev_r;
  always_ff @(posedge i_clk) begin
    end_prev_r <= acc_end_now;
    cyc_run_prev_r <= wb_cyc && !acc_end_now && i_rst_n;
    if (!i_rst_n) begin
      end_prev_r <= 1'b0;
      cyc_run_prev_r <= 1'b0;
    end
  end
  always_comb begin
    if (!first_clk_r && i_rst_n && CHECK == 4) begin
      if (end_prev_r) begin
        a_hb_drop_after_end : assert (!wb_cyc);
      end
      if (cyc_run_prev_r) begin
        a_hb_held_to_end : assert (wb_cyc);
      end
    end
  end

  // Reachability.
  always_comb begin
    if (!first_clk_r && i_rst_n) begin
      c_read_released : cover (rdy_fall && cyc_read_r);
      c_timeout_end : cover (acc_end_now && !i_wb_ack && !i_wb_err);
      c_queue_full : cover (n_unstarted == CNT_W'(ENTRIES));
      // The timeout input changes while an access runs on its latched value.
      c_timeout_moves : cover (wb_cyc && cyc_prev_r && teff_in != acc_teff_r);
      // A host cycle takes exactly the bound.
      c_bound_met : cover (s_strobe && rdy_fall && waits_now == w_max);
      if (!HOLD) begin
        // A read or non-posted write abandoned; a strobe taken after its
        // first sample; one never taken.
        c_abandoned_waited :
        cover (p_strobe_r && !s_strobe && strobe_taken_r && !released_r && cyc_waited_r);
        c_late_take : cover (take && !first);
        c_strobe_dropped : cover (p_strobe_r && !s_strobe && !strobe_taken_r);
      end
      // With writes posted: a posted write abandoned while the queue is full,
      // and so ENTRIES + 1 requests ahead of a strobe (without posting, a
      // request waits in ISSUE only behind a posted write).
      if (!HOLD && POSTED) begin
        c_abandoned_issue : cover (mdl_state_r == HOST_ISSUE && mdl_gone_r && !cyc_waited_r);
        c_ahead_max : cover (first && n_pending == CNT_W'(ENTRIES + 1));
      end
    end
  end

endmodule
