// Formal wrapper of hb_bridge (doc/hb_bridge.rst, Verification): the four
// block properties, observed at the top-level ports only. CHECK selects the
// property a task proves: 1 one access per host cycle, 2 rdy_n only after the
// answer, 3 the wait-state bound, 4 the Wishbone master protocol.
module fv_hb_bridge #(
    parameter  int unsigned        DATA_W     = 8,
    parameter  int unsigned        ADDR_W     = 2,
    parameter  logic        [31:0] WB_BASE    = 32'h0000_0100,
    parameter  int unsigned        WBUF_DEPTH = 2,
    parameter  logic        [31:0] ERR_VALUE  = 32'hDEAD_BEEF,
    parameter  int unsigned        CHECK      = 1,
    // 0: i_wb_timeout is free; N: the environment keeps it at most N (and
    // not 0, which means 256)
    parameter  int unsigned        TMO_MAX    = 0,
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
  localparam int unsigned WAIT_W = 12;  // wait states: (8 + 1) x 258 + 1 fits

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

  // First strobe sample of a host cycle and its class.
  logic first;
  logic first_bad;
  logic first_waited;  // a read, or a write that is not posted
  assign first = s_strobe && !p_strobe_r;
  assign first_bad = !s_cs_r || (s_rd_r && (|s_wr_r));
  assign first_waited = s_rd_r || (WBUF_DEPTH == 0);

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
    end else if (first) begin
      cyc_good_r   <= !first_bad;
      cyc_waited_r <= !first_bad && first_waited;
      cyc_read_r   <= !first_bad && s_rd_r;
      cyc_badr_r   <= first_badr;
      waits_r      <= waits_now;
      released_r   <= !hb_rdy_n;
    end else if (s_strobe) begin
      waits_r <= waits_now;
      if (!hb_rdy_n) released_r <= 1'b1;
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
      if (first && !first_bad) n_good_r <= n_good_r + 1'b1;
      if (acc_start) n_start_r <= n_start_r + 1'b1;
      if (acc_end_seen) n_end_r <= n_end_r + 1'b1;
    end
  end

  // Requests ahead of the cycle at its first strobe sample (the queue count
  // then): good cycles before it, less the accesses ended before this clock.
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

  // ------------------------------------------------------------ environment
  always_comb begin
    if (first_clk_r) assume (!i_rst_n);
    if (!first_clk_r && s_strobe && !ready_seen_r) begin
      // Sample n has the strobe and the host has not seen ready at an edge
      // of this strobe yet (rdy_n of clocks up to n-1): sample n+1 keeps it.
      assume (pin_strobe);
    end
    if (TMO_MAX != 0) assume (i_wb_timeout != 0 && 32'(i_wb_timeout) <= TMO_MAX);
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
        if (first && first_bad) begin
          a_hb_bad_no_room : assert (n_unstarted <= CNT_W'(ENTRIES));
        end
      end
      if (CHECK == 2) begin
        // rdy_n low only on a sampled strobe.
        if (!hb_rdy_n) begin
          a_hb_rdy_on_strobe : assert (s_strobe);
        end
        // A read or non-posted write is released only in the clock after
        // its own access ended (CYC fell; the access's address is that of the
        // last CYC clock), with the answer's data for a read.
        if (rdy_fall && cyc_waited_r) begin
          a_hb_rdy_after_answer : assert (acc_end_seen && acc_adr_r == cyc_badr_r[31:2]);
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
    end
  end

endmodule
