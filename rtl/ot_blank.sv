// ot_trip leading-edge blanking: one window per i_blank input, each a count
// of the clocks it still has to run, and the hold flop the filters see.
module ot_blank
  import ot_pkg::*;
#(
    parameter int unsigned BLANK_N = 3
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic [BLANK_N-1:0]             i_blank,
    input  logic [BLANK_N-1:0][OT_F_W-1:0] i_len,
    output logic [BLANK_N-1:0]             o_hold
);

  logic [BLANK_N-1:0][OT_F_W-1:0] rem_r;
  logic [BLANK_N-1:0][OT_F_W-1:0] rem_nxt;
  logic [BLANK_N-1:0][OT_F_W-1:0] rem_dec;
  logic [BLANK_N-1:0]             hold_r;
  logic [BLANK_N-1:0]             hold_nxt;

  always_comb begin
    for (int w = 0; w < BLANK_N; w++) begin
      rem_dec[w]  = (rem_r[w] == '0) ? '0 : rem_r[w] - 1'b1;
      // A restart never shortens an open window: the longer of the two runs.
      rem_nxt[w]  = (i_blank[w] && (i_len[w] > rem_dec[w])) ? i_len[w] : rem_dec[w];
      // The hold lags the count by one clock, so that a pulse in clock t
      // blanks the pin samples of clocks t onwards, which reach the filter
      // two synchronizer clocks later.
      hold_nxt[w] = (rem_r[w] != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rem_r  <= '0;
      hold_r <= '0;
    end else begin
      rem_r  <= rem_nxt;
      hold_r <= hold_nxt;
    end
  end

  assign o_hold = hold_r;

`ifndef SYNTHESIS
  for (genvar w = 0; w < BLANK_N; w++) begin : g_assert
    a_hold_follows :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 1'b1 |=> (o_hold[w] == ($past(
        rem_r[w]
    ) != '0)));
    // A pulse opens the window for its full length.
    a_pulse_opens :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_blank[w] |=> (rem_r[w] >= $past(
        i_len[w]
    )));
    // Without a pulse the count only runs down, one a clock, to zero.
    a_count_down :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_blank[w] |=> (rem_r[w] == (($past(
        rem_r[w]
    ) == '0) ? '0 : $past(
        rem_r[w]
    ) - 1'b1)));
    // A restart never shortens an open window.
    a_never_shorter :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (rem_r[w] != '0) |=> (rem_r[w] == $past(
        rem_r[w]
    ) - 1'b1) || (rem_r[w] >= $past(
        rem_r[w]
    )));
  end
`endif

endmodule
