// ud_port receiver: i_rx through cm_sync_2ff, bit timing from the start edge,
// one sample a bit at clock CLK_DIV/2, glitch, framing error, break and gap
// detection; one entry per event to the RX FIFO, with the overrun mark.
module ud_rx
  import ud_pkg::*;
#(
    parameter int unsigned CLK_DIV  = 139,
    parameter int unsigned GAP_BITS = 100
) (
    input  logic      i_clk,
    input  logic      i_rst_n,
    input  logic      i_rx,
    output logic      o_valid,
    output ud_entry_t o_entry,
    input  logic      i_ready
);

  if (CLK_DIV < UD_CLK_DIV_MIN || CLK_DIV > UD_CLK_DIV_MAX) begin : g_bad_clk_div
    $fatal(1, "ud_rx: CLK_DIV must be 16 to 65535, not %0d", CLK_DIV);
  end
  if (GAP_BITS < UD_GAP_BITS_MIN || GAP_BITS > UD_GAP_BITS_MAX) begin : g_bad_gap_bits
    $fatal(1, "ud_rx: GAP_BITS must be 2 to 65535, not %0d", GAP_BITS);
  end

  localparam logic [UD_CNT_W-1:0] CNT_LAST = UD_CNT_W'(CLK_DIV - 1);
  localparam logic [UD_CNT_W-1:0] CNT_SAMPLE = UD_CNT_W'(CLK_DIV / 2);
  localparam logic [UD_CNT_W-1:0] GAP_LAST = UD_CNT_W'(GAP_BITS - 1);

  logic                        rx_sync;

  ud_rx_state_e                state_r;
  ud_rx_state_e                state_nxt;
  // Clock in the bit (0 to CLK_DIV-1) and bit index of the frame; in IDLE
  // the clock count and idle bit times of the gap count.
  logic         [UD_CNT_W-1:0] cnt_r;
  logic         [UD_CNT_W-1:0] cnt_nxt;
  logic         [         3:0] bit_r;
  logic         [         3:0] bit_nxt;
  logic         [UD_CNT_W-1:0] gap_r;
  logic         [UD_CNT_W-1:0] gap_nxt;
  logic                        gap_armed_r;
  logic                        gap_armed_nxt;
  logic                        ovr_r;
  logic                        ovr_nxt;
  // Data bits, shifted in LSB first; data, not reset.
  logic         [         7:0] shift_r;
  logic         [         7:0] shift_nxt;
  // The output entry register: valid is control, kind and data are data.
  logic                        out_valid_r;
  logic                        out_valid_nxt;
  ud_kind_e                    out_kind_r;
  ud_kind_e                    out_kind_nxt;
  logic         [         7:0] out_data_r;
  logic         [         7:0] out_data_nxt;

  logic                        bit_end;
  logic                        sample;

  cm_sync_2ff #(
      .RESET_VAL(1'b1)
  ) u_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (i_rx),
      .o_q    (rx_sync)
  );

  always_comb begin
    bit_end       = (cnt_r == CNT_LAST);
    sample        = (cnt_r == CNT_SAMPLE);

    state_nxt     = state_r;
    bit_nxt       = bit_r;
    gap_nxt       = gap_r;
    gap_armed_nxt = gap_armed_r;
    shift_nxt     = shift_r;
    out_valid_nxt = 1'b0;
    out_kind_nxt  = out_kind_r;
    out_data_nxt  = out_data_r;
    // In a frame the clock count runs through every bit; IDLE overrides it.
    cnt_nxt       = bit_end ? '0 : cnt_r + 1'b1;
    if (bit_end) bit_nxt = bit_r + 1'b1;

    case (state_r)
      RX_IDLE: begin
        if (!rx_sync) begin
          // Start edge: this clock is clock 0 of the start bit.
          state_nxt = RX_START;
          cnt_nxt   = UD_CNT_W'(1);
          bit_nxt   = UD_BIT_START;
        end else begin
          bit_nxt = bit_r;
          if (gap_armed_r) begin
            if (bit_end) gap_nxt = gap_r + 1'b1;
            if (bit_end && (gap_r == GAP_LAST)) begin
              out_valid_nxt = 1'b1;
              out_kind_nxt  = ENT_GAP;
              out_data_nxt  = '0;
              gap_armed_nxt = 1'b0;
            end
          end
        end
      end
      RX_START: begin
        if (sample && rx_sync) begin
          // Glitch: high again at the start bit's middle; the gap count
          // restarts.
          state_nxt = RX_IDLE;
          cnt_nxt   = '0;
          gap_nxt   = '0;
        end else if (bit_end) begin
          state_nxt = RX_DATA;
        end
      end
      RX_DATA: begin
        if (sample) shift_nxt = {rx_sync, shift_r[7:1]};
        if (bit_end && (bit_r == UD_BIT_D7)) state_nxt = RX_STOP;
      end
      RX_STOP: begin
        if (sample) begin
          if (rx_sync) begin
            out_valid_nxt = 1'b1;
            out_kind_nxt  = ENT_BYTE;
            out_data_nxt  = shift_r;
            gap_armed_nxt = 1'b1;
            state_nxt     = RX_IDLE;
            cnt_nxt       = '0;
            gap_nxt       = '0;
          end else begin
            state_nxt = RX_STOP_LOW;
          end
        end
      end
      RX_STOP_LOW: begin
        if (rx_sync) begin
          out_valid_nxt = 1'b1;
          out_kind_nxt  = ENT_FE;
          out_data_nxt  = shift_r;
          gap_armed_nxt = 1'b1;
          state_nxt     = RX_IDLE;
          cnt_nxt       = '0;
          gap_nxt       = '0;
        end else if (sample && (bit_r == UD_BIT_BREAK)) begin
          // Low from the start edge for 10.5 bit times: longer than a frame.
          out_valid_nxt = 1'b1;
          out_kind_nxt  = ENT_BREAK;
          out_data_nxt  = '0;
          gap_armed_nxt = 1'b0;
          state_nxt     = RX_BREAK;
        end
      end
      RX_BREAK: begin
        // Counting is not needed here; hold the bit index in range.
        bit_nxt = bit_r;
        cnt_nxt = cnt_r;
        if (rx_sync) begin
          state_nxt = RX_IDLE;
          cnt_nxt   = '0;
          gap_nxt   = '0;
        end
      end
      default: begin
        state_nxt = RX_IDLE;
        cnt_nxt   = '0;
        gap_nxt   = '0;
      end
    endcase

    // Overrun: an entry offered to a full FIFO is lost; the next entry taken
    // carries the mark.
    ovr_nxt = ovr_r;
    if (out_valid_r) ovr_nxt = !i_ready;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= RX_IDLE;
      cnt_r       <= '0;
      bit_r       <= UD_BIT_START;
      gap_r       <= '0;
      gap_armed_r <= 1'b0;
      ovr_r       <= 1'b0;
      out_valid_r <= 1'b0;
    end else begin
      state_r     <= state_nxt;
      cnt_r       <= cnt_nxt;
      bit_r       <= bit_nxt;
      gap_r       <= gap_nxt;
      gap_armed_r <= gap_armed_nxt;
      ovr_r       <= ovr_nxt;
      out_valid_r <= out_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    shift_r    <= shift_nxt;
    out_kind_r <= out_kind_nxt;
    out_data_r <= out_data_nxt;
  end

  assign o_valid = out_valid_r;
  always_comb begin
    o_entry.ovr  = ovr_r;
    o_entry.kind = out_kind_r;
    o_entry.data = out_data_r;
  end

`ifndef SYNTHESIS
  a_cnt_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cnt_r <= CNT_LAST);
  a_bit_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bit_r <= UD_BIT_BREAK);
  a_gap_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) gap_armed_r |-> (gap_r <= GAP_LAST));
  // The bit index matches the state.
  a_bit_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((state_r == RX_START) -> (bit_r == UD_BIT_START)) &&
    ((state_r == RX_DATA) -> (bit_r >= 4'd1 && bit_r <= UD_BIT_D7)) &&
    ((state_r == RX_STOP) -> (bit_r == UD_BIT_STOP)) &&
    ((state_r == RX_STOP_LOW) -> (bit_r >= UD_BIT_STOP)));
  // Data bits are taken only at a bit's sample clock.
  a_shift_at_sample :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !((state_r == RX_DATA) && sample) |=> $stable(
      shift_r
  ));
  // An entry lasts one clock; events are at least a bit time apart.
  a_entry_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |=> !o_valid);
  // A byte is taken only when the stop bit is sampled high.
  a_byte_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && (o_entry.kind == ENT_BYTE) |-> $past(
      state_r == RX_STOP && sample && rx_sync
  ));
  // A break is reported only after the line was low through bit 10's sample.
  a_break_low :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && (o_entry.kind == ENT_BREAK) |-> $past(
      state_r == RX_STOP_LOW && sample && (bit_r == UD_BIT_BREAK) && !rx_sync
  ));
  // No gap entry without a byte before it.
  a_gap_armed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && (o_entry.kind == ENT_GAP) |-> $past(
      gap_armed_r && state_r == RX_IDLE
  ));
`endif

endmodule
