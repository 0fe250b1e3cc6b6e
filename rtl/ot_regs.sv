// ot_trip register file behind cm_wb_regif: configuration, the CMD pulses,
// status read-back and the ERR decode (unmapped, read-only, and configuration
// writes while tripped).
module ot_regs
  import ot_pkg::*;
#(
    parameter int unsigned N_CH    = 4,
    parameter int unsigned BLANK_N = 3
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    // Wishbone B4 classic slave
    input  logic                               i_wb_cyc,
    input  logic                               i_wb_stb,
    input  logic                               i_wb_we,
    input  logic [          11:2]              i_wb_adr,
    input  logic [           3:0]              i_wb_sel,
    input  logic [          31:0]              i_wb_dat,
    output logic [          31:0]              o_wb_dat,
    output logic                               o_wb_ack,
    output logic                               o_wb_err,
    // status from the trip latch and the blanking windows
    input  logic                               i_trip,
    input  logic                               i_lat,
    input  logic                               i_cbc,
    input  logic [        N_CH:0]              i_live,
    input  logic                               i_clr_refused,
    input  logic [      N_CH+1:0]              i_cause,
    input  logic [OT_FIRST_W-1:0]              i_first,
    input  logic [  OT_CNT_W-1:0]              i_count,
    input  logic [   BLANK_N-1:0]              i_hold,
    // configuration
    output logic [      N_CH-1:0]              o_ch_en,
    output logic [      N_CH-1:0]              o_ch_pol,
    output logic [      N_CH-1:0]              o_ch_mode,
    output logic [      N_CH-1:0][ OT_F_W-1:0] o_ch_filt,
    output logic [      N_CH-1:0][BLANK_N-1:0] o_ch_mask,
    output logic [   BLANK_N-1:0][ OT_F_W-1:0] o_blank_len,
    output logic                               o_ext_en,
    output logic                               o_ext_mode,
    output logic [      N_CH+1:0]              o_irq_en,
    // commands, in the request clock
    output logic                               o_clear,
    output logic                               o_force,
    output logic                               o_cnt_clr
);

  localparam int unsigned CAUSE_W = N_CH + 2;
  localparam int unsigned EXT_BIT = N_CH;
  localparam int unsigned FORCE_BIT = N_CH + 1;
  // An array entry's offset: slot, index, byte.
  localparam int unsigned SLOT_LSB = OT_ARRAY_IDX_W + 2;

  logic                                    req_valid;
  logic                                    req_we;
  logic [               11:2]              req_adr;
  logic [                3:0]              req_sel;
  logic [               31:0]              req_dat;
  logic                                    req_err;
  logic [               31:0]              req_rdata;
  logic                                    wr_valid;
  logic                                    rd_valid;

  logic [       OT_ADR_W-1:0]              offset;
  logic [ OT_ARRAY_IDX_W-1:0]              index;
  logic [OT_ADR_W-1:SLOT_LSB]              slot;
  logic                                    hit_id;
  logic                                    hit_ctrl;
  logic                                    hit_irq_en;
  logic                                    hit_cmd;
  logic                                    hit_status;
  logic                                    hit_cause;
  logic                                    hit_live;
  logic                                    hit_first;
  logic                                    hit_trip_cnt;
  logic                                    hit_ch;
  logic                                    hit_blank;
  logic                                    read_only;
  logic                                    locked_when_tripped;

  logic                                    ext_en_r;
  logic                                    ext_en_nxt;
  logic                                    ext_mode_r;
  logic                                    ext_mode_nxt;
  logic [        CAUSE_W-1:0]              irq_en_r;
  logic [        CAUSE_W-1:0]              irq_en_nxt;
  logic [           N_CH-1:0]              ch_en_r;
  logic [           N_CH-1:0]              ch_en_nxt;
  logic [           N_CH-1:0]              ch_pol_r;
  logic [           N_CH-1:0]              ch_pol_nxt;
  logic [           N_CH-1:0]              ch_mode_r;
  logic [           N_CH-1:0]              ch_mode_nxt;
  logic [           N_CH-1:0][ OT_F_W-1:0] ch_filt_r;
  logic [           N_CH-1:0][ OT_F_W-1:0] ch_filt_nxt;
  logic [           N_CH-1:0][BLANK_N-1:0] ch_mask_r;
  logic [           N_CH-1:0][BLANK_N-1:0] ch_mask_nxt;
  logic [        BLANK_N-1:0][ OT_F_W-1:0] blank_len_r;
  logic [        BLANK_N-1:0][ OT_F_W-1:0] blank_len_nxt;

  // Register images in the bit positions of the register map.
  logic [               31:0]              ctrl_img;
  logic [               31:0]              irq_en_img;
  logic [               31:0]              status_img;
  logic [               31:0]              cause_img;
  logic [               31:0]              live_img;
  logic [               31:0]              ch_img;
  logic [               31:0]              blank_img;

  // No register has a field in byte lane 3.
  logic                                    unused_lane3;
  assign unused_lane3 = req_sel[3];

  cm_wb_regif u_regif (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_wb_cyc   (i_wb_cyc),
      .i_wb_stb   (i_wb_stb),
      .i_wb_we    (i_wb_we),
      .i_wb_adr   (i_wb_adr),
      .i_wb_sel   (i_wb_sel),
      .i_wb_dat   (i_wb_dat),
      .o_wb_dat   (o_wb_dat),
      .o_wb_ack   (o_wb_ack),
      .o_wb_err   (o_wb_err),
      .o_req_valid(req_valid),
      .o_req_we   (req_we),
      .o_req_adr  (req_adr),
      .o_req_sel  (req_sel),
      .o_req_dat  (req_dat),
      .i_req_err  (req_err),
      .i_req_rdata(req_rdata),
      .o_wr_valid (wr_valid),
      .o_rd_valid (rd_valid)
  );

  // Address decode and ERR.
  always_comb begin
    offset = {req_adr, 2'b00};
    index = offset[OT_ARRAY_IDX_W+1:2];
    hit_id = (offset == OT_ADR_ID);
    hit_ctrl = (offset == OT_ADR_CTRL);
    hit_irq_en = (offset == OT_ADR_IRQ_EN);
    hit_cmd = (offset == OT_ADR_CMD);
    hit_status = (offset == OT_ADR_STATUS);
    hit_cause = (offset == OT_ADR_CAUSE);
    hit_live = (offset == OT_ADR_LIVE);
    hit_first = (offset == OT_ADR_FIRST);
    hit_trip_cnt = (offset == OT_ADR_TRIP_CNT);
    // Each array sits in a 32-byte slot; entries past the parameter are
    // unmapped.
    slot = offset[OT_ADR_W-1:SLOT_LSB];
    hit_ch = (slot == OT_ADR_CH_CFG[OT_ADR_W-1:SLOT_LSB]) && (32'(index) < N_CH);
    hit_blank = (slot == OT_ADR_BLANK_LEN[OT_ADR_W-1:SLOT_LSB]) && (32'(index) < BLANK_N);
    read_only = hit_id || hit_status || hit_cause || hit_live || hit_first || hit_trip_cnt;
    locked_when_tripped = hit_ctrl || hit_ch || hit_blank;
    req_err = !(read_only || locked_when_tripped || hit_irq_en || hit_cmd)
        || (req_we && read_only) || (req_we && locked_when_tripped && i_trip);
  end

  // Register images and the read multiplexer.
  always_comb begin
    ctrl_img = '0;
    ctrl_img[OT_CTRL_EXT_EN] = ext_en_r;
    ctrl_img[OT_CTRL_EXT_MODE] = ext_mode_r;

    irq_en_img = '0;
    irq_en_img[N_CH-1:0] = irq_en_r[N_CH-1:0];
    irq_en_img[OT_REG_CAUSE_EXT] = irq_en_r[EXT_BIT];
    irq_en_img[OT_REG_CAUSE_FORCE] = irq_en_r[FORCE_BIT];

    cause_img = '0;
    cause_img[N_CH-1:0] = i_cause[N_CH-1:0];
    cause_img[OT_REG_CAUSE_EXT] = i_cause[EXT_BIT];
    cause_img[OT_REG_CAUSE_FORCE] = i_cause[FORCE_BIT];

    live_img = '0;
    live_img[N_CH-1:0] = i_live[N_CH-1:0];
    live_img[OT_REG_CAUSE_EXT] = i_live[EXT_BIT];

    status_img = '0;
    status_img[OT_STATUS_TRIP] = i_trip;
    status_img[OT_STATUS_LATCHED] = i_lat;
    status_img[OT_STATUS_CBC] = i_cbc;
    status_img[OT_STATUS_ACTIVE] = |i_live;
    status_img[OT_STATUS_CLR_REFUSED] = i_clr_refused;
    status_img[OT_STATUS_OPEN_LSB+:BLANK_N] = i_hold;

    ch_img = '0;
    for (int c = 0; c < N_CH; c++) begin
      if (32'(index) == c) begin
        ch_img[OT_CH_EN] = ch_en_r[c];
        ch_img[OT_CH_POL] = ch_pol_r[c];
        ch_img[OT_CH_MODE] = ch_mode_r[c];
        ch_img[OT_CH_FILT_LSB+:OT_F_W] = ch_filt_r[c];
        ch_img[OT_CH_MASK_LSB+:BLANK_N] = ch_mask_r[c];
      end
    end

    blank_img = '0;
    for (int w = 0; w < BLANK_N; w++) begin
      if (32'(index) == w) blank_img[OT_F_W-1:0] = blank_len_r[w];
    end

    req_rdata = '0;
    if (hit_id) req_rdata = OT_ID_VALUE;
    if (hit_ctrl) req_rdata = ctrl_img;
    if (hit_irq_en) req_rdata = irq_en_img;
    if (hit_status) req_rdata = status_img;
    if (hit_cause) req_rdata = cause_img;
    if (hit_live) req_rdata = live_img;
    if (hit_first) req_rdata = 32'(i_first);
    if (hit_trip_cnt) req_rdata = 32'(i_count);
    if (hit_ch) req_rdata = ch_img;
    if (hit_blank) req_rdata = blank_img;
  end

  // Writes: each field changes only if its byte lane is selected.
  always_comb begin
    ext_en_nxt   = ext_en_r;
    ext_mode_nxt = ext_mode_r;
    if (wr_valid && hit_ctrl && req_sel[0]) begin
      ext_en_nxt   = req_dat[OT_CTRL_EXT_EN];
      ext_mode_nxt = req_dat[OT_CTRL_EXT_MODE];
    end

    irq_en_nxt = irq_en_r;
    if (wr_valid && hit_irq_en && req_sel[0]) irq_en_nxt[N_CH-1:0] = req_dat[N_CH-1:0];
    if (wr_valid && hit_irq_en && req_sel[1]) begin
      irq_en_nxt[EXT_BIT]   = req_dat[OT_REG_CAUSE_EXT];
      irq_en_nxt[FORCE_BIT] = req_dat[OT_REG_CAUSE_FORCE];
    end

    ch_en_nxt   = ch_en_r;
    ch_pol_nxt  = ch_pol_r;
    ch_mode_nxt = ch_mode_r;
    ch_filt_nxt = ch_filt_r;
    ch_mask_nxt = ch_mask_r;
    for (int c = 0; c < N_CH; c++) begin
      if (wr_valid && hit_ch && (32'(index) == c)) begin
        if (req_sel[0]) begin
          ch_en_nxt[c]   = req_dat[OT_CH_EN];
          ch_pol_nxt[c]  = req_dat[OT_CH_POL];
          ch_mode_nxt[c] = req_dat[OT_CH_MODE];
        end
        if (req_sel[1]) ch_filt_nxt[c] = req_dat[OT_CH_FILT_LSB+:OT_F_W];
        if (req_sel[2]) ch_mask_nxt[c] = req_dat[OT_CH_MASK_LSB+:BLANK_N];
      end
    end

    blank_len_nxt = blank_len_r;
    for (int w = 0; w < BLANK_N; w++) begin
      if (wr_valid && hit_blank && (32'(index) == w) && req_sel[0]) begin
        blank_len_nxt[w] = req_dat[OT_F_W-1:0];
      end
    end

    o_clear   = wr_valid && hit_cmd && req_sel[0] && req_dat[OT_CMD_CLEAR];
    o_force   = wr_valid && hit_cmd && req_sel[0] && req_dat[OT_CMD_FORCE];
    o_cnt_clr = wr_valid && hit_cmd && req_sel[0] && req_dat[OT_CMD_CNT_CLR];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ext_en_r    <= 1'b0;
      ext_mode_r  <= OT_MODE_LATCHED;
      irq_en_r    <= '0;
      ch_en_r     <= '0;
      ch_pol_r    <= '0;
      ch_mode_r   <= '0;
      ch_filt_r   <= '0;
      ch_mask_r   <= '0;
      blank_len_r <= '0;
    end else begin
      ext_en_r    <= ext_en_nxt;
      ext_mode_r  <= ext_mode_nxt;
      irq_en_r    <= irq_en_nxt;
      ch_en_r     <= ch_en_nxt;
      ch_pol_r    <= ch_pol_nxt;
      ch_mode_r   <= ch_mode_nxt;
      ch_filt_r   <= ch_filt_nxt;
      ch_mask_r   <= ch_mask_nxt;
      blank_len_r <= blank_len_nxt;
    end
  end

  assign o_ch_en     = ch_en_r;
  assign o_ch_pol    = ch_pol_r;
  assign o_ch_mode   = ch_mode_r;
  assign o_ch_filt   = ch_filt_r;
  assign o_ch_mask   = ch_mask_r;
  assign o_blank_len = blank_len_r;
  assign o_ext_en    = ext_en_r;
  assign o_ext_mode  = ext_mode_r;
  // The next value, so that o_irq matches CAUSE and IRQ_EN in every clock.
  assign o_irq_en    = irq_en_nxt;

`ifndef SYNTHESIS
  // Configuration changes only by an accepted write, and never while
  // tripped.
  a_cfg_by_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !wr_valid |=> $stable(
      {
        ext_en_r,
        ext_mode_r,
        irq_en_r,
        ch_en_r,
        ch_pol_r,
        ch_mode_r,
        ch_filt_r,
        ch_mask_r,
        blank_len_r
      }
  ));
  a_cfg_locked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_trip |=> $stable(
      {ext_en_r, ext_mode_r, ch_en_r, ch_pol_r, ch_mode_r, ch_filt_r, ch_mask_r, blank_len_r}
  ));
  // ERR for the stated cases, ACK otherwise.
  a_err_unmapped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    req_valid && !(read_only || locked_when_tripped || hit_irq_en || hit_cmd) |-> req_err);
  a_err_ro_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    req_valid && req_we && read_only |-> req_err);
  a_err_tripped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    req_valid && req_we && locked_when_tripped && i_trip |-> req_err);
  a_cmd_never_err :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    req_valid && (hit_cmd || hit_irq_en) |-> !req_err);
  // Commands only from an accepted CMD write.
  a_cmd_from_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_clear || o_force || o_cnt_clr) |-> wr_valid && hit_cmd);
  // A read has no side effect here (the front end's rd_valid is unused).
  a_rd_no_effect :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_valid |=> $stable(
      {
        ext_en_r,
        ext_mode_r,
        irq_en_r,
        ch_en_r,
        ch_pol_r,
        ch_mode_r,
        ch_filt_r,
        ch_mask_r,
        blank_len_r
      }
  ));
`endif

endmodule
