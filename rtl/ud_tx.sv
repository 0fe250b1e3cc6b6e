// ud_port transmitter: 8N1, LSB first, every bit CLK_DIV clocks; the next
// byte is taken in the last clock of a stop bit, so frames run back to back.
module ud_tx
  import ud_pkg::*;
#(
    parameter int unsigned CLK_DIV = 139
) (
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  logic       i_valid,
    input  logic [7:0] i_data,
    output logic       o_pop,
    output logic       o_tx
);

  if (CLK_DIV < UD_CLK_DIV_MIN || CLK_DIV > UD_CLK_DIV_MAX) begin : g_bad_clk_div
    $fatal(1, "ud_tx: CLK_DIV must be 16 to 65535, not %0d", CLK_DIV);
  end

  localparam logic [UD_CNT_W-1:0] CNT_LAST = UD_CNT_W'(CLK_DIV - 1);

  ud_tx_state_e                state_r;
  ud_tx_state_e                state_nxt;
  logic         [UD_CNT_W-1:0] cnt_r;
  logic         [UD_CNT_W-1:0] cnt_nxt;
  // Bit on the line: 0 start, 1 to 8 data, 9 stop.
  logic         [         3:0] bit_r;
  logic         [         3:0] bit_nxt;
  // Data bits still to send, LSB next; data, not reset.
  logic         [         7:0] shift_r;
  logic         [         7:0] shift_nxt;
  logic                        tx_r;
  logic                        tx_nxt;

  logic                        bit_end;
  logic                        frame_end;

  always_comb begin
    bit_end   = (state_r == TX_SEND) && (cnt_r == CNT_LAST);
    frame_end = bit_end && (bit_r == UD_BIT_STOP);
    // A byte is taken when idle, or in the last clock of a stop bit.
    o_pop     = i_valid && ((state_r == TX_IDLE) || frame_end);

    state_nxt = state_r;
    cnt_nxt   = cnt_r;
    bit_nxt   = bit_r;
    shift_nxt = shift_r;
    tx_nxt    = tx_r;
    if (o_pop) begin
      state_nxt = TX_SEND;
      cnt_nxt   = '0;
      bit_nxt   = UD_BIT_START;
      shift_nxt = i_data;
      tx_nxt    = 1'b0;
    end else if (frame_end || (state_r == TX_IDLE)) begin
      state_nxt = TX_IDLE;
      cnt_nxt   = '0;
      tx_nxt    = 1'b1;
    end else if (bit_end) begin
      cnt_nxt   = '0;
      bit_nxt   = bit_r + 1'b1;
      // After D7 comes the stop bit.
      tx_nxt    = (bit_r == UD_BIT_D7) ? 1'b1 : shift_r[0];
      shift_nxt = shift_r >> 1;
    end else begin
      cnt_nxt = cnt_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= TX_IDLE;
      cnt_r   <= '0;
      bit_r   <= UD_BIT_START;
      tx_r    <= 1'b1;
    end else begin
      state_r <= state_nxt;
      cnt_r   <= cnt_nxt;
      bit_r   <= bit_nxt;
      tx_r    <= tx_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    shift_r <= shift_nxt;
  end

  assign o_tx = tx_r;

`ifndef SYNTHESIS
  a_cnt_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cnt_r <= CNT_LAST);
  a_bit_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bit_r <= UD_BIT_STOP);
  a_idle_high :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (state_r == TX_IDLE) |-> o_tx);
  a_start_low :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == TX_SEND) && (bit_r == UD_BIT_START) |-> !o_tx);
  a_stop_high :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == TX_SEND) && (bit_r == UD_BIT_STOP) |-> o_tx);
  // o_tx changes only at a bit boundary: every bit is CLK_DIV clocks.
  a_bit_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == TX_SEND) && (cnt_r != CNT_LAST) |=> $stable(
      o_tx
  ));
  a_pop_when_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pop |-> i_valid && ((state_r == TX_IDLE) || frame_end));
`endif

endmodule
