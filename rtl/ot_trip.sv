// ot_trip top level: overcurrent trip latch with leading-edge blanking.
// Parameter checks, the wiring of the units and the block-level assertions;
// doc/ot_trip.rst describes every unit.
module ot_trip
  import ot_pkg::*;
#(
    parameter int unsigned N_CH    = 4,
    parameter int unsigned BLANK_N = 3
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    // drive side
    input  logic [   N_CH-1:0] i_cmp,
    input  logic [BLANK_N-1:0] i_blank,
    input  logic               i_cycle,
    input  logic               i_ext,
    output logic               o_trip,
    output logic               o_irq,
    // Wishbone B4 classic slave
    input  logic               i_wb_cyc,
    input  logic               i_wb_stb,
    input  logic               i_wb_we,
    input  logic [       11:2] i_wb_adr,
    input  logic [        3:0] i_wb_sel,
    input  logic [       31:0] i_wb_dat,
    output logic [       31:0] o_wb_dat,
    output logic               o_wb_ack,
    output logic               o_wb_err
);

  // Parameter ranges (doc/ot_trip.rst, Parameters).
  if (N_CH < 1 || N_CH > OT_N_CH_MAX) begin : g_bad_n_ch
    $fatal(1, "ot_trip: N_CH must be 1 to 8, not %0d", N_CH);
  end
  if (BLANK_N < 1 || BLANK_N > OT_BLANK_N_MAX) begin : g_bad_blank_n
    $fatal(1, "ot_trip: BLANK_N must be 1 to 8, not %0d", BLANK_N);
  end

  logic [      N_CH-1:0]              qual;
  logic [      N_CH-1:0]              ch_en;
  logic [      N_CH-1:0]              ch_pol;
  logic [      N_CH-1:0]              ch_mode;
  logic [      N_CH-1:0][ OT_F_W-1:0] ch_filt;
  logic [      N_CH-1:0][BLANK_N-1:0] ch_mask;
  logic [   BLANK_N-1:0][ OT_F_W-1:0] blank_len;
  logic [   BLANK_N-1:0]              hold;
  logic                               ext_en;
  logic                               ext_mode;
  logic [      N_CH+1:0]              irq_en;
  logic                               clear;
  logic                               force_trip;
  logic                               cnt_clr;
  logic                               lat;
  logic                               cbc;
  logic [        N_CH:0]              live;
  logic                               clr_refused;
  logic [      N_CH+1:0]              cause;
  logic [OT_FIRST_W-1:0]              first;
  logic [  OT_CNT_W-1:0]              count;

  for (genvar c = 0; c < N_CH; c++) begin : g_ch
    ot_channel #(
        .BLANK_N(BLANK_N)
    ) u_channel (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_cmp  (i_cmp[c]),
        .i_en   (ch_en[c]),
        .i_pol  (ch_pol[c]),
        .i_filt (ch_filt[c]),
        .i_mask (ch_mask[c]),
        .i_hold (hold),
        .o_qual (qual[c])
    );
  end

  ot_blank #(
      .BLANK_N(BLANK_N)
  ) u_blank (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_blank(i_blank),
      .i_len  (blank_len),
      .o_hold (hold)
  );

  ot_latch #(
      .N_CH(N_CH)
  ) u_latch (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_qual       (qual),
      .i_mode       (ch_mode),
      .i_ext        (i_ext),
      .i_ext_en     (ext_en),
      .i_ext_mode   (ext_mode),
      .i_force      (force_trip),
      .i_clear      (clear),
      .i_cnt_clr    (cnt_clr),
      .i_cycle      (i_cycle),
      .i_irq_en     (irq_en),
      .o_trip       (o_trip),
      .o_lat        (lat),
      .o_cbc        (cbc),
      .o_live       (live),
      .o_clr_refused(clr_refused),
      .o_cause      (cause),
      .o_first      (first),
      .o_count      (count),
      .o_irq        (o_irq)
  );

  ot_regs #(
      .N_CH   (N_CH),
      .BLANK_N(BLANK_N)
  ) u_regs (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_wb_cyc     (i_wb_cyc),
      .i_wb_stb     (i_wb_stb),
      .i_wb_we      (i_wb_we),
      .i_wb_adr     (i_wb_adr),
      .i_wb_sel     (i_wb_sel),
      .i_wb_dat     (i_wb_dat),
      .o_wb_dat     (o_wb_dat),
      .o_wb_ack     (o_wb_ack),
      .o_wb_err     (o_wb_err),
      .i_trip       (o_trip),
      .i_lat        (lat),
      .i_cbc        (cbc),
      .i_live       (live),
      .i_clr_refused(clr_refused),
      .i_cause      (cause),
      .i_first      (first),
      .i_count      (count),
      .i_hold       (hold),
      .o_ch_en      (ch_en),
      .o_ch_pol     (ch_pol),
      .o_ch_mode    (ch_mode),
      .o_ch_filt    (ch_filt),
      .o_ch_mask    (ch_mask),
      .o_blank_len  (blank_len),
      .o_ext_en     (ext_en),
      .o_ext_mode   (ext_mode),
      .o_irq_en     (irq_en),
      .o_clear      (clear),
      .o_force      (force_trip),
      .o_cnt_clr    (cnt_clr)
  );

`ifndef SYNTHESIS
  // Any cause of this clock: a qualified channel outside blanking, i_ext
  // enabled, or a force.
  logic any_cause;
  assign any_cause = (qual != '0) || (i_ext && ext_en) || force_trip;

  // o_trip never rises without a cause.
  a_no_trip_without_cause :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_trip && !any_cause |=> !o_trip);
  // o_trip never falls while a cause holds (and rises in the clock after
  // every cause).
  a_no_fall_with_cause :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) any_cause |=> o_trip);
  // A clear while a cause holds changes nothing: the trip stays, and the
  // sticky causes and the first cause stay.
  a_refused_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) clear && any_cause |=> o_trip
      && ((cause & $past(
      cause
  )) == $past(
      cause
  )) && (($past(
      first
  ) == OT_FIRST_NONE) || $stable(
      first
  )));
  // One ACK or ERR per strobe, in the clock after the request.
  a_ack_err_excl :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_wb_ack && o_wb_err));
  a_one_resp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_wb_ack || o_wb_err) |=> !(o_wb_ack || o_wb_err));
  a_no_resp_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_wb_cyc && i_wb_stb) |-> !(o_wb_ack || o_wb_err));
  a_resp_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wb_cyc && i_wb_stb && !o_wb_ack && !o_wb_err
        |=> (o_wb_ack || o_wb_err || !(i_wb_cyc && i_wb_stb)));
  a_irq_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 1'b1 |=> (o_irq == |(cause & $past(
      irq_en
  ))));

  // Pin-to-o_trip latency (doc/ot_trip.rst, Pin-to-o_trip latency), checked
  // from the pins: an observer delays each pin by the synchronizer's two
  // clocks and counts the clocks it is active outside blanking with the
  // channel's configuration unchanged. F such clocks (one for F = 0) give
  // o_trip within 2 + F + 1 clocks of the first pin clock: in the clock after
  // the F-th counted clock for F = 0, and two clocks after it otherwise.
  logic [N_CH-1:0] pin_d1_r;
  logic [N_CH-1:0] pin_d2_r;
  logic [N_CH-1:0][OT_F_W:0] pin_run_r;
  logic [N_CH-1:0][OT_F_W:0] pin_run_now;
  logic [N_CH-1:0][OT_F_W+BLANK_N+1:0] pin_cfg_r;
  logic [N_CH-1:0] pin_qualifies;
  logic [N_CH-1:0] pin_qualifies_r;

  always_comb begin
    for (int c = 0; c < N_CH; c++) begin
      pin_run_now[c] = '0;
      if (ch_en[c] && (pin_d2_r[c] != ch_pol[c]) && ((hold & ch_mask[c]) == '0)
          && (pin_cfg_r[c] == {ch_en[c], ch_pol[c], ch_filt[c], ch_mask[c]})) begin
        pin_run_now[c] = (pin_run_r[c] == {1'b0, OT_F_MAX}) ? pin_run_r[c] : pin_run_r[c] + 1'b1;
      end
      pin_qualifies[c] = (pin_run_now[c] != '0) && (pin_run_now[c] >= {1'b0, ch_filt[c]});
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pin_d1_r        <= '0;
      pin_d2_r        <= '0;
      pin_run_r       <= '0;
      pin_qualifies_r <= '0;
    end else begin
      pin_d1_r        <= i_cmp;
      pin_d2_r        <= pin_d1_r;
      pin_run_r       <= pin_run_now;
      pin_qualifies_r <= pin_qualifies;
    end
    for (int c = 0; c < N_CH; c++) begin
      pin_cfg_r[c] <= {ch_en[c], ch_pol[c], ch_filt[c], ch_mask[c]};
    end
  end

  for (genvar c = 0; c < N_CH; c++) begin : g_latency
    a_pin_latency_f0 :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pin_qualifies[c] && (ch_filt[c] == '0) |=> o_trip);
    a_pin_latency :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pin_qualifies_r[c] && (ch_filt[c] != '0) && ($past(
        ch_filt[c]
    ) != '0) |=> o_trip);
  end
`endif

endmodule
