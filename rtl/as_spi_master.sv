// as_adc_seq SPI master: one frame per start, modes 0 to 3, CS setup, hold
// and quiet counts, MISO through the synchronizer and taken DIV clocks after
// each sampling edge so that its two clocks never eat into the bit.
module as_spi_master
  import as_pkg::*;
#(
    parameter int unsigned CS_N = 4
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic [ AS_DIV_W-1:0] i_div,
    input  logic [AS_BITS_W-1:0] i_frame_bits,
    input  logic                 i_cpol,
    input  logic                 i_cpha,
    input  logic [AS_TIME_W-1:0] i_setup,
    input  logic [AS_TIME_W-1:0] i_hold,
    input  logic [AS_TIME_W-1:0] i_quiet,
    input  logic                 i_start,
    input  logic [  AS_CS_W-1:0] i_start_cs,
    input  logic [AS_WORD_W-1:0] i_start_cmd,
    output logic                 o_ready,
    output logic                 o_rx_valid,
    output logic [AS_WORD_W-1:0] o_rx_data,
    output logic                 o_spi_sclk,
    output logic                 o_spi_mosi,
    output logic [     CS_N-1:0] o_spi_cs_n,
    input  logic                 i_spi_miso
);

  as_spi_state_e                  state_r;
  as_spi_state_e                  state_nxt;
  // Clocks left in the current setup, half period, hold or quiet time.
  logic          [  AS_DIV_W-1:0] cnt_r;
  logic          [  AS_DIV_W-1:0] cnt_nxt;
  // SCLK edges issued in this frame, 0 to 2N.
  logic          [ AS_EDGE_W-1:0] edge_r;
  logic          [ AS_EDGE_W-1:0] edge_nxt;
  logic                           sclk_r;
  logic                           sclk_nxt;
  logic                           mosi_r;
  logic                           mosi_nxt;
  logic          [      CS_N-1:0] cs_n_r;
  logic          [      CS_N-1:0] cs_n_nxt;
  // Bits still to send, left-aligned: bit 31 is on MOSI. Data, not reset.
  logic          [ AS_WORD_W-1:0] tx_r;
  logic          [ AS_WORD_W-1:0] tx_nxt;
  // Take point: a countdown of DIV clocks from each sampling edge, then two
  // clocks of delay that match the synchronizer.
  logic                           take_pend_r;
  logic                           take_pend_nxt;
  logic          [  AS_DIV_W-1:0] take_cnt_r;
  logic          [  AS_DIV_W-1:0] take_cnt_nxt;
  logic                           take_d1_r;
  logic                           cap_r;
  // Receive side: bits received in this frame, the word, its valid pulse.
  logic          [AS_RXCNT_W-1:0] rx_cnt_r;
  logic          [AS_RXCNT_W-1:0] rx_cnt_nxt;
  logic          [ AS_WORD_W-1:0] rx_r;
  logic          [ AS_WORD_W-1:0] rx_nxt;
  logic                           rx_valid_r;
  logic                           rx_valid_nxt;

  logic                           miso_sync;
  logic                           cnt_zero;
  logic                           load;
  logic                           edge_issue;
  logic          [ AS_EDGE_W-1:0] edge_new;
  logic                           edge_odd;
  logic          [ AS_EDGE_W-1:0] edge_last;
  logic                           launch;
  logic                           sample;
  logic                           take;
  logic          [ AS_BITS_W-1:0] tx_align;
  logic          [AS_RXCNT_W-1:0] rx_last;

  cm_sync_2ff #(
      .RESET_VAL(1'b0)
  ) u_miso_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (i_spi_miso),
      .o_q    (miso_sync)
  );

  // Ready depends on the state and the count alone, in statements of their
  // own: the sequencer takes it and returns the start, so sharing a block
  // with the start terms would look like a loop.
  assign cnt_zero = (cnt_r == '0);
  assign o_ready  = (state_r == SPI_IDLE) || ((state_r == SPI_QUIET) && cnt_zero);

  always_comb begin
    load       = i_start && o_ready;
    edge_last  = {i_frame_bits, 1'b0};
    // An SCLK edge is issued at the end of the setup time and of every half
    // period but the one after edge 2N (that time is the hold count's).
    edge_issue = cnt_zero && ((state_r == SPI_SETUP) || (state_r == SPI_SHIFT));
    edge_new   = edge_r + 1'b1;
    edge_odd   = edge_new[0];
    // CPHA 0 launches bit i at edge 2i (i >= 1, edge 2N launches nothing);
    // CPHA 1 at edge 2i+1 (i >= 1; bit 0 is on MOSI from the CS fall).
    if (i_cpha) begin
      launch = edge_issue && edge_odd && (edge_new != AS_EDGE_W'(1));
      sample = edge_issue && !edge_odd;
    end else begin
      launch = edge_issue && !edge_odd && (edge_new != edge_last);
      sample = edge_issue && edge_odd;
    end
    tx_align = AS_BITS_W'(AS_WORD_W) - i_frame_bits;

    state_nxt = state_r;
    cnt_nxt   = cnt_r;
    edge_nxt  = edge_r;
    sclk_nxt  = sclk_r;
    mosi_nxt  = mosi_r;
    cs_n_nxt  = cs_n_r;
    tx_nxt    = tx_r;
    if (load) begin
      state_nxt = SPI_SETUP;
      cnt_nxt   = i_setup;
      edge_nxt  = '0;
      sclk_nxt  = i_cpol;
      for (int k = 0; k < CS_N; k++) begin
        cs_n_nxt[k] = (i_start_cs != AS_CS_W'(k));
      end
      tx_nxt   = i_start_cmd << tx_align;
      mosi_nxt = tx_nxt[AS_WORD_W-1];
    end else begin
      case (state_r)
        SPI_IDLE: begin
          // SCLK rests at the programmed idle level.
          sclk_nxt = i_cpol;
        end
        SPI_SETUP, SPI_SHIFT: begin
          if (edge_issue) begin
            edge_nxt = edge_new;
            sclk_nxt = !sclk_r;
            if (edge_new == edge_last) begin
              state_nxt = SPI_HOLD;
              cnt_nxt   = i_hold;
            end else begin
              state_nxt = SPI_SHIFT;
              cnt_nxt   = i_div;
            end
            if (launch) begin
              tx_nxt   = tx_r << 1;
              mosi_nxt = tx_nxt[AS_WORD_W-1];
            end
          end else begin
            cnt_nxt = cnt_r - 1'b1;
          end
        end
        SPI_HOLD: begin
          if (cnt_zero) begin
            state_nxt = SPI_QUIET;
            cnt_nxt   = i_quiet;
            cs_n_nxt  = '1;
            mosi_nxt  = 1'b0;
          end else begin
            cnt_nxt = cnt_r - 1'b1;
          end
        end
        SPI_QUIET: begin
          if (cnt_zero) state_nxt = SPI_IDLE;
          else cnt_nxt = cnt_r - 1'b1;
        end
        default: begin
          state_nxt = SPI_IDLE;
          cs_n_nxt  = '1;
          mosi_nxt  = 1'b0;
        end
      endcase
    end
  end

  // Take point and receive shift register.
  always_comb begin
    take          = take_pend_r && (take_cnt_r == '0);
    take_pend_nxt = take_pend_r;
    take_cnt_nxt  = take_cnt_r;
    if (sample) begin
      take_pend_nxt = 1'b1;
      take_cnt_nxt  = i_div;
    end else if (take) begin
      take_pend_nxt = 1'b0;
    end else if (take_pend_r) begin
      take_cnt_nxt = take_cnt_r - 1'b1;
    end

    // cap_r marks the clock in which the synchronizer shows the pin value of
    // a take clock: that is the frame's next bit.
    rx_last      = AS_RXCNT_W'(i_frame_bits - 1'b1);
    rx_cnt_nxt   = rx_cnt_r;
    rx_nxt       = rx_r;
    rx_valid_nxt = 1'b0;
    if (cap_r) begin
      if (rx_cnt_r == '0) rx_nxt = {{(AS_WORD_W - 1) {1'b0}}, miso_sync};
      else rx_nxt = {rx_r[AS_WORD_W-2:0], miso_sync};
      if (rx_cnt_r == rx_last) begin
        rx_cnt_nxt   = '0;
        rx_valid_nxt = 1'b1;
      end else begin
        rx_cnt_nxt = rx_cnt_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= SPI_IDLE;
      cnt_r       <= '0;
      edge_r      <= '0;
      sclk_r      <= 1'b0;
      mosi_r      <= 1'b0;
      cs_n_r      <= '1;
      take_pend_r <= 1'b0;
      take_cnt_r  <= '0;
      take_d1_r   <= 1'b0;
      cap_r       <= 1'b0;
      rx_cnt_r    <= '0;
      rx_valid_r  <= 1'b0;
    end else begin
      state_r     <= state_nxt;
      cnt_r       <= cnt_nxt;
      edge_r      <= edge_nxt;
      sclk_r      <= sclk_nxt;
      mosi_r      <= mosi_nxt;
      cs_n_r      <= cs_n_nxt;
      take_pend_r <= take_pend_nxt;
      take_cnt_r  <= take_cnt_nxt;
      take_d1_r   <= take;
      cap_r       <= take_d1_r;
      rx_cnt_r    <= rx_cnt_nxt;
      rx_valid_r  <= rx_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    tx_r <= tx_nxt;
    rx_r <= rx_nxt;
  end

  assign o_spi_sclk = sclk_r;
  assign o_spi_mosi = mosi_r;
  assign o_spi_cs_n = cs_n_r;
  assign o_rx_valid = rx_valid_r;
  assign o_rx_data  = rx_r;

`ifndef SYNTHESIS
  logic cs_active;
  assign cs_active = (o_spi_cs_n != '1);

  // One chip select active at a time.
  a_one_cs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(~o_spi_cs_n));
  // A chip select is low exactly from SETUP to HOLD.
  a_cs_states :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cs_active == ((state_r == SPI_SETUP) || (
      state_r == SPI_SHIFT) || (state_r == SPI_HOLD)));
  // A start is only given to a ready master.
  a_start_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> o_ready);
  a_start_cs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> (32'(i_start_cs) < CS_N));
  // SCLK toggles only inside a frame, and rests at CPOL outside edges 1..2N.
  a_sclk_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $changed(
      o_spi_sclk
  ) && $past(
      i_rst_n
  ) |-> $past(
      edge_issue
  ) || $past(
      state_r == SPI_IDLE
  ));
  a_sclk_idle_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == SPI_SETUP) || (state_r == SPI_HOLD) || (state_r == SPI_QUIET) |->
    (o_spi_sclk == i_cpol));
  // Every frame has exactly 2N edges.
  a_edges_in_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == SPI_HOLD) |-> (edge_r == edge_last));
  a_edges_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cs_active |-> (edge_r <= edge_last));
  // MOSI changes only at a launch edge, a CS fall or a CS rise.
  a_mosi_change :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $changed(
      o_spi_mosi
  ) && $past(
      i_rst_n
  ) |-> $past(
      launch || load
  ) || $rose(
      o_spi_cs_n == '1
  ));
  a_mosi_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !cs_active |-> !o_spi_mosi);
  // The take of one sampling edge is done before the next sampling edge.
  a_take_before_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sample |-> !take_pend_r || take);
  a_rx_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rx_cnt_r <= rx_last);
  // The register file only ever gives a legal frame length.
  a_frame_bits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start || (state_r != SPI_IDLE) |->
    (i_frame_bits >= AS_FRAME_BITS_MIN) && (i_frame_bits <= AS_FRAME_BITS_MAX));
`endif

endmodule
