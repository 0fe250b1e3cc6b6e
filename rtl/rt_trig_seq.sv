// Trigger sequencer: a stage-A event arms stage B for a window of clocks, and
// only the stage-B events inside the window reach the Nth-event counter.
// With sequence mode off every stage-B event passes and nothing is armed.
module rt_trig_seq (
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_seq_en,
    input  logic [15:0] i_window,
    input  logic        i_take,
    input  logic        i_a_cyc,
    input  logic        i_a_trip,
    input  logic        i_b_cyc,
    input  logic        i_b_trip,
    output logic        o_cnt_cyc,
    output logic        o_cnt_trip,
    output logic        o_expired,
    output logic        o_armed
);

  localparam int unsigned WIN_W = $bits(i_window);
  localparam logic [WIN_W-1:0] WIN_LAST = WIN_W'(1);

  // armed_r: a stage-A event came in an earlier clock, not more than WINDOW
  // clocks ago, and the stage has taken events since; the window is open in
  // this clock if the stage takes events in it. left_r: the open clocks
  // left, this one included; unused with no window limit.
  logic             armed_r;
  logic             armed_nxt;
  logic [WIN_W-1:0] left_r;
  logic [WIN_W-1:0] left_nxt;
  logic             expired_r;
  logic             expired_nxt;

  logic             unlimited;
  logic             a_any;
  logic             last_open;

  always_comb begin
    unlimited  = i_window == '0;
    a_any      = i_seq_en && (i_a_cyc || i_a_trip);
    last_open  = armed_r && !unlimited && (left_r == WIN_LAST);

    // Records of one clock are taken in order: a stage-A cycle record opens
    // the window for the trip record behind it, and a stage-A record is never
    // also counted as a stage-B event.
    o_cnt_cyc  = i_seq_en ? (i_b_cyc && !i_a_cyc && o_armed) : i_b_cyc;
    o_cnt_trip = i_seq_en ? (i_b_trip && !i_a_trip && (o_armed || i_a_cyc)) : i_b_trip;

    // A stage-A event (re)starts the window from its own clock; the window
    // closes after its last clock, and whenever the stage takes no events.
    if (a_any) begin
      left_nxt = i_window;
    end else if (armed_r && !unlimited) begin
      left_nxt = left_r - WIN_LAST;
    end else begin
      left_nxt = left_r;
    end
    armed_nxt   = i_take && i_seq_en && (a_any || (armed_r && !last_open));
    // The window ran out with no new stage-A event: the count is cleared in
    // the next clock, before that clock's events are taken.
    expired_nxt = i_take && i_seq_en && last_open && !a_any;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      armed_r   <= 1'b0;
      left_r    <= '0;
      expired_r <= 1'b0;
    end else begin
      armed_r   <= armed_nxt;
      left_r    <= left_nxt;
      expired_r <= expired_nxt;
    end
  end

  // The window is open only in a clock the stage takes events: not in the ARM
  // clock, outside capture or once the trigger has fired.
  assign o_expired = expired_r;
  assign o_armed   = armed_r && i_take;

`ifndef SYNTHESIS
  // Nothing is armed, and nothing expires, with sequence mode off.
  a_off_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_seq_en |=> (!armed_r && !o_expired));
  // With sequence mode off every stage-B event is counted, and only those.
  a_off_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_seq_en |-> (o_cnt_cyc == i_b_cyc && o_cnt_trip == i_b_trip));
  // A counted event is a stage-B event that is not also a stage-A event, in
  // an open window or behind a stage-A cycle record of the same clock.
  a_cnt_cyc_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_seq_en && o_cnt_cyc) |-> (i_b_cyc && !i_a_cyc && o_armed));
  a_cnt_trip_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_seq_en && o_cnt_trip) |-> (i_b_trip && !i_a_trip && (o_armed || i_a_cyc)));
  // The window closes whenever the stage takes no events.
  a_no_take_closes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_take |=> (!armed_r && !o_expired));
  // A stage-A event always opens the window for the next clock.
  a_a_opens :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_take && a_any) |=> armed_r);
  // An open limited window has clocks left, and expiry finds it closed.
  a_left_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (armed_r && !unlimited) |-> (left_r != '0));
  a_expired_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_expired |-> !armed_r);
  // An unlimited window stays open while the stage takes events.
  a_unlimited_stays :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_armed && unlimited && i_seq_en) |=> armed_r);
`endif

endmodule
