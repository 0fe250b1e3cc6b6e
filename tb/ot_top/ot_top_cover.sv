// Cover points of the ot_trip test plan (ot_trip specification, Test plan:
// cover points), bound into every ot_trip of the benches; each is a cover
// property whose count lands in the coverage data (make coverage counts the
// bins from there). Bins of channels and windows the set lacks are absent.
module ot_top_cover
/* verilator tracing_off */
#(
    parameter int unsigned N_CH    = 4,
    parameter int unsigned BLANK_N = 3
) (
    input logic                            i_clk,
    input logic                            i_rst_n,
    input logic [   N_CH-1:0]              i_cmp,
    input logic [BLANK_N-1:0]              i_blank,
    input logic                            i_cycle,
    input logic                            i_ext,
    input logic                            i_trip,
    input logic                            i_irq,
    input logic                            i_wb_cyc,
    input logic                            i_wb_stb,
    input logic                            i_wb_we,
    input logic [       11:2]              i_wb_adr,
    input logic [        3:0]              i_wb_sel,
    input logic                            i_wb_ack,
    input logic                            i_wb_err,
    input logic [   N_CH-1:0]              i_qual,
    input logic [   N_CH-1:0]              i_ch_en,
    input logic [   N_CH-1:0]              i_ch_pol,
    input logic [   N_CH-1:0]              i_ch_mode,
    input logic [   N_CH-1:0][        7:0] i_ch_filt,
    input logic [   N_CH-1:0][BLANK_N-1:0] i_ch_mask,
    input logic [BLANK_N-1:0][        7:0] i_blank_len,
    input logic [BLANK_N-1:0]              i_hold,
    input logic                            i_ext_en,
    input logic                            i_ext_mode,
    input logic [   N_CH+1:0]              i_irq_en,
    input logic                            i_clear,
    input logic                            i_force,
    input logic                            i_cnt_clr,
    input logic                            i_lat,
    input logic                            i_cbc,
    input logic [   N_CH+1:0]              i_cause,
    input logic [        3:0]              i_first,
    input logic [       15:0]              i_count
);
  localparam int unsigned EXT = N_CH;
  localparam int unsigned FRC = N_CH + 1;

  // The bins follow the specification's view of the pins: the comparator
  // pins are synchronized here once more (two flops, reset to 0), so that a
  // run of active clocks is the one the filter sees.
  logic [N_CH-1:0] meta_r;
  logic [N_CH-1:0] sync_r;
  logic [N_CH-1:0] act;
  logic [N_CH-1:0] act_r;
  logic [N_CH-1:0] held;
  logic [N_CH-1:0] held_r;
  logic [N_CH-1:0][8:0] run_r;
  logic [N_CH-1:0] short_f2;
  logic [N_CH-1:0] short_f255;
  logic [N_CH-1:0] after_window;
  logic [N_CH-1:0] unmasked_open;
  logic [N_CH-1:0] blanked_active;
  logic trip_r;
  logic cycle_r;
  logic clear_r;
  logic irq_r;
  logic lat_r;
  logic cbc_r;
  logic [N_CH+1:0] cause_r;
  logic [N_CH+1:0] irq_en_r;
  logic any_cause;
  logic cbc_cause;
  logic req_pending_r;
  logic req_we_r;
  logic [11:0] req_addr;
  logic unmapped;
  logic ro_reg;
  logic rwt_reg;
  logic trip_at_req_r;
  // Power-on state is random: reset bins count only after the first reset
  // has been released.
  logic reset_seen_r;
  initial reset_seen_r = 1'b0;
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      reset_seen_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      meta_r <= '0;
      sync_r <= '0;
      run_r  <= '0;
      act_r  <= '0;
      held_r <= '0;
    end else begin
      meta_r <= i_cmp;
      sync_r <= meta_r;
      act_r  <= act;
      held_r <= held;
      for (int c = 0; c < int'(N_CH); c++) begin
        if (act[c] && !held[c]) run_r[c] <= (run_r[c] == 9'd511) ? run_r[c] : run_r[c] + 9'd1;
        else run_r[c] <= '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    trip_r        <= i_trip;
    cycle_r       <= i_cycle;
    clear_r       <= i_clear;
    irq_r         <= i_irq;
    lat_r         <= i_lat;
    cbc_r         <= i_cbc;
    cause_r       <= i_cause;
    irq_en_r      <= i_irq_en;
    req_pending_r <= i_rst_n && i_wb_cyc && i_wb_stb && !i_wb_ack && !i_wb_err;
    req_we_r      <= i_wb_we;
    trip_at_req_r <= i_trip;
  end

  always_comb begin
    cbc_cause = i_ext && i_ext_en && i_ext_mode;
    for (int c = 0; c < int'(N_CH); c++) begin
      act[c] = i_ch_en[c] && (sync_r[c] ^ i_ch_pol[c]);
      held[c] = |(i_hold & i_ch_mask[c]);
      // A run of active clocks outside blanking ends one short of F.
      short_f2[c] = act_r[c] && !act[c] && !held[c] && (run_r[c] == 9'd1) && (i_ch_filt[c] == 8'd2);
      short_f255[c] = act_r[c] && !act[c] && !held[c] && (run_r[c] == 9'd254) &&
          (i_ch_filt[c] == 8'd255);
      // A pulse whose first sample reaches the filter in the first clock
      // without hold.
      after_window[c] = held_r[c] && !held[c] && act[c] && !act_r[c];
      unmasked_open[c] = (i_hold != '0) && !held[c] && act[c];
      blanked_active[c] = held[c] && act[c];
      if (i_qual[c] && i_ch_mode[c]) cbc_cause = 1'b1;
    end
    any_cause = (i_qual != '0) || (i_ext && i_ext_en) || i_force;
    // The request of the response clock, as the master holds it.
    req_addr = {i_wb_adr, 2'b00};
    ro_reg = (req_addr == 12'h000) || (req_addr >= 12'h010 && req_addr <= 12'h020);
    rwt_reg = (req_addr == 12'h004) || (req_addr >= 12'h040 && req_addr < 12'h040 + 12'(4 * N_CH))
        || (req_addr >= 12'h080 && req_addr < 12'h080 + 12'(4 * BLANK_N));
    unmapped = !(req_addr <= 12'h020) && !rwt_reg;
  end


  // Filter: a trip on each channel at F = 0, 1, 2 and 255 (o_trip rises
  // with the channel qualified), and pulses one clock short of F.
  c_trip_ch0_f0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) !i_trip && i_qual[0] && (i_ch_filt[0] == 8'd0));
  c_trip_ch0_f1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) !i_trip && i_qual[0] && (i_ch_filt[0] == 8'd1));
  c_trip_ch0_f2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) !i_trip && i_qual[0] && (i_ch_filt[0] == 8'd2));
  c_trip_ch0_f255 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) !i_trip && i_qual[0] && (i_ch_filt[0] == 8'd255));
  if (N_CH > 1) begin : g_filter_ch1
    c_trip_ch1_f0 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) !i_trip && i_qual[1] && (i_ch_filt[1] == 8'd0));
    c_trip_ch1_f1 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) !i_trip && i_qual[1] && (i_ch_filt[1] == 8'd1));
    c_trip_ch1_f2 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) !i_trip && i_qual[1] && (i_ch_filt[1] == 8'd2));
    c_trip_ch1_f255 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) !i_trip && i_qual[1] && (i_ch_filt[1] == 8'd255));
  end
  if (N_CH > 2) begin : g_filter_ch2
    c_trip_ch2_f0 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) !i_trip && i_qual[2] && (i_ch_filt[2] == 8'd0));
    c_trip_ch2_f1 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) !i_trip && i_qual[2] && (i_ch_filt[2] == 8'd1));
    c_trip_ch2_f2 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) !i_trip && i_qual[2] && (i_ch_filt[2] == 8'd2));
    c_trip_ch2_f255 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) !i_trip && i_qual[2] && (i_ch_filt[2] == 8'd255));
  end
  if (N_CH > 3) begin : g_filter_ch3
    c_trip_ch3_f0 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) !i_trip && i_qual[3] && (i_ch_filt[3] == 8'd0));
    c_trip_ch3_f1 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) !i_trip && i_qual[3] && (i_ch_filt[3] == 8'd1));
    c_trip_ch3_f2 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) !i_trip && i_qual[3] && (i_ch_filt[3] == 8'd2));
    c_trip_ch3_f255 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) !i_trip && i_qual[3] && (i_ch_filt[3] == 8'd255));
  end
  if (N_CH > 4) begin : g_filter_ch4
    c_trip_ch4_f0 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) !i_trip && i_qual[4] && (i_ch_filt[4] == 8'd0));
    c_trip_ch4_f1 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) !i_trip && i_qual[4] && (i_ch_filt[4] == 8'd1));
    c_trip_ch4_f2 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) !i_trip && i_qual[4] && (i_ch_filt[4] == 8'd2));
    c_trip_ch4_f255 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) !i_trip && i_qual[4] && (i_ch_filt[4] == 8'd255));
  end
  if (N_CH > 5) begin : g_filter_ch5
    c_trip_ch5_f0 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) !i_trip && i_qual[5] && (i_ch_filt[5] == 8'd0));
    c_trip_ch5_f1 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) !i_trip && i_qual[5] && (i_ch_filt[5] == 8'd1));
    c_trip_ch5_f2 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) !i_trip && i_qual[5] && (i_ch_filt[5] == 8'd2));
    c_trip_ch5_f255 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) !i_trip && i_qual[5] && (i_ch_filt[5] == 8'd255));
  end
  if (N_CH > 6) begin : g_filter_ch6
    c_trip_ch6_f0 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) !i_trip && i_qual[6] && (i_ch_filt[6] == 8'd0));
    c_trip_ch6_f1 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) !i_trip && i_qual[6] && (i_ch_filt[6] == 8'd1));
    c_trip_ch6_f2 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) !i_trip && i_qual[6] && (i_ch_filt[6] == 8'd2));
    c_trip_ch6_f255 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) !i_trip && i_qual[6] && (i_ch_filt[6] == 8'd255));
  end
  if (N_CH > 7) begin : g_filter_ch7
    c_trip_ch7_f0 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) !i_trip && i_qual[7] && (i_ch_filt[7] == 8'd0));
    c_trip_ch7_f1 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) !i_trip && i_qual[7] && (i_ch_filt[7] == 8'd1));
    c_trip_ch7_f2 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) !i_trip && i_qual[7] && (i_ch_filt[7] == 8'd2));
    c_trip_ch7_f255 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) !i_trip && i_qual[7] && (i_ch_filt[7] == 8'd255));
  end
  c_short_f2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) short_f2 != '0);
  c_short_f255 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) short_f255 != '0);

  // Blanking.
  c_open_w0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_blank[0] && (i_blank_len[0] != 8'd0));
  if (BLANK_N > 1) begin : g_window1
    c_open_w1 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) i_blank[1] && (i_blank_len[1] != 8'd0));
  end
  if (BLANK_N > 2) begin : g_window2
    c_open_w2 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) i_blank[2] && (i_blank_len[2] != 8'd0));
  end
  if (BLANK_N > 3) begin : g_window3
    c_open_w3 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) i_blank[3] && (i_blank_len[3] != 8'd0));
  end
  if (BLANK_N > 4) begin : g_window4
    c_open_w4 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) i_blank[4] && (i_blank_len[4] != 8'd0));
  end
  if (BLANK_N > 5) begin : g_window5
    c_open_w5 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) i_blank[5] && (i_blank_len[5] != 8'd0));
  end
  if (BLANK_N > 6) begin : g_window6
    c_open_w6 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) i_blank[6] && (i_blank_len[6] != 8'd0));
  end
  if (BLANK_N > 7) begin : g_window7
    c_open_w7 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) i_blank[7] && (i_blank_len[7] != 8'd0));
  end
  c_window_restart :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (i_blank & i_hold) != '0);
  c_pulse_blanked :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) blanked_active != '0);
  c_pulse_after_window :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) after_window != '0);
  c_unmasked_open :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) unmasked_open != '0);

  // Modes.
  c_trip_latched :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_lat && !lat_r);
  c_trip_cbc :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cbc && !cbc_r);
  c_cbc_end_cycle :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cbc_r && !i_cbc && !i_trip && cycle_r && !clear_r);
  c_cycle_cause_holds :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cbc && i_cycle && cbc_cause);
  c_ext_latched :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_ext && i_ext_en && !i_ext_mode);
  c_ext_cbc :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_ext && i_ext_en && i_ext_mode);
  c_force :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_force);

  // Clear.
  c_clear_accepted :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_clear && !any_cause && i_trip);
  c_clear_refused_ch :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_clear && (i_qual != '0));
  c_clear_refused_ext :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_clear && i_ext && i_ext_en);
  c_clear_refused_force :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_clear && i_force);
  c_clear_accepted_cbc :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_clear && !any_cause && i_cbc);

  // Status: sticky causes, first-cause codes, the count, o_irq per cause.
  c_cause_ch0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cause[0]);
  c_first_ch0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_first == 4'd1);
  c_irq_rise_ch0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_irq && !irq_r && i_cause[0] && i_irq_en[0]);
  c_irq_fall_ch0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) !i_irq && irq_r && cause_r[0] && irq_en_r[0]);
  if (N_CH > 1) begin : g_status_ch1
    c_cause_ch1 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cause[1]);
    c_first_ch1 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) i_first == 4'd2);
    c_irq_rise_ch1 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) i_irq && !irq_r && i_cause[1] && i_irq_en[1]);
    c_irq_fall_ch1 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) !i_irq && irq_r && cause_r[1] && irq_en_r[1]);
  end
  if (N_CH > 2) begin : g_status_ch2
    c_cause_ch2 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cause[2]);
    c_first_ch2 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) i_first == 4'd3);
    c_irq_rise_ch2 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) i_irq && !irq_r && i_cause[2] && i_irq_en[2]);
    c_irq_fall_ch2 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) !i_irq && irq_r && cause_r[2] && irq_en_r[2]);
  end
  if (N_CH > 3) begin : g_status_ch3
    c_cause_ch3 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cause[3]);
    c_first_ch3 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) i_first == 4'd4);
    c_irq_rise_ch3 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) i_irq && !irq_r && i_cause[3] && i_irq_en[3]);
    c_irq_fall_ch3 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) !i_irq && irq_r && cause_r[3] && irq_en_r[3]);
  end
  if (N_CH > 4) begin : g_status_ch4
    c_cause_ch4 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cause[4]);
    c_first_ch4 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) i_first == 4'd5);
    c_irq_rise_ch4 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) i_irq && !irq_r && i_cause[4] && i_irq_en[4]);
    c_irq_fall_ch4 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) !i_irq && irq_r && cause_r[4] && irq_en_r[4]);
  end
  if (N_CH > 5) begin : g_status_ch5
    c_cause_ch5 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cause[5]);
    c_first_ch5 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) i_first == 4'd6);
    c_irq_rise_ch5 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) i_irq && !irq_r && i_cause[5] && i_irq_en[5]);
    c_irq_fall_ch5 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) !i_irq && irq_r && cause_r[5] && irq_en_r[5]);
  end
  if (N_CH > 6) begin : g_status_ch6
    c_cause_ch6 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cause[6]);
    c_first_ch6 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) i_first == 4'd7);
    c_irq_rise_ch6 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) i_irq && !irq_r && i_cause[6] && i_irq_en[6]);
    c_irq_fall_ch6 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) !i_irq && irq_r && cause_r[6] && irq_en_r[6]);
  end
  if (N_CH > 7) begin : g_status_ch7
    c_cause_ch7 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cause[7]);
    c_first_ch7 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) i_first == 4'd8);
    c_irq_rise_ch7 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) i_irq && !irq_r && i_cause[7] && i_irq_en[7]);
    c_irq_fall_ch7 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) !i_irq && irq_r && cause_r[7] && irq_en_r[7]);
  end
  c_cause_ext :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cause[EXT]);
  c_first_ext :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_first == 4'd9);
  c_irq_rise_ext :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_irq && !irq_r && i_cause[EXT] && i_irq_en[EXT]);
  c_irq_fall_ext :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) !i_irq && irq_r && cause_r[EXT] && irq_en_r[EXT]);
  c_cause_force :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cause[FRC]);
  c_first_force :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_first == 4'd10);
  c_irq_rise_force :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_irq && !irq_r && i_cause[FRC] && i_irq_en[FRC]);
  c_irq_fall_force :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) !i_irq && irq_r && cause_r[FRC] && irq_en_r[FRC]);
  c_count_saturated :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_count == 16'hFFFF);
  c_count_clear_rise :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cnt_clr && !i_trip && any_cause);

  // Bus: ERR kinds (in the response clock, the master holding its request)
  // and a partial-lane write.
  c_err_unmapped :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_wb_err && req_pending_r && unmapped);
  c_err_ro_write :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_wb_err && req_pending_r && i_wb_we && ro_reg);
  c_err_ctrl_tripped :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_wb_err && req_pending_r && i_wb_we && (req_addr == 12'h004));
  c_err_ch_cfg_tripped :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_wb_err && req_pending_r && i_wb_we && (req_addr >= 12'h040) && (req_addr < 12'h060));
  c_err_blank_len_tripped :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_wb_err && req_pending_r && i_wb_we && (req_addr >= 12'h080) && (req_addr < 12'h0A0) && rwt_reg);
  c_partial_write :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_wb_ack && req_pending_r && i_wb_we && (i_wb_sel != 4'hF) && (i_wb_sel != 4'h0));

  // Reset in operation.
  c_reset_tripped :
  cover property (@(posedge i_clk) reset_seen_r && !i_rst_n && i_trip);
  c_reset_window_open :
  cover property (@(posedge i_clk) reset_seen_r && !i_rst_n && (i_hold != '0));

endmodule

bind ot_trip ot_top_cover #(
    .N_CH   (N_CH),
    .BLANK_N(BLANK_N)
) u_ot_cover (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_cmp      (i_cmp),
    .i_blank    (i_blank),
    .i_cycle    (i_cycle),
    .i_ext      (i_ext),
    .i_trip     (o_trip),
    .i_irq      (o_irq),
    .i_wb_cyc   (i_wb_cyc),
    .i_wb_stb   (i_wb_stb),
    .i_wb_we    (i_wb_we),
    .i_wb_adr   (i_wb_adr),
    .i_wb_sel   (i_wb_sel),
    .i_wb_ack   (o_wb_ack),
    .i_wb_err   (o_wb_err),
    .i_qual     (qual),
    .i_ch_en    (ch_en),
    .i_ch_pol   (ch_pol),
    .i_ch_mode  (ch_mode),
    .i_ch_filt  (ch_filt),
    .i_ch_mask  (ch_mask),
    .i_blank_len(blank_len),
    .i_hold     (hold),
    .i_ext_en   (ext_en),
    .i_ext_mode (ext_mode),
    .i_irq_en   (irq_en),
    .i_clear    (clear),
    .i_force    (force_trip),
    .i_cnt_clr  (cnt_clr),
    .i_lat      (lat),
    .i_cbc      (cbc),
    .i_cause    (cause),
    .i_first    (first),
    .i_count    (count)
);
