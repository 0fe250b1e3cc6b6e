// as_adc_seq top level: an SPI ADC sequencer locked to the PWM, with a
// Wishbone B4 classic register slave. Parameter checks, the wiring of the
// units and the block-level assertions; doc/as_adc_seq.rst describes them.
module as_adc_seq
  import as_pkg::*;
#(
    parameter int unsigned SEQ_N = 8,
    parameter int unsigned CS_N  = 4
) (
    input  logic            i_clk,
    input  logic            i_rst_n,
    // Wishbone B4 classic register slave
    input  logic            i_wb_cyc,
    input  logic            i_wb_stb,
    input  logic            i_wb_we,
    input  logic [    11:2] i_wb_adr,
    input  logic [     3:0] i_wb_sel,
    input  logic [    31:0] i_wb_dat,
    output logic [    31:0] o_wb_dat,
    output logic            o_wb_ack,
    output logic            o_wb_err,
    // triggers from the PWM
    input  logic            i_trig_zero,
    input  logic            i_trig_peak,
    // SPI master
    output logic            o_spi_sclk,
    output logic            o_spi_mosi,
    output logic [CS_N-1:0] o_spi_cs_n,
    input  logic            i_spi_miso,
    // to the trip latch and the CPU
    output logic            o_limit,
    output logic            o_irq
);

  // Parameter ranges (doc/as_adc_seq.rst, Parameters).
  if (SEQ_N < 1 || SEQ_N > AS_SEQ_N_MAX) begin : g_bad_seq_n
    $fatal(1, "as_adc_seq: SEQ_N must be 1 to 16, not %0d", SEQ_N);
  end
  if (CS_N < 1 || CS_N > AS_CS_N_MAX) begin : g_bad_cs_n
    $fatal(1, "as_adc_seq: CS_N must be 1 to 4, not %0d", CS_N);
  end

  logic                                    req_valid;
  logic                                    req_we;
  logic [             11:2]                req_adr;
  logic [              3:0]                req_sel;
  logic [             31:0]                req_dat;
  logic                                    req_err;
  logic [             31:0]                req_rdata;
  logic                                    wr_valid;
  logic                                    rd_valid;

  logic [              1:0]                trig_sel;
  logic [AS_PRESCALE_W-1:0]                prescale;
  logic                                    prescale_clr;
  logic                                    sw_start;
  logic [   AS_DELAY_W-1:0]                delay;
  logic [     AS_IDX_W-1:0]                len_m1;
  logic                                    pipe;
  logic [     AS_DIV_W-1:0]                div;
  logic [    AS_BITS_W-1:0]                frame_bits;
  logic                                    cpol;
  logic                                    cpha;
  logic [    AS_TIME_W-1:0]                setup;
  logic [    AS_TIME_W-1:0]                hold;
  logic [    AS_TIME_W-1:0]                quiet;
  logic [   AS_SHIFT_W-1:0]                shift;
  logic [   AS_WIDTH_W-1:0]                width_m1;
  logic [        SEQ_N-1:0][AS_WORD_W-1:0] tab_cmd;
  logic [        SEQ_N-1:0][  AS_CS_W-1:0] tab_cs;
  logic [        SEQ_N-1:0][AS_WORD_W-1:0] win;
  logic [        SEQ_N-1:0]                limit_clr;

  logic                                    seq_busy;
  logic                                    seq_accept;
  logic                                    seq_overrun;
  logic                                    seq_end;
  logic                                    frame_start;
  logic [      AS_CS_W-1:0]                frame_cs;
  logic [    AS_WORD_W-1:0]                frame_cmd;
  logic                                    spi_ready;
  logic                                    rx_valid;
  logic [    AS_WORD_W-1:0]                rx_data;
  logic                                    res_valid;
  logic [     AS_IDX_W-1:0]                res_entry;
  logic                                    res_busy;
  logic [        SEQ_N-1:0][ AS_RES_W-1:0] result;
  logic [        SEQ_N-1:0]                limit_flags;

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

  as_regs #(
      .SEQ_N(SEQ_N),
      .CS_N (CS_N)
  ) u_regs (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_req_valid   (req_valid),
      .i_req_we      (req_we),
      .i_req_adr     (req_adr),
      .i_req_sel     (req_sel),
      .i_req_dat     (req_dat),
      .o_req_err     (req_err),
      .o_req_rdata   (req_rdata),
      .i_wr_valid    (wr_valid),
      .i_busy        (seq_busy),
      .i_accept      (seq_accept),
      .i_overrun     (seq_overrun),
      .i_seq_end     (seq_end),
      .i_result      (result),
      .i_limit_flags (limit_flags),
      .o_trig_sel    (trig_sel),
      .o_prescale    (prescale),
      .o_prescale_clr(prescale_clr),
      .o_sw_start    (sw_start),
      .o_delay       (delay),
      .o_len_m1      (len_m1),
      .o_pipe        (pipe),
      .o_div         (div),
      .o_frame_bits  (frame_bits),
      .o_cpol        (cpol),
      .o_cpha        (cpha),
      .o_setup       (setup),
      .o_hold        (hold),
      .o_quiet       (quiet),
      .o_shift       (shift),
      .o_width_m1    (width_m1),
      .o_tab_cmd     (tab_cmd),
      .o_tab_cs      (tab_cs),
      .o_win         (win),
      .o_limit_clr   (limit_clr),
      .o_irq         (o_irq)
  );

  as_seq #(
      .SEQ_N(SEQ_N)
  ) u_seq (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_trig_zero   (i_trig_zero),
      .i_trig_peak   (i_trig_peak),
      .i_sw_start    (sw_start),
      .i_trig_sel    (trig_sel),
      .i_prescale    (prescale),
      .i_prescale_clr(prescale_clr),
      .i_delay       (delay),
      .i_len_m1      (len_m1),
      .i_pipe        (pipe),
      .i_tab_cmd     (tab_cmd),
      .i_tab_cs      (tab_cs),
      .o_busy        (seq_busy),
      .o_accept      (seq_accept),
      .o_overrun     (seq_overrun),
      .o_seq_end     (seq_end),
      .o_start       (frame_start),
      .o_start_cs    (frame_cs),
      .o_start_cmd   (frame_cmd),
      .i_ready       (spi_ready),
      .i_rx_valid    (rx_valid),
      .o_res_valid   (res_valid),
      .o_res_entry   (res_entry),
      .i_res_busy    (res_busy)
  );

  as_spi_master #(
      .CS_N(CS_N)
  ) u_spi (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_div       (div),
      .i_frame_bits(frame_bits),
      .i_cpol      (cpol),
      .i_cpha      (cpha),
      .i_setup     (setup),
      .i_hold      (hold),
      .i_quiet     (quiet),
      .i_start     (frame_start),
      .i_start_cs  (frame_cs),
      .i_start_cmd (frame_cmd),
      .o_ready     (spi_ready),
      .o_rx_valid  (rx_valid),
      .o_rx_data   (rx_data),
      .o_spi_sclk  (o_spi_sclk),
      .o_spi_mosi  (o_spi_mosi),
      .o_spi_cs_n  (o_spi_cs_n),
      .i_spi_miso  (i_spi_miso)
  );

  as_result #(
      .SEQ_N(SEQ_N)
  ) u_result (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_res_valid  (res_valid),
      .i_res_entry  (res_entry),
      .i_rx_data    (rx_data),
      .i_shift      (shift),
      .i_width_m1   (width_m1),
      .i_win        (win),
      .i_seq_end    (seq_end),
      .i_len_m1     (len_m1),
      .i_limit_clr  (limit_clr),
      .o_busy       (res_busy),
      .o_result     (result),
      .o_limit_flags(limit_flags),
      .o_limit      (o_limit)
  );

`ifndef SYNTHESIS
  // One chip select active at a time.
  a_one_cs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(~o_spi_cs_n));
  // A sequence never starts while one runs: accepted only when idle, and
  // no frame outside a sequence.
  a_no_start_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) seq_accept |-> !seq_busy);
  a_frame_in_sequence :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_spi_cs_n != '1) |-> seq_busy);
  // The CPU-visible result set (results and SEQ_COUNT) changes only in the
  // clock after a sequence end.
  a_result_set_at_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && ($changed(
      result
  ) || $changed(
      u_regs.seq_cnt_r
  )) |-> $past(
      seq_end
  ));
  // Exactly one ACK or ERR per strobe, and none without one.
  a_ack_err_excl :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_wb_ack && o_wb_err));
  a_resp_in_strobe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_wb_ack || o_wb_err) |-> i_wb_cyc && i_wb_stb && $past(
      req_valid
  ));
  a_one_resp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_wb_ack || o_wb_err) |=> !(o_wb_ack || o_wb_err));
  a_resp_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    req_valid |=> (o_wb_ack || o_wb_err || !(i_wb_cyc && i_wb_stb)));
  // Reads have no side effects here: a read request is one or the other.
  a_read_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_valid |-> req_valid && !req_we);
  a_limit_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_limit == (|limit_flags));
`endif

endmodule
