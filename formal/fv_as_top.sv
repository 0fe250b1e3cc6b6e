// Formal wrapper of as_adc_seq (as_adc_seq specification, Verification): the
// four block properties with every input free. CHECK selects the property:
// 1 one chip select active at a time, 2 no sequence starts while one runs,
// 3 the CPU-visible result set changes only after a sequence end, 4 exactly
// one ACK or ERR per strobe (0: none, for the cover task).
module fv_as_top
  import as_pkg::*;
#(
    parameter int unsigned SEQ_N = 8,
    parameter int unsigned CS_N  = 4,
    parameter int unsigned CHECK = 1
) (
    input logic        i_clk,
    input logic        i_rst_n,
    input logic        i_wb_cyc,
    input logic        i_wb_stb,
    input logic        i_wb_we,
    input logic [11:2] i_wb_adr,
    input logic [ 3:0] i_wb_sel,
    input logic [31:0] i_wb_dat,
    input logic        i_trig_zero,
    input logic        i_trig_peak,
    input logic        i_spi_miso
);
  logic [    31:0] wb_dat;
  logic            wb_ack;
  logic            wb_err;
  logic            spi_sclk;
  logic            spi_mosi;
  logic [CS_N-1:0] spi_cs_n;
  logic            limit;
  logic            irq;
  logic [CS_N-1:0] cs_low;
  assign cs_low = ~spi_cs_n;

  as_adc_seq #(
      .SEQ_N(SEQ_N),
      .CS_N (CS_N)
  ) u_dut (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_wb_cyc   (i_wb_cyc),
      .i_wb_stb   (i_wb_stb),
      .i_wb_we    (i_wb_we),
      .i_wb_adr   (i_wb_adr),
      .i_wb_sel   (i_wb_sel),
      .i_wb_dat   (i_wb_dat),
      .o_wb_dat   (wb_dat),
      .o_wb_ack   (wb_ack),
      .o_wb_err   (wb_err),
      .i_trig_zero(i_trig_zero),
      .i_trig_peak(i_trig_peak),
      .o_spi_sclk (spi_sclk),
      .o_spi_mosi (spi_mosi),
      .o_spi_cs_n (spi_cs_n),
      .i_spi_miso (i_spi_miso),
      .o_limit    (limit),
      .o_irq      (irq)
  );

  // Formal-only initial values: every trace starts with a reset clock.
  logic first_clk_r = 1'b1;
  always_ff @(posedge i_clk) first_clk_r <= 1'b0;
  always_comb begin
    if (first_clk_r) assume (!i_rst_n);
  end

  // The clock before: reset, and whether it was out of reset.
  logic past_rst_n_r;
  always_ff @(posedge i_clk) past_rst_n_r <= first_clk_r ? 1'b0 : i_rst_n;

  // ------------------------------------------------------------ the bus side
  // A request is a strobe clock without a response (the front end's take);
  // the wrapper derives it from the pins alone.
  logic strobe;
  logic resp;
  logic request;
  logic request_r;
  logic resp_r;
  assign strobe  = i_wb_cyc && i_wb_stb;
  assign resp    = wb_ack || wb_err;
  assign request = strobe && !resp;
  always_ff @(posedge i_clk) begin
    request_r <= i_rst_n && request;
    resp_r    <= i_rst_n && resp;
  end

  // ------------------------------------------------------------ the sequencer
  // The sequence as the wrapper sees it: running from the clock after an
  // accepted trigger to its sequence end.
  logic seq_busy;
  logic seq_accept;
  logic seq_end;
  logic frame_start;
  logic spi_ready;
  logic running_r;
  assign seq_busy    = u_dut.seq_busy;
  assign seq_accept  = u_dut.seq_accept;
  assign seq_end     = u_dut.seq_end;
  assign frame_start = u_dut.frame_start;
  assign spi_ready   = u_dut.spi_ready;
  as_spi_state_e spi_state;
  assign spi_state = u_dut.u_spi.state_r;
  as_seq_state_e seq_state;
  assign seq_state = u_dut.u_seq.state_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) running_r <= 1'b0;
    else if (seq_accept) running_r <= 1'b1;
    else if (seq_end) running_r <= 1'b0;
  end

  // ------------------------------------------------------------ the visible set
  logic [SEQ_N-1:0][15:0] result_r;
  logic [     15:0]       seq_count_r;
  logic                   seq_end_r;
  always_ff @(posedge i_clk) begin
    result_r    <= u_dut.result;
    seq_count_r <= u_dut.u_regs.seq_cnt_r;
    seq_end_r   <= seq_end;
  end

  always_comb begin
    if (!first_clk_r && i_rst_n) begin
      if (CHECK == 1) begin
        // At most one chip select low, in every clock out of reset.
        if (past_rst_n_r) assert ((cs_low & (cs_low - 1'b1)) == '0);
      end
      if (CHECK == 2) begin
        // Accepted only when idle; frames only inside an accepted sequence
        // and only to a ready master; busy is that sequence.
        assert (!(seq_accept && seq_busy));
        assert (!(seq_accept && running_r));
        assert (seq_busy == running_r);
        assert (!frame_start || (running_r && spi_ready));
        assert (spi_cs_n == '1 || running_r);
        // Invariants on the master's state (read by hierarchical reference):
        // a chip select low exactly in SETUP, SHIFT and HOLD, and the master
        // idle outside a sequence.
        assert ((spi_cs_n != '1) == (spi_state == SPI_SETUP || spi_state == SPI_SHIFT ||
                                     spi_state == SPI_HOLD));
        // In DELAY the master is idle (frame 0 starts without asking).
        assert (seq_state != SEQ_DELAY || spi_state == SPI_IDLE);
        // Every table chip select is below CS_N (the register's value check).
        for (int k = 0; k < int'(SEQ_N); k++) assert (32'(u_dut.tab_cs[k]) < CS_N);
        // LEN_M1 below SEQ_N (its value check), so the entry a frame reads
        // is a table entry.
        assert (32'(u_dut.len_m1) < SEQ_N);
        assert (spi_state == SPI_IDLE || running_r);
      end
      if (CHECK == 3) begin
        // Results and SEQ_COUNT change only in the clock after a sequence end.
        if (past_rst_n_r && (result_r != u_dut.result || seq_count_r != u_dut.u_regs.seq_cnt_r)) begin
          assert (seq_end_r);
        end
      end
      if (CHECK == 4) begin
        // ACK and ERR never together, never two clocks in a row, each in the
        // clock after a request; a request is answered unless the strobe ends.
        assert (!(wb_ack && wb_err));
        if (resp) assert (strobe && request_r);
        if (past_rst_n_r && resp_r) assert (!resp);
        if (past_rst_n_r && request_r && strobe) assert (resp);
      end
    end
  end

  // ------------------------------------------------------------ cover (CHECK 0)
  always_comb begin
    if (CHECK == 0 && !first_clk_r && i_rst_n && past_rst_n_r) begin
      c_read_ack : cover (wb_ack && !i_wb_we);
      c_err : cover (wb_err);
      c_accept : cover (seq_accept);
      c_frame_start : cover (frame_start);
      c_cs_low : cover (spi_cs_n != '1);
      c_seq_end : cover (seq_end);
      c_result_changes : cover (seq_end_r && result_r != u_dut.result);
      c_trigger_busy : cover (seq_busy && (i_trig_zero || i_trig_peak));
    end
  end

endmodule
