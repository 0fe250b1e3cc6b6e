// Cover points of the as_adc_seq test plan (specification, Test plan: cover
// points), bound into every as_adc_seq of the benches; each is a cover
// property whose count lands in the coverage data.
module as_top_cover
/* verilator tracing_off */
#(
    parameter int unsigned SEQ_N = 8,
    parameter int unsigned CS_N  = 4
) (
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_trig_zero,
    input logic                   i_trig_peak,
    input logic [ CS_N-1:0]       i_spi_cs_n,
    input logic                   i_spi_sclk,
    input logic                   i_limit,
    input logic                   i_irq,
    // Configuration and unit signals of the top, as the specification names
    // the unit ports.
    input logic [      7:0]       i_div,
    input logic [      5:0]       i_frame_bits,
    input logic                   i_cpol,
    input logic                   i_cpha,
    input logic [      7:0]       i_setup,
    input logic [      7:0]       i_hold,
    input logic [      7:0]       i_quiet,
    input logic [      1:0]       i_trig_sel,
    input logic [      7:0]       i_prescale,
    input logic                   i_sw_start,
    input logic [     15:0]       i_delay,
    input logic [      3:0]       i_len_m1,
    input logic                   i_pipe,
    input logic [      4:0]       i_shift,
    input logic [      3:0]       i_width_m1,
    input logic                   i_busy,
    input logic                   i_accept,
    input logic                   i_overrun,
    input logic                   i_seq_end,
    input logic                   i_start,
    input logic [      1:0]       i_start_cs,
    input logic                   i_rx_valid,
    input logic [     31:0]       i_rx_data,
    input logic                   i_res_valid,
    input logic [      3:0]       i_res_entry,
    input logic [SEQ_N-1:0][31:0] i_win,
    input logic [SEQ_N-1:0]       i_limit_clr,
    input logic [SEQ_N-1:0]       i_limit_flags,
    input logic                   i_req_valid,
    input logic                   i_req_we,
    input logic [     11:2]       i_req_adr,
    input logic [      3:0]       i_req_sel,
    input logic [     31:0]       i_req_dat,
    input logic                   i_req_err
);

  // Power-on state is random: bins count only after the first reset.
  logic reset_seen_r;
  initial reset_seen_r = 1'b0;
  always @(posedge i_clk) if (!i_rst_n) reset_seen_r <= 1'b1;

  // ---------------------------------------------------------------- derived
  logic        [     11:0] badr;
  logic                    cs_low;
  logic                    mid_div;
  // Frames started in this sequence, and SCLK edges of this frame.
  int unsigned             frames_r;
  int unsigned             edges_r;
  logic                    sclk_prev_r;
  logic        [     15:0] ovr_count_r;
  logic        [      2:0] irq_en_r;
  logic        [     15:0] selected;
  logic        [     15:0] win_lo;
  logic        [     15:0] win_hi;
  logic                    limit_prev_r;
  logic                    flags_hit;
  logic        [SEQ_N-1:0] clr_prev_r;
  logic        [SEQ_N-1:0] flags_prev_r;
  assign badr    = {i_req_adr, 2'b00};
  assign cs_low  = (i_spi_cs_n != '1);
  assign mid_div = (i_div != 8'd0) && (i_div != 8'd255);
  always @(posedge i_clk) begin
    sclk_prev_r  <= i_spi_sclk;
    limit_prev_r <= i_limit;
    clr_prev_r   <= i_limit_clr;
    flags_prev_r <= i_limit_flags;
    if (!i_rst_n || i_accept) frames_r <= 0;
    else if (i_start) frames_r <= frames_r + 1;
    if (!i_rst_n || !cs_low) edges_r <= 0;
    else if (i_spi_sclk != sclk_prev_r) edges_r <= edges_r + 1;
    // OVR_COUNT and IRQ_EN as the bus writes them.
    if (!i_rst_n) ovr_count_r <= '0;
    else if (i_req_valid && i_req_we && !i_req_err && badr == 12'h00C && i_req_sel[0] &&
             i_req_dat[1])
      ovr_count_r <= i_overrun ? 16'd1 : 16'd0;
    else if (i_overrun && ovr_count_r != 16'hFFFF) ovr_count_r <= ovr_count_r + 1'b1;
    if (!i_rst_n) irq_en_r <= '0;
    else if (i_req_valid && i_req_we && !i_req_err && badr == 12'h010 && i_req_sel[0])
      irq_en_r <= i_req_dat[2:0];
  end
  // The window compare on the pins of the result path's first stage.
  logic [31:0] win_word;
  assign selected = 16'((i_rx_data >> i_shift) & ((32'h1 << (i_width_m1 + 1)) - 1));
  assign win_word = u_dut_win_of(i_res_entry);
  assign win_lo = win_word[15:0];
  assign win_hi = win_word[31:16];
  assign flags_hit = ((i_limit_flags & clr_prev_r) != '0);

  // The entry's window on the top's window bus.
  function automatic logic [31:0] u_dut_win_of(input logic [3:0] entry);
    logic [31:0] w = '0;
    for (int k = 0; k < int'(SEQ_N); k++) if (int'(entry) == k) w = i_win[k];
    return w;
  endfunction

  // ---------------------------------------------------------------- bins
  default clocking cb @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n || !reset_seen_r);

  // SPI mode by DIV, at a frame start.
  c_mode0_div0 :
  cover property (i_start && !i_cpol && !i_cpha && i_div == 8'd0);
  c_mode0_divmid :
  cover property (i_start && !i_cpol && !i_cpha && mid_div);
  c_mode0_div255 :
  cover property (i_start && !i_cpol && !i_cpha && i_div == 8'd255);
  c_mode1_div0 :
  cover property (i_start && !i_cpol && i_cpha && i_div == 8'd0);
  c_mode1_divmid :
  cover property (i_start && !i_cpol && i_cpha && mid_div);
  c_mode1_div255 :
  cover property (i_start && !i_cpol && i_cpha && i_div == 8'd255);
  c_mode2_div0 :
  cover property (i_start && i_cpol && !i_cpha && i_div == 8'd0);
  c_mode2_divmid :
  cover property (i_start && i_cpol && !i_cpha && mid_div);
  c_mode2_div255 :
  cover property (i_start && i_cpol && !i_cpha && i_div == 8'd255);
  c_mode3_div0 :
  cover property (i_start && i_cpol && i_cpha && i_div == 8'd0);
  c_mode3_divmid :
  cover property (i_start && i_cpol && i_cpha && mid_div);
  c_mode3_div255 :
  cover property (i_start && i_cpol && i_cpha && i_div == 8'd255);

  // Frame lengths and CS times.
  c_bits8 :
  cover property (i_start && i_frame_bits == 6'd8);
  c_bits16 :
  cover property (i_start && i_frame_bits == 6'd16);
  c_bits24 :
  cover property (i_start && i_frame_bits == 6'd24);
  c_bits32 :
  cover property (i_start && i_frame_bits == 6'd32);
  c_setup0 :
  cover property (i_start && i_setup == 8'd0);
  c_setup255 :
  cover property (i_start && i_setup == 8'd255);
  c_hold0 :
  cover property (i_start && i_hold == 8'd0);
  c_hold255 :
  cover property (i_start && i_hold == 8'd255);
  c_quiet0 :
  cover property (i_start && i_quiet == 8'd0);
  c_quiet255 :
  cover property (i_start && i_quiet == 8'd255);

  // Triggers.
  c_trig_zero :
  cover property (i_accept && $past(i_trig_zero) && i_trig_sel == 2'b01);
  c_trig_peak :
  cover property (i_accept && $past(i_trig_peak) && i_trig_sel == 2'b10);
  c_trig_both_sel :
  cover property (i_accept && i_trig_sel == 2'b11);
  c_trig_software :
  cover property (i_sw_start ##1 i_accept);
  c_prescale0 :
  cover property (i_accept && i_prescale == 8'd0 && i_trig_sel != 2'b00);
  c_prescale_gt0 :
  cover property (i_accept && i_prescale != 8'd0 && i_trig_sel != 2'b00);
  c_zero_peak_one_clock :
  cover property (i_trig_zero && i_trig_peak && i_trig_sel == 2'b11);
  c_sw_hw_one_clock :
  cover property (i_sw_start && i_trig_zero && i_trig_sel[0]);

  // Sequences.
  c_len1 :
  cover property (i_seq_end && i_len_m1 == 4'd0);
  c_len_max :
  cover property (i_seq_end && i_len_m1 == 4'(SEQ_N - 1));
  c_plain :
  cover property (i_seq_end && !i_pipe);
  c_pipelined :
  cover property (i_seq_end && i_pipe);
  c_delay0 :
  cover property (i_accept && i_delay == 16'd0);
  c_delay_gt255 :
  cover property (i_accept && i_delay > 16'd255);
  c_cs0 :
  cover property (i_start && i_start_cs == 2'd0);
  c_cs1 :
  cover property (i_start && i_start_cs == 2'd1);
  c_cs2 :
  cover property (i_start && i_start_cs == 2'd2);
  c_cs3 :
  cover property (i_start && i_start_cs == 2'd3);
  c_back_to_back :
  cover property (i_seq_end ##1 i_accept);

  // Overruns.
  c_ovr_in_delay :
  cover property (i_overrun && i_busy && frames_r == 0);
  c_ovr_in_run :
  cover property (i_overrun && frames_r != 0 && !i_seq_end);
  c_ovr_in_end_clock :
  cover property (i_overrun && i_seq_end);
  c_ovr_saturated :
  cover property (i_overrun && ovr_count_r == 16'hFFFF);

  // Results.
  c_field_beyond_frame :
  cover property (i_res_valid && (32'(i_shift) + 32'(i_width_m1) + 1 > 32'(i_frame_bits)));
  c_width1 :
  cover property (i_res_valid && i_width_m1 == 4'd0);
  c_width16 :
  cover property (i_res_valid && i_width_m1 == 4'd15);

  // Windows.
  c_win_below :
  cover property (i_res_valid && win_lo <= win_hi && selected < win_lo);
  c_win_inside :
  cover property (i_res_valid && selected >= win_lo && selected <= win_hi);
  c_win_above :
  cover property (i_res_valid && win_lo <= win_hi && selected > win_hi);
  c_win_lo_above_hi :
  cover property (i_res_valid && win_lo > win_hi);
  c_clear_with_new_result :
  cover property ((i_limit_clr != '0) ##1 flags_hit);
  c_limit_rise :
  cover property (i_limit && !limit_prev_r);
  c_limit_fall :
  cover property (!i_limit && limit_prev_r);

  // Register ERR causes and lanes.
  logic unmapped;
  logic read_only;
  logic locked_reg;
  assign unmapped = (badr > 12'h030 && badr < 12'h100) ||
      (badr >= 12'h100 && badr < 12'h200 && (badr[3:2] == 2'd3 || 32'(badr[11:4] - 8'h10) >= SEQ_N)) ||
      (badr >= 12'h200 && 32'(badr[11:2] - 10'h080) >= SEQ_N);
  assign read_only = (badr == 12'h000) || (badr == 12'h028) || (badr == 12'h02C) ||
      (badr >= 12'h200 && !unmapped);
  assign locked_reg = (badr >= 12'h014 && badr <= 12'h024) ||
      (badr >= 12'h100 && badr < 12'h200 && badr[3] == 1'b0 && !unmapped);
  c_err_unmapped :
  cover property (i_req_valid && i_req_err && unmapped);
  c_err_read_only :
  cover property (i_req_valid && i_req_we && i_req_err && read_only);
  c_err_value :
  cover property (i_req_valid && i_req_we && i_req_err && locked_reg && !i_busy && !i_accept);
  c_err_locked :
  cover property (i_req_valid && i_req_we && i_req_err && locked_reg && i_busy);
  c_err_locked_accept :
  cover property (i_req_valid && i_req_we && i_req_err && locked_reg && i_accept);
  c_partial_lanes :
  cover property (i_req_valid && i_req_we && !i_req_err && i_req_sel != 4'hF && i_req_sel != 4'h0);

  // Interrupts.
  c_irq_done :
  cover property (i_seq_end && irq_en_r[0] ##2 i_irq);
  c_irq_ovr :
  cover property (i_overrun && irq_en_r[1] ##2 i_irq);
  c_irq_limit :
  cover property (i_limit && !limit_prev_r && irq_en_r[2] ##1 i_irq);
  c_irq_masked :
  cover property (i_seq_end && irq_en_r == 3'b000 ##2 !i_irq);

  // Reset in operation, by where the sequence was: in the reset clock itself,
  // so these bins are not disabled by the reset (the state is the clock's own).
  c_reset_in_delay :
  cover property (disable iff (!reset_seen_r) !i_rst_n && i_busy && frames_r == 0);
  c_reset_in_shift :
  cover property (disable iff (!reset_seen_r)
    !i_rst_n && cs_low && edges_r > 0 && edges_r < 2 * int'(i_frame_bits));
  c_reset_in_hold :
  cover property (disable iff (!reset_seen_r)
    !i_rst_n && cs_low && edges_r == 2 * int'(i_frame_bits));
  c_reset_in_quiet :
  cover property (disable iff (!reset_seen_r) !i_rst_n && i_busy && !cs_low && frames_r != 0);

endmodule

bind as_adc_seq as_top_cover #(
    .SEQ_N(SEQ_N),
    .CS_N (CS_N)
) u_as_cover (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_trig_zero  (i_trig_zero),
    .i_trig_peak  (i_trig_peak),
    .i_spi_cs_n   (o_spi_cs_n),
    .i_spi_sclk   (o_spi_sclk),
    .i_limit      (o_limit),
    .i_irq        (o_irq),
    .i_div        (div),
    .i_frame_bits (frame_bits),
    .i_cpol       (cpol),
    .i_cpha       (cpha),
    .i_setup      (setup),
    .i_hold       (hold),
    .i_quiet      (quiet),
    .i_trig_sel   (trig_sel),
    .i_prescale   (prescale),
    .i_sw_start   (sw_start),
    .i_delay      (delay),
    .i_len_m1     (len_m1),
    .i_pipe       (pipe),
    .i_shift      (shift),
    .i_width_m1   (width_m1),
    .i_busy       (seq_busy),
    .i_accept     (seq_accept),
    .i_overrun    (seq_overrun),
    .i_seq_end    (seq_end),
    .i_start      (frame_start),
    .i_start_cs   (frame_cs),
    .i_rx_valid   (rx_valid),
    .i_rx_data    (rx_data),
    .i_res_valid  (res_valid),
    .i_res_entry  (res_entry),
    .i_win        (win),
    .i_limit_clr  (limit_clr),
    .i_limit_flags(limit_flags),
    .i_req_valid  (req_valid),
    .i_req_we     (req_we),
    .i_req_adr    (req_adr),
    .i_req_sel    (req_sel),
    .i_req_dat    (req_dat),
    .i_req_err    (req_err)
);
