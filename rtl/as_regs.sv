// as_adc_seq register file behind cm_wb_regif: decode and ERR rules, the
// CSRs, the sequence table and windows, status, counts and the interrupt.
module as_regs
  import as_pkg::*;
#(
    parameter int unsigned SEQ_N = 8,
    parameter int unsigned CS_N  = 4
) (
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  logic                                    i_req_valid,
    input  logic                                    i_req_we,
    input  logic [             11:2]                i_req_adr,
    input  logic [              3:0]                i_req_sel,
    input  logic [             31:0]                i_req_dat,
    output logic                                    o_req_err,
    output logic [             31:0]                o_req_rdata,
    input  logic                                    i_wr_valid,
    input  logic                                    i_busy,
    input  logic                                    i_accept,
    input  logic                                    i_overrun,
    input  logic                                    i_seq_end,
    input  logic [        SEQ_N-1:0][ AS_RES_W-1:0] i_result,
    input  logic [        SEQ_N-1:0]                i_limit_flags,
    output logic [              1:0]                o_trig_sel,
    output logic [AS_PRESCALE_W-1:0]                o_prescale,
    output logic                                    o_prescale_clr,
    output logic                                    o_sw_start,
    output logic [   AS_DELAY_W-1:0]                o_delay,
    output logic [     AS_IDX_W-1:0]                o_len_m1,
    output logic                                    o_pipe,
    output logic [     AS_DIV_W-1:0]                o_div,
    output logic [    AS_BITS_W-1:0]                o_frame_bits,
    output logic                                    o_cpol,
    output logic                                    o_cpha,
    output logic [    AS_TIME_W-1:0]                o_setup,
    output logic [    AS_TIME_W-1:0]                o_hold,
    output logic [    AS_TIME_W-1:0]                o_quiet,
    output logic [   AS_SHIFT_W-1:0]                o_shift,
    output logic [   AS_WIDTH_W-1:0]                o_width_m1,
    output logic [        SEQ_N-1:0][AS_WORD_W-1:0] o_tab_cmd,
    output logic [        SEQ_N-1:0][  AS_CS_W-1:0] o_tab_cs,
    output logic [        SEQ_N-1:0][AS_WORD_W-1:0] o_win,
    output logic [        SEQ_N-1:0]                o_limit_clr,
    output logic                                    o_irq
);

  localparam logic [AS_CNT_W-1:0] OVR_CNT_MAX = '1;

  // CSRs, all reset.
  logic [              1:0]                trig_sel_r;
  logic [              1:0]                trig_sel_nxt;
  logic [AS_PRESCALE_W-1:0]                prescale_r;
  logic [AS_PRESCALE_W-1:0]                prescale_nxt;
  logic                                    done_r;
  logic                                    done_nxt;
  logic                                    ovr_r;
  logic                                    ovr_nxt;
  logic [   AS_CAUSE_W-1:0]                irq_en_r;
  logic [   AS_CAUSE_W-1:0]                irq_en_nxt;
  logic [     AS_IDX_W-1:0]                len_m1_r;
  logic [     AS_IDX_W-1:0]                len_m1_nxt;
  logic                                    pipe_r;
  logic                                    pipe_nxt;
  logic [     AS_DIV_W-1:0]                div_r;
  logic [     AS_DIV_W-1:0]                div_nxt;
  logic [    AS_BITS_W-1:0]                bits_r;
  logic [    AS_BITS_W-1:0]                bits_nxt;
  logic                                    cpol_r;
  logic                                    cpol_nxt;
  logic                                    cpha_r;
  logic                                    cpha_nxt;
  logic [    AS_TIME_W-1:0]                setup_r;
  logic [    AS_TIME_W-1:0]                setup_nxt;
  logic [    AS_TIME_W-1:0]                hold_r;
  logic [    AS_TIME_W-1:0]                hold_nxt;
  logic [    AS_TIME_W-1:0]                quiet_r;
  logic [    AS_TIME_W-1:0]                quiet_nxt;
  logic [   AS_DELAY_W-1:0]                delay_r;
  logic [   AS_DELAY_W-1:0]                delay_nxt;
  logic [   AS_SHIFT_W-1:0]                shift_r;
  logic [   AS_SHIFT_W-1:0]                shift_nxt;
  logic [   AS_WIDTH_W-1:0]                width_m1_r;
  logic [   AS_WIDTH_W-1:0]                width_m1_nxt;
  logic [     AS_CNT_W-1:0]                seq_cnt_r;
  logic [     AS_CNT_W-1:0]                seq_cnt_nxt;
  logic [     AS_CNT_W-1:0]                ovr_cnt_r;
  logic [     AS_CNT_W-1:0]                ovr_cnt_nxt;
  logic [        SEQ_N-1:0][AS_WORD_W-1:0] cmd_r;
  logic [        SEQ_N-1:0][AS_WORD_W-1:0] cmd_nxt;
  logic [        SEQ_N-1:0][  AS_CS_W-1:0] cs_r;
  logic [        SEQ_N-1:0][  AS_CS_W-1:0] cs_nxt;
  logic [        SEQ_N-1:0][AS_WORD_W-1:0] win_r;
  logic [        SEQ_N-1:0][AS_WORD_W-1:0] win_nxt;
  logic                                    irq_r;
  logic                                    irq_nxt;

  // Register images as read.
  logic [             31:0]                wmask;
  logic [             31:0]                ctrl_img;
  logic [             31:0]                status_img;
  logic [             31:0]                seq_cfg_img;
  logic [             31:0]                spi_cfg_img;
  logic [             31:0]                spi_time_img;
  logic [             31:0]                format_img;
  logic [             31:0]                limit_img;
  // Write data on the selected lanes, and the lanes a write keeps.
  logic [             31:0]                wdat;
  logic [             31:0]                wkeep;
  // Checked fields as they would be after this write.
  logic [     AS_IDX_W-1:0]                len_m1_new;
  logic [    AS_BITS_W-1:0]                bits_new;
  logic [      AS_CS_W-1:0]                cssel_new;

  // Decode of the request address.
  logic                                    in_entry;
  logic                                    in_result;
  logic [     AS_IDX_W-1:0]                adr_k;
  logic [     AS_IDX_W-1:0]                res_k;
  logic [              1:0]                adr_field;
  logic                                    k_ok;
  logic                                    res_k_ok;
  logic                                    mapped;
  logic                                    read_only;
  logic                                    locked_reg;
  logic                                    bad_value;
  logic                                    lock;
  logic                                    limit_any;
  logic                                    wr_ctrl;
  logic                                    wr_status;
  logic                                    wr_irq_en;
  logic                                    wr_seq_cfg;
  logic                                    wr_spi_cfg;
  logic                                    wr_spi_time;
  logic                                    wr_delay;
  logic                                    wr_format;
  logic                                    wr_limit;
  logic                                    wr_start;
  logic                                    wr_entry;
  logic                                    clr_done;
  logic                                    clr_ovr;
  logic [     AS_CNT_W-1:0]                ovr_cnt_kept;

  always_comb begin
    wmask = {{8{i_req_sel[3]}}, {8{i_req_sel[2]}}, {8{i_req_sel[1]}}, {8{i_req_sel[0]}}};
    limit_any = |i_limit_flags;
    lock = i_busy || i_accept;

    ctrl_img = '0;
    ctrl_img[AS_CTRL_TRIG_SEL_LSB+:2] = trig_sel_r;
    ctrl_img[AS_CTRL_PRESCALE_LSB+:AS_PRESCALE_W] = prescale_r;
    status_img = '0;
    status_img[AS_STATUS_DONE] = done_r;
    status_img[AS_STATUS_OVR] = ovr_r;
    status_img[AS_STATUS_LIMIT] = limit_any;
    status_img[AS_STATUS_BUSY] = i_busy;
    seq_cfg_img = '0;
    seq_cfg_img[AS_SEQ_CFG_LEN_LSB+:AS_IDX_W] = len_m1_r;
    seq_cfg_img[AS_SEQ_CFG_PIPE] = pipe_r;
    spi_cfg_img = '0;
    spi_cfg_img[AS_SPI_CFG_DIV_LSB+:AS_DIV_W] = div_r;
    spi_cfg_img[AS_SPI_CFG_BITS_LSB+:AS_BITS_W] = bits_r;
    spi_cfg_img[AS_SPI_CFG_CPOL] = cpol_r;
    spi_cfg_img[AS_SPI_CFG_CPHA] = cpha_r;
    spi_time_img = '0;
    spi_time_img[AS_SPI_TIME_SETUP_LSB+:AS_TIME_W] = setup_r;
    spi_time_img[AS_SPI_TIME_HOLD_LSB+:AS_TIME_W] = hold_r;
    spi_time_img[AS_SPI_TIME_QUIET_LSB+:AS_TIME_W] = quiet_r;
    format_img = '0;
    format_img[AS_FORMAT_SHIFT_LSB+:AS_SHIFT_W] = shift_r;
    format_img[AS_FORMAT_WIDTH_LSB+:AS_WIDTH_W] = width_m1_r;
    limit_img = 32'(i_limit_flags);

    // Only the selected byte lanes are written.
    wdat = i_req_dat & wmask;
    wkeep = ~wmask;
    len_m1_new = (len_m1_r & wkeep[AS_SEQ_CFG_LEN_LSB+:AS_IDX_W]) |
        wdat[AS_SEQ_CFG_LEN_LSB+:AS_IDX_W];
    bits_new = (bits_r & wkeep[AS_SPI_CFG_BITS_LSB+:AS_BITS_W]) |
        wdat[AS_SPI_CFG_BITS_LSB+:AS_BITS_W];

    in_entry = (i_req_adr[11:8] == AS_OFF_ENTRY[11:8]);
    adr_k = i_req_adr[7:4];
    adr_field = i_req_adr[3:2];
    k_ok = (32'(adr_k) < SEQ_N);
    in_result = (i_req_adr[11:6] == AS_OFF_RESULT[11:6]);
    res_k = i_req_adr[5:2];
    res_k_ok = (32'(res_k) < SEQ_N);
    cssel_new = (cs_r[adr_k] & wkeep[AS_CS_W-1:0]) | wdat[AS_CS_W-1:0];

    mapped = 1'b1;
    read_only = 1'b0;
    locked_reg = 1'b0;
    bad_value = 1'b0;
    o_req_rdata = '0;
    if ((i_req_adr == AS_OFF_ID[11:2])) begin
      read_only   = 1'b1;
      o_req_rdata = AS_ID_VALUE;
    end else if ((i_req_adr == AS_OFF_CTRL[11:2])) begin
      o_req_rdata = ctrl_img;
    end else if ((i_req_adr == AS_OFF_START[11:2])) begin
      o_req_rdata = '0;
    end else if ((i_req_adr == AS_OFF_STATUS[11:2])) begin
      o_req_rdata = status_img;
    end else if ((i_req_adr == AS_OFF_IRQ_EN[11:2])) begin
      o_req_rdata = 32'(irq_en_r);
    end else if ((i_req_adr == AS_OFF_SEQ_CFG[11:2])) begin
      locked_reg  = 1'b1;
      bad_value   = (32'(len_m1_new) >= SEQ_N);
      o_req_rdata = seq_cfg_img;
    end else if ((i_req_adr == AS_OFF_SPI_CFG[11:2])) begin
      locked_reg  = 1'b1;
      bad_value   = (bits_new < AS_FRAME_BITS_MIN) || (bits_new > AS_FRAME_BITS_MAX);
      o_req_rdata = spi_cfg_img;
    end else if ((i_req_adr == AS_OFF_SPI_TIME[11:2])) begin
      locked_reg  = 1'b1;
      o_req_rdata = spi_time_img;
    end else if ((i_req_adr == AS_OFF_DELAY[11:2])) begin
      locked_reg  = 1'b1;
      o_req_rdata = 32'(delay_r);
    end else if ((i_req_adr == AS_OFF_FORMAT[11:2])) begin
      locked_reg  = 1'b1;
      o_req_rdata = format_img;
    end else if ((i_req_adr == AS_OFF_SEQ_COUNT[11:2])) begin
      read_only   = 1'b1;
      o_req_rdata = 32'(seq_cnt_r);
    end else if ((i_req_adr == AS_OFF_OVR_COUNT[11:2])) begin
      read_only   = 1'b1;
      o_req_rdata = 32'(ovr_cnt_r);
    end else if ((i_req_adr == AS_OFF_LIMIT_FLAGS[11:2])) begin
      o_req_rdata = limit_img;
    end else if (in_entry && k_ok && (adr_field == AS_ENTRY_CMD)) begin
      locked_reg  = 1'b1;
      o_req_rdata = cmd_r[adr_k];
    end else if (in_entry && k_ok && (adr_field == AS_ENTRY_CSSEL)) begin
      locked_reg  = 1'b1;
      bad_value   = (32'(cssel_new) >= CS_N);
      o_req_rdata = 32'(cs_r[adr_k]);
    end else if (in_entry && k_ok && (adr_field == AS_ENTRY_WINDOW)) begin
      o_req_rdata = win_r[adr_k];
    end else if (in_result && res_k_ok) begin
      read_only   = 1'b1;
      o_req_rdata = 32'(i_result[res_k]);
    end else begin
      mapped = 1'b0;
    end
    o_req_err = !mapped || (i_req_we && (read_only || (locked_reg && lock) || bad_value));
  end

  // Write effects, in the request clock of an accepted write.
  always_comb begin
    wr_ctrl        = i_wr_valid && (i_req_adr == AS_OFF_CTRL[11:2]);
    wr_start       = i_wr_valid && (i_req_adr == AS_OFF_START[11:2]);
    wr_status      = i_wr_valid && (i_req_adr == AS_OFF_STATUS[11:2]);
    wr_irq_en      = i_wr_valid && (i_req_adr == AS_OFF_IRQ_EN[11:2]);
    wr_seq_cfg     = i_wr_valid && (i_req_adr == AS_OFF_SEQ_CFG[11:2]);
    wr_spi_cfg     = i_wr_valid && (i_req_adr == AS_OFF_SPI_CFG[11:2]);
    wr_spi_time    = i_wr_valid && (i_req_adr == AS_OFF_SPI_TIME[11:2]);
    wr_delay       = i_wr_valid && (i_req_adr == AS_OFF_DELAY[11:2]);
    wr_format      = i_wr_valid && (i_req_adr == AS_OFF_FORMAT[11:2]);
    wr_limit       = i_wr_valid && (i_req_adr == AS_OFF_LIMIT_FLAGS[11:2]);
    wr_entry       = i_wr_valid && in_entry && k_ok;

    o_prescale_clr = wr_ctrl;
    o_sw_start     = wr_start && i_req_sel[0] && i_req_dat[0];
    o_limit_clr    = wr_limit ? wdat[SEQ_N-1:0] : '0;

    trig_sel_nxt   = trig_sel_r;
    prescale_nxt   = prescale_r;
    if (wr_ctrl) begin
      trig_sel_nxt = (trig_sel_r & wkeep[AS_CTRL_TRIG_SEL_LSB+:2]) | wdat[AS_CTRL_TRIG_SEL_LSB+:2];
      prescale_nxt = (prescale_r & wkeep[AS_CTRL_PRESCALE_LSB+:AS_PRESCALE_W]) | wdat[AS_CTRL_PRESCALE_LSB+:AS_PRESCALE_W];
    end
    irq_en_nxt = wr_irq_en ? ((irq_en_r & wkeep[AS_CAUSE_W-1:0]) | wdat[AS_CAUSE_W-1:0]) : irq_en_r;

    len_m1_nxt = len_m1_r;
    pipe_nxt = pipe_r;
    if (wr_seq_cfg) begin
      len_m1_nxt = len_m1_new;
      pipe_nxt   = (pipe_r && wkeep[AS_SEQ_CFG_PIPE]) || wdat[AS_SEQ_CFG_PIPE];
    end
    div_nxt  = div_r;
    bits_nxt = bits_r;
    cpol_nxt = cpol_r;
    cpha_nxt = cpha_r;
    if (wr_spi_cfg) begin
      div_nxt  = (div_r & wkeep[AS_SPI_CFG_DIV_LSB+:AS_DIV_W]) | wdat[AS_SPI_CFG_DIV_LSB+:AS_DIV_W];
      bits_nxt = bits_new;
      cpol_nxt = (cpol_r && wkeep[AS_SPI_CFG_CPOL]) || wdat[AS_SPI_CFG_CPOL];
      cpha_nxt = (cpha_r && wkeep[AS_SPI_CFG_CPHA]) || wdat[AS_SPI_CFG_CPHA];
    end
    setup_nxt = setup_r;
    hold_nxt  = hold_r;
    quiet_nxt = quiet_r;
    if (wr_spi_time) begin
      setup_nxt = (setup_r & wkeep[AS_SPI_TIME_SETUP_LSB+:AS_TIME_W]) | wdat[AS_SPI_TIME_SETUP_LSB+:AS_TIME_W];
      hold_nxt  = (hold_r & wkeep[AS_SPI_TIME_HOLD_LSB+:AS_TIME_W]) | wdat[AS_SPI_TIME_HOLD_LSB+:AS_TIME_W];
      quiet_nxt = (quiet_r & wkeep[AS_SPI_TIME_QUIET_LSB+:AS_TIME_W]) | wdat[AS_SPI_TIME_QUIET_LSB+:AS_TIME_W];
    end
    delay_nxt    = wr_delay ? ((delay_r & wkeep[AS_DELAY_W-1:0]) | wdat[AS_DELAY_W-1:0]) : delay_r;
    shift_nxt    = shift_r;
    width_m1_nxt = width_m1_r;
    if (wr_format) begin
      shift_nxt    = (shift_r & wkeep[AS_FORMAT_SHIFT_LSB+:AS_SHIFT_W]) | wdat[AS_FORMAT_SHIFT_LSB+:AS_SHIFT_W];
      width_m1_nxt = (width_m1_r & wkeep[AS_FORMAT_WIDTH_LSB+:AS_WIDTH_W]) | wdat[AS_FORMAT_WIDTH_LSB+:AS_WIDTH_W];
    end

    cmd_nxt = cmd_r;
    cs_nxt  = cs_r;
    win_nxt = win_r;
    for (int k = 0; k < SEQ_N; k++) begin
      if (wr_entry && (adr_k == AS_IDX_W'(k))) begin
        if (adr_field == AS_ENTRY_CMD) cmd_nxt[k] = (cmd_r[k] & wkeep) | wdat;
        if (adr_field == AS_ENTRY_CSSEL) cs_nxt[k] = cssel_new;
        if (adr_field == AS_ENTRY_WINDOW) win_nxt[k] = (win_r[k] & wkeep) | wdat;
      end
    end

    // Status: a clear takes effect first, so an event of its clock is kept.
    clr_done     = wr_status && wdat[AS_STATUS_DONE];
    clr_ovr      = wr_status && wdat[AS_STATUS_OVR];
    done_nxt     = (done_r && !clr_done) || i_seq_end;
    ovr_nxt      = (ovr_r && !clr_ovr) || i_overrun;
    ovr_cnt_kept = clr_ovr ? '0 : ovr_cnt_r;
    ovr_cnt_nxt  = ovr_cnt_kept;
    if (i_overrun && (ovr_cnt_kept != OVR_CNT_MAX)) ovr_cnt_nxt = ovr_cnt_kept + 1'b1;
    seq_cnt_nxt = seq_cnt_r + AS_CNT_W'(i_seq_end);

    // o_irq follows the status by one clock.
    irq_nxt = |({limit_any, ovr_r, done_r} & irq_en_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trig_sel_r <= '0;
      prescale_r <= '0;
      done_r     <= 1'b0;
      ovr_r      <= 1'b0;
      irq_en_r   <= '0;
      len_m1_r   <= '0;
      pipe_r     <= 1'b0;
      div_r      <= '0;
      bits_r     <= AS_FRAME_BITS_RESET;
      cpol_r     <= 1'b0;
      cpha_r     <= 1'b0;
      setup_r    <= '0;
      hold_r     <= '0;
      quiet_r    <= '0;
      delay_r    <= '0;
      shift_r    <= '0;
      width_m1_r <= AS_WIDTH_M1_RESET;
      seq_cnt_r  <= '0;
      ovr_cnt_r  <= '0;
      cmd_r      <= '0;
      cs_r       <= '0;
      win_r      <= {SEQ_N{AS_WIN_HI_RESET, AS_WIN_LO_RESET}};
      irq_r      <= 1'b0;
    end else begin
      trig_sel_r <= trig_sel_nxt;
      prescale_r <= prescale_nxt;
      done_r     <= done_nxt;
      ovr_r      <= ovr_nxt;
      irq_en_r   <= irq_en_nxt;
      len_m1_r   <= len_m1_nxt;
      pipe_r     <= pipe_nxt;
      div_r      <= div_nxt;
      bits_r     <= bits_nxt;
      cpol_r     <= cpol_nxt;
      cpha_r     <= cpha_nxt;
      setup_r    <= setup_nxt;
      hold_r     <= hold_nxt;
      quiet_r    <= quiet_nxt;
      delay_r    <= delay_nxt;
      shift_r    <= shift_nxt;
      width_m1_r <= width_m1_nxt;
      seq_cnt_r  <= seq_cnt_nxt;
      ovr_cnt_r  <= ovr_cnt_nxt;
      cmd_r      <= cmd_nxt;
      cs_r       <= cs_nxt;
      win_r      <= win_nxt;
      irq_r      <= irq_nxt;
    end
  end

  assign o_trig_sel   = trig_sel_r;
  assign o_prescale   = prescale_r;
  assign o_delay      = delay_r;
  assign o_len_m1     = len_m1_r;
  assign o_pipe       = pipe_r;
  assign o_div        = div_r;
  assign o_frame_bits = bits_r;
  assign o_cpol       = cpol_r;
  assign o_cpha       = cpha_r;
  assign o_setup      = setup_r;
  assign o_hold       = hold_r;
  assign o_quiet      = quiet_r;
  assign o_shift      = shift_r;
  assign o_width_m1   = width_m1_r;
  assign o_tab_cmd    = cmd_r;
  assign o_tab_cs     = cs_r;
  assign o_win        = win_r;
  assign o_irq        = irq_r;

`ifndef SYNTHESIS
  // A write takes effect only as the front end's accepted write.
  a_wr_has_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wr_valid |-> i_req_valid && i_req_we && !o_req_err);
  // Locked registers never change while the sequencer is busy.
  a_locked_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $past(
      lock
  ) |-> $stable(
      {len_m1_r, pipe_r, div_r, bits_r, cpol_r, cpha_r, setup_r, hold_r, quiet_r, delay_r}
  ) && $stable(
      {shift_r, width_m1_r, cmd_r, cs_r}
  ));
  // Register values stay legal.
  a_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (32'(len_m1_r) < SEQ_N) && (bits_r >=
      AS_FRAME_BITS_MIN) && (bits_r <= AS_FRAME_BITS_MAX));
  // SEQ_COUNT changes only at a sequence end.
  a_seq_cnt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $changed(
      seq_cnt_r
  ) |-> $past(
      i_seq_end
  ));
  // Sticky status bits fall only by their clear; OVR_COUNT never wraps.
  a_done_sticky :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $fell(
      done_r
  ) |-> $past(
      clr_done
  ));
  a_ovr_sticky :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $fell(
      ovr_r
  ) |-> $past(
      clr_ovr
  ));
  a_ovr_cnt_sat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (ovr_cnt_r == OVR_CNT_MAX) && !clr_ovr |=> (ovr_cnt_r == OVR_CNT_MAX));
  a_irq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> (o_irq == $past(
      |({limit_any, ovr_r, done_r} & irq_en_r)
  )));
`endif

endmodule
