// Cycle decoder: rebuilds every host-bus cycle from the registered pins,
// counts each phase in clocks and hands one descriptor a cycle to the checker.
module rt_cycle_decoder
  import rt_pkg::*;
#(
    parameter  int unsigned DATA_W = 16,
    parameter  int unsigned ADDR_W = 4,
    parameter  int unsigned TCNT_W = 8,
    localparam int unsigned LANES  = DATA_W / 8,
    localparam int unsigned WCNT_W = (TCNT_W > WCNT_W_MIN) ? TCNT_W : WCNT_W_MIN
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_cs,
    input  logic                     i_rd,
    input  logic        [ LANES-1:0] i_wr,
    input  logic                     i_wait,
    input  logic        [ADDR_W-1:0] i_addr,
    input  logic        [DATA_W-1:0] i_data,
    input  logic                     i_timeout,
    output logic        [WCNT_W-1:0] o_live_run,
    output logic                     o_desc_valid,
    output cycle_desc_t              o_desc,
    output logic                     o_idle
);

  typedef logic [TCNT_W-1:0] tcnt_t;
  typedef logic [WCNT_W-1:0] wcnt_t;

  localparam tcnt_t TCNT_MAX = '1;
  localparam wcnt_t WCNT_MAX = '1;
  localparam tcnt_t TCNT_ONE = tcnt_t'(1);
  localparam wcnt_t WCNT_ONE = wcnt_t'(1);

  // Framing states (doc/spec.rst, Cycle framing).
  typedef enum logic [2:0] {
    ST_IDLE     = 3'd0,
    ST_CS_SETUP = 3'd1,
    ST_STROBE   = 3'd2,
    ST_HOLD     = 3'd3,
    ST_RESYNC   = 3'd4
  } dec_state_e;

  // Counts and observations of the cycle in progress. They are kept after a
  // close until the next open, so a close can hand them over unchanged.
  typedef struct packed {
    tcnt_t                        t_as;
    tcnt_t                        t_cs;
    tcnt_t                        t_st;
    tcnt_t                        t_hold;
    wcnt_t                        t_wait;
    wcnt_t                        run;       // wait run ending at the last strobe sample
    wcnt_t                        wait_run;  // longest wait run of the cycle
    logic [LANES-1:0][TCNT_W-1:0] lane_cnt;
    logic [LANES-1:0]             be;        // write lanes seen in strobe samples
    logic                         saw_rd;
    logic                         saw_wr;
    logic                         no_cs;
    logic                         rw_both;
    logic                         cs_lost;
  } cyc_cnt_t;

  function automatic tcnt_t tcnt_inc(tcnt_t value);
    return (value == TCNT_MAX) ? value : value + TCNT_ONE;
  endfunction

  function automatic wcnt_t wcnt_inc(wcnt_t value);
    return (value == WCNT_MAX) ? value : value + WCNT_ONE;
  endfunction

  // Sample decode.
  logic strobe;
  logic idle_smp;
  logic addr_same;
  logic open_idle;
  logic reopen;
  logic cycle_open;
  logic strobe_cnt;
  logic first_strobe;
  logic cs_setup_cnt;
  logic hold_cnt;
  logic capture;
  logic timeout_close;
  logic idle_close;
  logic close;

  // Framing state and the address-setup run, which runs in every state.
  dec_state_e state_r;
  dec_state_e state_nxt;
  tcnt_t as_run_r;
  tcnt_t as_run_nxt;
  // The decoder input of the last reset clock is the pin registers' reset
  // value, not a pin sample: it must not start an address-setup run.
  logic reset_smp_r;
  logic [ADDR_W-1:0] addr_prev_r;

  // Cycle in progress.
  cyc_cnt_t cyc_r;
  cyc_cnt_t cyc_base;
  cyc_cnt_t cyc_nxt;
  wcnt_t run_prev;
  wcnt_t live_run;
  logic [ADDR_W-1:0] addr_r;
  logic [ADDR_W-1:0] addr_nxt;
  logic [DATA_W-1:0] data_r;
  logic [DATA_W-1:0] data_nxt;

  // Descriptor.
  cyc_cnt_t desc_cnt;
  logic [ADDR_W-1:0] desc_addr;
  logic [DATA_W-1:0] desc_data;
  cycle_desc_t desc_r;
  cycle_desc_t desc_nxt;
  logic desc_valid_r;
  logic desc_valid_nxt;

  always_comb begin
    strobe = i_rd || (i_wr != '0);
    idle_smp = !i_cs && !strobe;
    addr_same = (i_addr == addr_prev_r);

    // A cycle opens from IDLE on anything but an idle sample, and from HOLD
    // on a new strobe under the held chip select (which also closes).
    open_idle = (state_r == ST_IDLE) && !idle_smp;
    reopen = (state_r == ST_HOLD) && strobe;
    cycle_open = open_idle || reopen;

    // What the sample counts toward: a strobe clock in every state but
    // RESYNC, chip-select setup before the first strobe, hold after it.
    strobe_cnt = strobe && (state_r != ST_RESYNC);
    first_strobe = strobe_cnt && (state_r != ST_STROBE);
    cs_setup_cnt = i_cs && !strobe && ((state_r == ST_IDLE) || (state_r == ST_CS_SETUP));
    hold_cnt = i_cs && !strobe && ((state_r == ST_STROBE) || (state_r == ST_HOLD));
    capture = strobe_cnt || cs_setup_cnt;

    // The ready timeout is only meaningful in STROBE: elsewhere a strobe
    // sample starts a fresh run of at most one, never above a nonzero limit.
    timeout_close = (state_r == ST_STROBE) && strobe && i_timeout;
    idle_close    = idle_smp &&
                    ((state_r == ST_CS_SETUP) || (state_r == ST_STROBE) || (state_r == ST_HOLD));
    close = idle_close || timeout_close || reopen;
  end

  // Live wait run: the run including this sample. Only STROBE continues a
  // run; every other counting state starts the cycle's first strobe sample.
  always_comb begin
    run_prev = (state_r == ST_STROBE) ? cyc_r.run : '0;
    live_run = (strobe_cnt && i_wait) ? wcnt_inc(run_prev) : '0;
  end

  always_comb begin
    if (i_cs || reset_smp_r) begin
      as_run_nxt = '0;
    end else if (addr_same) begin
      as_run_nxt = tcnt_inc(as_run_r);
    end else begin
      as_run_nxt = TCNT_ONE;
    end
  end

  always_comb begin
    state_nxt = state_r;
    case (state_r)
      ST_IDLE: begin
        if (strobe) begin
          state_nxt = ST_STROBE;
        end else if (i_cs) begin
          state_nxt = ST_CS_SETUP;
        end
      end
      ST_CS_SETUP: begin
        if (strobe) begin
          state_nxt = ST_STROBE;
        end else if (!i_cs) begin
          state_nxt = ST_IDLE;
        end
      end
      ST_STROBE: begin
        if (strobe) begin
          if (timeout_close) begin
            state_nxt = ST_RESYNC;
          end
        end else if (i_cs) begin
          state_nxt = ST_HOLD;
        end else begin
          state_nxt = ST_IDLE;
        end
      end
      ST_HOLD: begin
        if (strobe) begin
          state_nxt = ST_STROBE;
        end else if (!i_cs) begin
          state_nxt = ST_IDLE;
        end
      end
      // After a ready timeout, chip select going inactive ends the cycle the
      // host abandoned; a strobe still active opens a cycle from IDLE.
      ST_RESYNC: begin
        if (!i_cs) begin
          state_nxt = ST_IDLE;
        end
      end
      default: state_nxt = ST_IDLE;
    endcase
  end

  // The cycle this sample belongs to: the one in progress, or a new one.
  // The second cycle under a held chip select has no address setup and
  // takes the hold of the cycle it follows as its chip-select setup.
  always_comb begin
    cyc_base = cyc_r;
    if (cycle_open) begin
      cyc_base = '0;
      if (reopen) begin
        cyc_base.t_cs = cyc_r.t_hold;
      end else if (addr_same) begin
        cyc_base.t_as = as_run_r;
      end
    end
  end

  always_comb begin
    cyc_nxt  = cyc_base;
    addr_nxt = addr_r;
    data_nxt = data_r;
    if (strobe_cnt) begin
      cyc_nxt.t_st = tcnt_inc(cyc_base.t_st);
      if (i_wait) begin
        cyc_nxt.t_wait = wcnt_inc(cyc_base.t_wait);
      end
      cyc_nxt.run = live_run;
      // The run never exceeds the longest run, so a new longest run is the
      // old one extended by this wait sample.
      if (i_wait && (run_prev == cyc_base.wait_run)) begin
        cyc_nxt.wait_run = live_run;
      end
      for (int lane = 0; lane < LANES; lane++) begin
        if (i_wr[lane]) begin
          cyc_nxt.lane_cnt[lane] = tcnt_inc(cyc_base.lane_cnt[lane]);
        end
      end
      cyc_nxt.be      = cyc_base.be | i_wr;
      cyc_nxt.saw_rd  = cyc_base.saw_rd || i_rd;
      cyc_nxt.saw_wr  = cyc_base.saw_wr || (i_wr != '0);
      cyc_nxt.rw_both = cyc_base.rw_both || (i_rd && (i_wr != '0));
      if (first_strobe) begin
        cyc_nxt.no_cs = !i_cs;
      end else if (!i_cs && !cyc_base.no_cs) begin
        cyc_nxt.cs_lost = 1'b1;
      end
    end
    if (cs_setup_cnt) begin
      cyc_nxt.t_cs = tcnt_inc(cyc_base.t_cs);
    end
    if (hold_cnt) begin
      cyc_nxt.t_hold = tcnt_inc(cyc_base.t_hold);
    end
    if (capture) begin
      addr_nxt = i_addr;
      data_nxt = i_data;
    end
  end

  // Only a close in STROBE (the timeout) includes its own sample; every other
  // close is on an idle sample, or on a strobe that belongs to the next cycle.
  always_comb begin
    if (state_r == ST_STROBE) begin
      desc_cnt  = cyc_nxt;
      desc_addr = addr_nxt;
      desc_data = data_nxt;
    end else begin
      desc_cnt  = cyc_r;
      desc_addr = addr_r;
      desc_data = data_r;
    end
  end

  always_comb begin
    desc_nxt = '0;
    if (desc_cnt.saw_wr) begin
      desc_nxt.kind = KIND_WRITE;
      desc_nxt.be[LANES-1:0] = desc_cnt.be;
    end else if (desc_cnt.saw_rd) begin
      desc_nxt.kind = KIND_READ;
      desc_nxt.be[LANES-1:0] = '1;
    end else begin
      desc_nxt.kind = KIND_CS_ONLY;
    end
    desc_nxt.addr[ADDR_W-1:0]     = desc_addr;
    desc_nxt.data[DATA_W-1:0]     = desc_data;
    desc_nxt.t_as[TCNT_W-1:0]     = desc_cnt.t_as;
    desc_nxt.t_cs[TCNT_W-1:0]     = desc_cnt.t_cs;
    desc_nxt.t_st[TCNT_W-1:0]     = desc_cnt.t_st;
    desc_nxt.t_hold[TCNT_W-1:0]   = desc_cnt.t_hold;
    desc_nxt.t_wait[WCNT_W-1:0]   = desc_cnt.t_wait;
    desc_nxt.wait_run[WCNT_W-1:0] = desc_cnt.wait_run;
    for (int lane = 0; lane < LANES; lane++) begin
      desc_nxt.lane_cnt[lane][TCNT_W-1:0] = desc_cnt.lane_cnt[lane];
    end
    desc_nxt.no_cs   = desc_cnt.no_cs;
    desc_nxt.rw_both = desc_cnt.rw_both;
    desc_nxt.cs_lost = desc_cnt.cs_lost;
    desc_nxt.timeout = timeout_close;
    desc_valid_nxt   = close;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= ST_IDLE;
      as_run_r     <= '0;
      reset_smp_r  <= 1'b1;
      cyc_r        <= '0;
      desc_valid_r <= 1'b0;
    end else begin
      state_r      <= state_nxt;
      as_run_r     <= as_run_nxt;
      reset_smp_r  <= 1'b0;
      cyc_r        <= cyc_nxt;
      desc_valid_r <= desc_valid_nxt;
    end
  end

  // Address, data and the descriptor payload are qualified by the state and
  // by o_desc_valid: not reset.
  always_ff @(posedge i_clk) begin
    addr_prev_r <= i_addr;
    addr_r      <= addr_nxt;
    data_r      <= data_nxt;
    if (close) begin
      desc_r <= desc_nxt;
    end
  end

  // The descriptor carries the longest run; the current one stays inside.
  logic unused_run;
  assign unused_run   = ^desc_cnt.run;

  assign o_live_run   = live_run;
  assign o_desc_valid = desc_valid_r;
  assign o_desc       = desc_r;
  assign o_idle       = (state_r == ST_IDLE);

`ifndef SYNTHESIS
  // Checker-only copies of the previous clock.
  logic  chk_reopen_r;
  wcnt_t chk_live_run_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chk_reopen_r   <= 1'b0;
      chk_live_run_r <= '0;
    end else begin
      chk_reopen_r   <= reopen;
      chk_live_run_r <= live_run;
    end
  end

  // One descriptor a close. Two in a row only when a strobe under a held chip
  // select closed the first cycle and the second closed on its next sample;
  // never three in a row.
  a_desc_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_desc_valid && !chk_reopen_r) |=> !o_desc_valid);
  a_desc_no_triple :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_desc_valid ##1 o_desc_valid) |=> !o_desc_valid);

  // Within a cycle every count only grows, so a saturated count stays there.
  a_t_as_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !cycle_open |-> (cyc_nxt.t_as == cyc_r.t_as));
  a_t_cs_mono :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !cycle_open |-> (cyc_nxt.t_cs >= cyc_r.t_cs));
  a_t_st_mono :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !cycle_open |-> (cyc_nxt.t_st >= cyc_r.t_st));
  a_t_hold_mono :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !cycle_open |-> (cyc_nxt.t_hold >= cyc_r.t_hold));
  a_t_wait_mono :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !cycle_open |-> (cyc_nxt.t_wait >= cyc_r.t_wait));
  a_wait_run_mono :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !cycle_open |-> (cyc_nxt.wait_run >= cyc_r.wait_run));
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_checks
    a_lane_cnt_mono :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !cycle_open |-> (cyc_nxt.lane_cnt[lane] >= cyc_r.lane_cnt[lane]));
  end
  // A saturated wait run stays saturated while the waits go on.
  a_run_sat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((state_r == ST_STROBE) && (cyc_r.run == WCNT_MAX) && strobe && i_wait)
    |=> (cyc_r.run == WCNT_MAX));
  a_as_run_sat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((as_run_r == TCNT_MAX) && !i_cs && addr_same) |=> (as_run_r == TCNT_MAX));
  // The current run never exceeds the longest one; before the first strobe
  // there is no run at all.
  a_run_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cyc_r.run <= cyc_r.wait_run);
  a_run_cs_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == ST_CS_SETUP) |-> (cyc_r.run == '0));

  // The decoder is in IDLE the clock after any idle sample.
  a_idle_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) idle_smp |=> o_idle);
  a_state_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r inside {ST_IDLE, ST_CS_SETUP, ST_STROBE, ST_HOLD, ST_RESYNC});
  // Nothing opens in RESYNC while chip select is held, and the decoder is in
  // IDLE the clock after a RESYNC sample with chip select inactive.
  a_resync_holds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((state_r == ST_RESYNC) && i_cs) |=> (state_r == ST_RESYNC) && !o_desc_valid);
  a_resync_exit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((state_r == ST_RESYNC) && !i_cs) |=> o_idle && !o_desc_valid);

  // The live run is nonzero only on a counted wait strobe, and once
  // saturated it stays there while the waits go on: it never wraps.
  a_live_run_sat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_live_run == WCNT_MAX) ##1 ((state_r == ST_STROBE) && strobe && i_wait)
    |-> (o_live_run == WCNT_MAX));
  a_live_run_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_live_run != '0) |-> (strobe_cnt && i_wait));
  // A timeout close carries the run one over the limit that closed it.
  a_timeout_desc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    timeout_close |=> (o_desc_valid && o_desc.timeout &&
                       (o_desc.wait_run[WCNT_W-1:0] == chk_live_run_r)));
`endif

endmodule
