// Formal wrapper of ot_trip (ot_trip specification, Verification): the five
// block properties at the ports and the block's status, with the pins, the
// windows and the bus free, against the wrapper's own model of the channels,
// windows, trip flags and bus requests; plus the invariants that tie that
// model to the design's state. CHECK: 1 latency, 2 no rise without a cause,
// 3 no fall while a cause holds, 4 a refused clear, 5 one ACK or ERR per
// strobe (0: the invariants and the cover points only).
module fv_ot_trip #(
    parameter int unsigned N_CH    = 4,
    parameter int unsigned BLANK_N = 3,
    parameter int unsigned CHECK   = 1
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic [   N_CH-1:0] i_cmp,
    input logic [BLANK_N-1:0] i_blank,
    input logic               i_cycle,
    input logic               i_ext,
    input logic               i_wb_cyc,
    input logic               i_wb_stb,
    input logic               i_wb_we,
    input logic [       11:2] i_wb_adr,
    input logic [        3:0] i_wb_sel,
    input logic [       31:0] i_wb_dat
);
  localparam int unsigned LEN_MAX = 255;
  localparam int unsigned CNT_MAX = 65535;
  // CMD register (word address of byte offset 0x00C) and its bits.
  localparam logic [11:2] CMD_WORD = 10'h003;
  localparam int unsigned CMD_CLEAR = 0;
  localparam int unsigned CMD_FORCE = 1;
  localparam int unsigned CMD_CNT_CLR = 2;

  logic        trip;
  logic        irq;
  logic [31:0] wb_dat;
  logic        wb_ack;
  logic        wb_err;

  ot_trip #(
      .N_CH   (N_CH),
      .BLANK_N(BLANK_N)
  ) u_dut (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_cmp   (i_cmp),
      .i_blank (i_blank),
      .i_cycle (i_cycle),
      .i_ext   (i_ext),
      .o_trip  (trip),
      .o_irq   (irq),
      .i_wb_cyc(i_wb_cyc),
      .i_wb_stb(i_wb_stb),
      .i_wb_we (i_wb_we),
      .i_wb_adr(i_wb_adr),
      .i_wb_sel(i_wb_sel),
      .i_wb_dat(i_wb_dat),
      .o_wb_dat(wb_dat),
      .o_wb_ack(wb_ack),
      .o_wb_err(wb_err)
  );

  // Formal-only initial values: every trace starts with a reset clock.
  logic first_clk_r = 1'b1;
  // The clock before was out of reset (the state of this clock follows the
  // specification's rules from the inputs of that clock).
  logic prev_ok_r = 1'b0;
  always_ff @(posedge i_clk) begin
    first_clk_r <= 1'b0;
    prev_ok_r   <= i_rst_n;
  end
  always_comb begin
    if (first_clk_r) assume (!i_rst_n);
  end

  // ------------------------------------------------------------ configuration
  // The configuration registers as the block holds them (the register file
  // is checked by the benches; the properties hold for any configuration).
  logic [   N_CH-1:0]              ch_en;
  logic [   N_CH-1:0]              ch_pol;
  logic [   N_CH-1:0]              ch_mode;
  logic [   N_CH-1:0][        7:0] ch_filt;
  logic [   N_CH-1:0][BLANK_N-1:0] ch_mask;
  logic [BLANK_N-1:0][        7:0] blank_len;
  logic                            ext_en;
  logic                            ext_mode;
  assign ch_en     = u_dut.ch_en;
  assign ch_pol    = u_dut.ch_pol;
  assign ch_mode   = u_dut.ch_mode;
  assign ch_filt   = u_dut.ch_filt;
  assign ch_mask   = u_dut.ch_mask;
  assign blank_len = u_dut.blank_len;
  assign ext_en    = u_dut.ext_en;
  assign ext_mode  = u_dut.ext_mode;

  // ------------------------------------------------------------ the model
  // Bus requests (the front end's: one answer in the clock after a request,
  // the answer clock never a request) and the CMD pulses.
  logic strobe;
  logic req;
  logic resp_pending_r;
  logic cmd_wr;
  logic clear;
  logic force_cmd;
  logic cnt_clr;
  assign strobe    = i_wb_cyc && i_wb_stb;
  assign req       = strobe && !resp_pending_r;
  assign cmd_wr    = req && i_wb_we && (i_wb_adr == CMD_WORD) && i_wb_sel[0];
  assign clear     = cmd_wr && i_wb_dat[CMD_CLEAR];
  assign force_cmd = cmd_wr && i_wb_dat[CMD_FORCE];
  assign cnt_clr   = cmd_wr && i_wb_dat[CMD_CNT_CLR];
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) resp_pending_r <= 1'b0;
    else resp_pending_r <= req;
  end

  // Windows: remaining clocks and hold.
  logic [BLANK_N-1:0][7:0] rem_r;
  logic [BLANK_N-1:0][7:0] rem_dec;
  logic [BLANK_N-1:0]      hold_r;
  always_comb begin
    for (int w = 0; w < int'(BLANK_N); w++)
    rem_dec[w] = (rem_r[w] == 8'd0) ? 8'd0 : rem_r[w] - 8'd1;
  end
  always_ff @(posedge i_clk) begin
    for (int w = 0; w < int'(BLANK_N); w++) begin
      if (!i_rst_n) begin
        rem_r[w]  <= 8'd0;
        hold_r[w] <= 1'b0;
      end else begin
        rem_r[w]  <= (i_blank[w] && (blank_len[w] > rem_dec[w])) ? blank_len[w] : rem_dec[w];
        hold_r[w] <= (rem_r[w] != 8'd0);
      end
    end
  end

  // Channels: synchronizer, filter, Q.
  logic [N_CH-1:0]      meta_r;
  logic [N_CH-1:0]      sync_r;
  logic [N_CH-1:0][7:0] run_r;
  logic [N_CH-1:0]      qual_r;
  logic [N_CH-1:0]      go;
  logic [N_CH-1:0]      q_ch;
  always_comb begin
    for (int c = 0; c < int'(N_CH); c++) begin
      go[c]   = ch_en[c] && (sync_r[c] ^ ch_pol[c]) && !(|(hold_r & ch_mask[c]));
      q_ch[c] = (ch_filt[c] == 8'd0) ? go[c] : qual_r[c];
    end
  end
  always_ff @(posedge i_clk) begin
    for (int c = 0; c < int'(N_CH); c++) begin
      if (!i_rst_n) begin
        meta_r[c] <= 1'b0;
        sync_r[c] <= 1'b0;
        run_r[c]  <= 8'd0;
        qual_r[c] <= 1'b0;
      end else begin
        meta_r[c] <= i_cmp[c];
        sync_r[c] <= meta_r[c];
        run_r[c]  <= go[c] ? ((run_r[c] == 8'(LEN_MAX)) ? run_r[c] : run_r[c] + 8'd1) : 8'd0;
        qual_r[c] <= go[c] && ({1'b0, run_r[c]} + 9'd1 >= {1'b0, ch_filt[c]});
      end
    end
  end

  // Causes and the trip flags.
  logic any_cause;
  logic lat_cause;
  logic cbc_cause;
  logic ext_cause;
  logic lat_r;
  logic cbc_r;
  logic clr_ok;
  always_comb begin
    ext_cause = i_ext && ext_en;
    lat_cause = force_cmd || (ext_cause && !ext_mode);
    cbc_cause = ext_cause && ext_mode;
    for (int c = 0; c < int'(N_CH); c++) begin
      if (q_ch[c] && !ch_mode[c]) lat_cause = 1'b1;
      if (q_ch[c] && ch_mode[c]) cbc_cause = 1'b1;
    end
    any_cause = lat_cause || cbc_cause;
    clr_ok    = clear && !any_cause;
  end
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lat_r <= 1'b0;
      cbc_r <= 1'b0;
    end else begin
      lat_r <= lat_cause || (lat_r && !clr_ok);
      cbc_r <= cbc_cause || (cbc_r && !i_cycle && !clr_ok);
    end
  end

  // ------------------------------------------------------------ invariants
  // The model's state is the design's.
  logic [N_CH-1:0]      dut_meta;
  logic [N_CH-1:0]      dut_sync;
  logic [N_CH-1:0][7:0] dut_run;
  logic [N_CH-1:0]      dut_qual_r;
  for (genvar c = 0; c < N_CH; c++) begin : g_tap
    assign dut_meta[c]   = u_dut.g_ch[c].u_channel.u_sync.meta_r;
    assign dut_sync[c]   = u_dut.g_ch[c].u_channel.u_sync.sync_r;
    assign dut_run[c]    = u_dut.g_ch[c].u_channel.run_r;
    assign dut_qual_r[c] = u_dut.g_ch[c].u_channel.qual_r;
  end
  logic dut_resp_pending;
  assign dut_resp_pending = u_dut.u_regs.u_regif.ack_r || u_dut.u_regs.u_regif.err_r;

  // After the first (reset) clock both sides are in step, a reset clock
  // included.
  always_comb begin
    if (!first_clk_r) begin
      a_ot_inv_sync : assert (dut_meta == meta_r && dut_sync == sync_r);
      a_ot_inv_filter : assert (dut_run == run_r && dut_qual_r == qual_r);
      a_ot_inv_windows : assert (u_dut.u_blank.rem_r == rem_r && u_dut.hold == hold_r);
      a_ot_inv_qual : assert (u_dut.qual == q_ch);
      a_ot_inv_bus : assert (dut_resp_pending == resp_pending_r);
      a_ot_inv_cmd :
      assert (u_dut.clear == clear && u_dut.force_trip == force_cmd && u_dut.cnt_clr == cnt_clr);
      a_ot_inv_flags : assert (u_dut.lat == lat_r && u_dut.cbc == cbc_r);
      a_ot_inv_trip : assert (trip == (lat_r || cbc_r));
    end
  end

  // ------------------------------------------------------------ 1: latency
  // A cause in clock k: o_trip high in k+1 (with CHECK 3 below). From the
  // pin: F consecutive synchronized samples (one for F = 0) active and
  // outside blanking on an enabled channel, with its configuration unchanged,
  // give o_trip high within 2 + F + 1 clocks of the first pin clock, that is
  // in the clock after the last sample for F = 0 and two clocks after it
  // otherwise. run_seen is that run of samples, counted from the pins.
  logic [N_CH-1:0][        8:0] run_seen;
  logic [N_CH-1:0][        8:0] run_seen_r;
  logic [N_CH-1:0][BLANK_N+9:0] cfg_now;
  logic [N_CH-1:0][BLANK_N+9:0] cfg_prev_r;
  logic [N_CH-1:0][BLANK_N+9:0] cfg_trig_r;
  logic [N_CH-1:0]              reached;
  logic [N_CH-1:0]              due_f0_r;
  logic [N_CH-1:0]              due_f1_r;
  logic [N_CH-1:0]              due_f1_2_r;
  always_comb begin
    for (int c = 0; c < int'(N_CH); c++) begin
      cfg_now[c] = {ch_en[c], ch_pol[c], ch_filt[c], ch_mask[c]};
      if (!go[c]) run_seen[c] = 9'd0;
      else if (cfg_now[c] != cfg_prev_r[c]) run_seen[c] = 9'd1;
      else run_seen[c] = (run_seen_r[c] == 9'h1FF) ? run_seen_r[c] : run_seen_r[c] + 9'd1;
      reached[c] = go[c] && (run_seen[c] >= ((ch_filt[c] == 8'd0) ? 9'd1 : {1'b0, ch_filt[c]}));
    end
  end
  always_ff @(posedge i_clk) begin
    for (int c = 0; c < int'(N_CH); c++) begin
      cfg_prev_r[c] <= cfg_now[c];
      cfg_trig_r[c] <= cfg_now[c];
      if (!i_rst_n) begin
        run_seen_r[c] <= 9'd0;
        due_f0_r[c]   <= 1'b0;
        due_f1_r[c]   <= 1'b0;
        due_f1_2_r[c] <= 1'b0;
      end else begin
        run_seen_r[c] <= run_seen[c];
        due_f0_r[c]   <= reached[c] && (ch_filt[c] == 8'd0);
        due_f1_r[c]   <= reached[c] && (ch_filt[c] != 8'd0);
        due_f1_2_r[c] <= due_f1_r[c] && (cfg_now[c] == cfg_trig_r[c]);
      end
    end
  end

  logic any_cause_r;
  always_ff @(posedge i_clk) any_cause_r <= any_cause;

  always_comb begin
    if (!first_clk_r && prev_ok_r && (CHECK == 1 || CHECK == 3)) begin
      if (any_cause_r) begin
        a_ot_cause_next : assert (trip);
      end
    end
  end

  for (genvar c = 0; c < N_CH; c++) begin : g_latency
    always_comb begin
      if (!first_clk_r) begin
        // The run seen from the pins is in the filter's count; a run that
        // reached F sets the qualified flop.
        a_ot_inv_run_seen :
        assert (((run_seen_r[c] > 9'd255) ? 9'd255 : run_seen_r[c]) <= {1'b0, run_r[c]});
        if (due_f1_r[c]) begin
          a_ot_inv_due : assert (qual_r[c]);
        end
        if (prev_ok_r && CHECK == 1) begin
          if (due_f0_r[c]) begin
            a_ot_pin_latency_f0 : assert (trip);
          end
          // Two clocks after the last sample (due_f1_2_r is set only out of
          // reset in both clocks before).
          if (due_f1_2_r[c]) begin
            a_ot_pin_latency : assert (trip);
          end
        end
      end
    end
  end

  // ------------------------------------------------------------ 2: no rise without a cause
  logic trip_prev_r;
  always_ff @(posedge i_clk) trip_prev_r <= trip;
  always_comb begin
    if (!first_clk_r && prev_ok_r && CHECK == 2) begin
      if (trip && !trip_prev_r) begin
        a_ot_rise_has_cause : assert (any_cause_r);
      end
    end
  end

  // ------------------------------------------------------------ 4: a refused clear
  // Refused in clock k (a clear with a cause): in k+1 o_trip high, the
  // latched flag kept, the cycle-by-cycle flag kept unless i_cycle came, no
  // sticky cause dropped, a set first cause kept, the count moved only by a
  // rise (and by a count clear in the same write).
  logic            refused_r;
  logic            lat_prev_r;
  logic            cbc_prev_r;
  logic            cycle_prev_r;
  logic            cnt_clr_prev_r;
  logic [N_CH+1:0] cause_prev_r;
  logic [     3:0] first_prev_r;
  logic [    15:0] count_prev_r;
  always_ff @(posedge i_clk) begin
    refused_r      <= clear && any_cause;
    lat_prev_r     <= u_dut.lat;
    cbc_prev_r     <= u_dut.cbc;
    cycle_prev_r   <= i_cycle;
    cnt_clr_prev_r <= cnt_clr;
    cause_prev_r   <= u_dut.cause;
    first_prev_r   <= u_dut.first;
    count_prev_r   <= u_dut.count;
  end
  always_comb begin
    if (!first_clk_r && prev_ok_r && CHECK == 4 && refused_r) begin
      a_ot_refused_trip : assert (trip);
      if (lat_prev_r) begin
        a_ot_refused_lat : assert (u_dut.lat);
      end
      if (cbc_prev_r && !cycle_prev_r) begin
        a_ot_refused_cbc : assert (u_dut.cbc);
      end
      a_ot_refused_cause : assert ((u_dut.cause & cause_prev_r) == cause_prev_r);
      if (first_prev_r != 4'd0) begin
        a_ot_refused_first : assert (u_dut.first == first_prev_r);
      end
      if (!cnt_clr_prev_r) begin
        a_ot_refused_count :
        assert (u_dut.count == count_prev_r + 16'(!trip_prev_r && (count_prev_r != 16'(CNT_MAX))));
      end
    end
  end

  // ------------------------------------------------------------ 5: one ACK or ERR per strobe
  logic resp;
  logic port_req;
  logic port_req_r;
  logic resp_prev_r;
  assign resp     = wb_ack || wb_err;
  assign port_req = strobe && !resp;
  always_ff @(posedge i_clk) begin
    port_req_r  <= port_req && i_rst_n;
    resp_prev_r <= resp;
  end
  always_comb begin
    if (!first_clk_r && CHECK == 5) begin
      a_ot_wb_excl : assert (!(wb_ack && wb_err));
      if (resp) begin
        a_ot_wb_strobe : assert (strobe);
        a_ot_wb_has_req : assert (port_req_r);
        a_ot_wb_not_twice : assert (!resp_prev_r);
      end
      if (port_req_r && strobe) begin
        a_ot_wb_answered : assert (resp);
      end
    end
  end

  // ------------------------------------------------------------ reachability
  always_comb begin
    if (!first_clk_r && prev_ok_r) begin
      c_pin_trip_f2 : cover (due_f1_2_r[0] && ch_filt[0] == 8'd2 && trip && !trip_prev_r);
      c_pin_trip_f0 : cover (due_f0_r[0] && trip && !trip_prev_r);
      c_blanked_run : cover (ch_en[0] && (sync_r[0] ^ ch_pol[0]) && (|(hold_r & ch_mask[0])));
      c_refused : cover (refused_r && lat_prev_r);
      c_refused_cbc : cover (refused_r && cbc_prev_r && cycle_prev_r && !u_dut.cbc);
      c_cbc_end : cover (cbc_prev_r && !trip && cycle_prev_r);
      c_accepted : cover (trip_prev_r && !trip && !cycle_prev_r);
      c_wb_ack : cover (wb_ack);
      c_wb_err : cover (wb_err);
    end
  end

endmodule
