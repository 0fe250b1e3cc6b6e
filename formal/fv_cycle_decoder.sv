// Formal wrapper of rt_cycle_decoder (doc/spec.rst, Bus phase model): IDLE the
// clock after any idle sample, and after a RESYNC sample with chip select
// inactive; RESYNC holds while chip select is active; no more closes than the
// framing allows. The ready timeout is a free input, or comes from
// rt_timing_checker with free limits (USE_CHECKER). Checks read the ports only.
module fv_cycle_decoder
  import rt_pkg::*;
#(
    parameter  int unsigned DATA_W      = 16,
    parameter  int unsigned ADDR_W      = 2,
    parameter  int unsigned TCNT_W      = 4,
    parameter  bit          USE_CHECKER = 1'b0,
    // RESYNC observer span: 0 follows RESYNC however long chip select is
    // held; N > 0 only through its first N samples with chip select active.
    parameter  int unsigned RESYNC_SPAN = 0,
    localparam int unsigned LANES       = DATA_W / 8,
    localparam int unsigned WCNT_W      = (TCNT_W > WCNT_W_MIN) ? TCNT_W : WCNT_W_MIN
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic                 i_cs,
    input logic                 i_rd,
    input logic    [ LANES-1:0] i_wr,
    input logic                 i_wait,
    input logic    [ADDR_W-1:0] i_addr,
    input logic    [DATA_W-1:0] i_data,
    input logic                 i_timeout,
    input limits_t              i_limits
);

  // Closes in the last HIST_N + 1 samples are checked against the bound.
  localparam int unsigned HIST_N = 7;

  logic                     timeout;
  logic        [WCNT_W-1:0] live_run;
  logic                     desc_valid;
  cycle_desc_t              desc;
  logic                     idle;

  rt_cycle_decoder #(
      .DATA_W(DATA_W),
      .ADDR_W(ADDR_W),
      .TCNT_W(TCNT_W)
  ) u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cs        (i_cs),
      .i_rd        (i_rd),
      .i_wr        (i_wr),
      .i_wait      (i_wait),
      .i_addr      (i_addr),
      .i_data      (i_data),
      .i_timeout   (timeout),
      .o_live_run  (live_run),
      .o_desc_valid(desc_valid),
      .o_desc      (desc),
      .o_idle      (idle)
  );

  if (USE_CHECKER) begin : g_checker
    logic cyc_valid;
    rec_t cyc_rec;
    rt_timing_checker #(
        .DATA_W(DATA_W),
        .TCNT_W(TCNT_W)
    ) u_checker (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_limits    (i_limits),
        .i_live_run  (live_run),
        .o_timeout   (timeout),
        .i_desc_valid(desc_valid),
        .i_desc      (desc),
        .o_cyc_valid (cyc_valid),
        .o_cyc_rec   (cyc_rec)
    );
    logic unused_checker;
    assign unused_checker = ^{cyc_valid, cyc_rec, i_timeout};
  end else begin : g_free_timeout
    assign timeout = i_timeout;
    logic unused_limits;
    assign unused_limits = ^i_limits;
  end

  // Formal-only initial values: every trace starts with a reset clock, and
  // prev_run_r is i_rst_n of the previous clock.
  logic first_clk_r = 1'b1;
  logic prev_run_r = 1'b0;
  always_ff @(posedge i_clk) begin
    first_clk_r <= 1'b0;
    prev_run_r  <= i_rst_n;
  end

  always_comb begin
    if (first_clk_r) begin
      assume (!i_rst_n);
    end
  end

  // Only the timeout and NO_CS observations of the descriptor are looked at.
  logic unused_desc;
  assign unused_desc = ^desc;

  logic strobe;
  logic idle_smp;
  assign strobe   = i_rd || (i_wr != '0);
  assign idle_smp = !i_cs && !strobe;

  // Descriptor history (bit 0 is the previous clock), cleared by reset: a
  // reset emits no descriptor, so no window of closes spans it.
  logic [HIST_N-1:0] dv_hist_r;
  logic              prev_idle_smp_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dv_hist_r <= '0;
    end else begin
      dv_hist_r <= {dv_hist_r[HIST_N-2:0], desc_valid};
    end
    prev_idle_smp_r <= idle_smp;
  end

  // Descriptors in the window of the last len clocks, this one included.
  function automatic int unsigned closes_in(logic [HIST_N-1:0] hist, logic now, int unsigned len);
    int unsigned count;
    count = int'(now);
    for (int age = 0; age < HIST_N; age++) begin
      if (age < len - 1) begin
        count += int'(hist[age]);
      end
    end
    return count;
  endfunction

  // RESYNC seen at the ports: its first clock is the one with the timeout
  // descriptor, and it lasts while its samples have chip select active.
  // resync_held_r counts those samples and saturates, so with RESYNC_SPAN 0
  // it stays nonzero however long RESYNC lasts. Reset returns the decoder to
  // IDLE, so it clears the observer.
  localparam int unsigned HELD_W = (RESYNC_SPAN < 3) ? 2 : $clog2(RESYNC_SPAN + 2);
  localparam logic [HELD_W-1:0] HELD_SAT = '1;
  logic [HELD_W-1:0] resync_held_r;
  logic              resync;
  logic              resync_hold_smp_r;
  logic              resync_exit_smp_r;
  logic              resync_exit_strobe_r;
  logic              resync_reopen_r;
  logic              resync_reopened_r;
  assign resync = (desc_valid && desc.timeout) ||
                  ((resync_held_r != '0) &&
                   ((RESYNC_SPAN == 0) || (int'(resync_held_r) <= RESYNC_SPAN)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !resync || !i_cs) begin
      resync_held_r <= '0;
    end else if (resync_held_r != HELD_SAT) begin
      resync_held_r <= resync_held_r + 1'b1;
    end
    resync_hold_smp_r    <= i_rst_n && resync && i_cs;
    resync_exit_smp_r    <= i_rst_n && resync && !i_cs;
    // For the covers: a strobe still active at the RESYNC exit, the strobe
    // without chip select that opens from IDLE next, and that cycle's close.
    resync_exit_strobe_r <= i_rst_n && resync && !i_cs && strobe;
    resync_reopen_r      <= i_rst_n && resync_exit_strobe_r && idle && strobe && !i_cs;
    if (!i_rst_n || desc_valid) begin
      resync_reopened_r <= 1'b0;
    end else if (resync_reopen_r && !idle) begin
      resync_reopened_r <= 1'b1;
    end
  end

  always_comb begin
    if (!first_clk_r) begin
      if (prev_idle_smp_r) begin
        a_dec_idle_next : assert (idle);
      end
      // RESYNC leaves for IDLE on chip select inactive, whatever the strobes
      // do, and stays, with no descriptor, while chip select is active.
      if (resync_exit_smp_r) begin
        a_dec_resync_exit : assert (idle && !desc_valid);
      end
      if (resync_hold_smp_r) begin
        a_dec_resync_holds : assert (!idle && !desc_valid);
      end
      if (!prev_run_r) begin
        a_dec_reset_idle : assert (idle && !desc_valid);
      end
      a_dec_no_triple : assert (!(dv_hist_r[1] && dv_hist_r[0] && desc_valid));
      // The live run is 0 on a sample that is not a wait strobe sample.
      if (!(strobe && i_wait)) begin
        a_dec_live_run_zero : assert (live_run == '0);
      end
    end
  end

  // At most floor(L/2) + 1 closes in any L consecutive samples.
  for (genvar len = 3; len <= HIST_N + 1; len++) begin : g_rate
    always_comb begin
      if (!first_clk_r) begin
        a_dec_close_rate : assert (closes_in(dv_hist_r, desc_valid, len) <= len / 2 + 1);
      end
    end
  end

  // Reachability, for the cover task.
  always_comb begin
    if (!first_clk_r && prev_run_r) begin
      c_idle_after_busy : cover (dv_hist_r[0] && idle && !desc_valid && prev_idle_smp_r);
      c_two_closes : cover (dv_hist_r[0] && desc_valid);
      c_timeout_close : cover (desc_valid && desc.timeout);
      c_densest : cover (closes_in(dv_hist_r, desc_valid, HIST_N + 1) == (HIST_N + 1) / 2 + 1);
      c_resync_exit_strobe : cover (resync && !i_cs && strobe);
      c_resync_reopen : cover (resync_reopen_r && !idle);
      c_resync_reopen_close : cover (resync_reopened_r && desc_valid && desc.no_cs);
      c_resync_second_timeout :
      cover (resync_reopened_r && desc_valid && desc.no_cs && desc.timeout);
      c_resync_held_exit : cover (resync && (resync_held_r >= 2) && !i_cs);
    end
  end

endmodule
