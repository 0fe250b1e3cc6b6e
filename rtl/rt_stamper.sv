// Stamper: gives each record its delta, the clocks since the previous
// record's stamping clock, and adds the TS_WRAP marker on overflow.
module rt_stamper
  import rt_pkg::*;
#(
    parameter int unsigned TS_W = 16
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_arm,
    input  logic              i_capturing,
    input  logic [ SRC_N-1:0] i_valid,
    input  rec_t [ SRC_N-1:0] i_rec,
    output logic [SLOT_N-1:0] o_valid,
    output rec_t [SLOT_N-1:0] o_rec
);

  localparam logic [TS_W-1:0] TS_ONE = TS_W'(1);
  localparam logic [TS_W-1:0] TS_MAX = {TS_W{1'b1}};

  // Clocks since the last reference event (ARM or a stamped record). It
  // never goes below 1, so the first record of a clock always has a nonzero
  // delta; reset loads the same value as ARM.
  logic [TS_W-1:0] ts_r;
  logic [TS_W-1:0] ts_nxt;

  logic any_valid;
  logic wrap;
  logic valid_before;

  assign any_valid = |i_valid;
  // The marker only fills a clock that has no record of its own.
  assign wrap = !i_arm && i_capturing && !any_valid && (ts_r == TS_MAX);

  // Records of one clock are stamped in slot order: only the first valid
  // slot carries the elapsed time, later ones are 0 clocks after it.
  always_comb begin
    valid_before = 1'b0;
    for (int unsigned src = 0; src < SRC_N; src++) begin
      o_valid[src] = i_valid[src] && !i_arm;
      o_rec[src] = i_rec[src];
      o_rec[src].delta = '0;
      if (!valid_before) begin
        o_rec[src].delta[TS_W-1:0] = ts_r;
      end
      valid_before = valid_before || i_valid[src];
    end
    o_valid[SLOT_TS_WRAP] = wrap;
    o_rec[SLOT_TS_WRAP] = '0;
    o_rec[SLOT_TS_WRAP].kind = KIND_TS_WRAP;
    o_rec[SLOT_TS_WRAP].delta[TS_W-1:0] = TS_MAX;
  end

  always_comb begin
    if (i_arm || any_valid || wrap) begin
      ts_nxt = TS_ONE;
    end else if (i_capturing) begin
      ts_nxt = ts_r + TS_ONE;
    end else begin
      ts_nxt = ts_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ts_r <= TS_ONE;
    end else begin
      ts_r <= ts_nxt;
    end
  end

  // The input delta field is overwritten here; the upstream value is unused.
  logic unused_rec_delta;
  always_comb begin
    unused_rec_delta = 1'b0;
    for (int unsigned src = 0; src < SRC_N; src++) begin
      unused_rec_delta = unused_rec_delta ^ (^i_rec[src].delta);
    end
  end

`ifndef SYNTHESIS
  logic [SLOT_N-1:0] slot_nonzero;
  always_comb begin
    for (int unsigned slot = 0; slot < SLOT_N; slot++) begin
      slot_nonzero[slot] = o_valid[slot] && (o_rec[slot].delta != '0);
    end
  end

  // At most one record of a clock carries the elapsed time.
  a_one_nonzero_delta :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(slot_nonzero));
  // The marker never shares its clock with another record.
  a_marker_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid[SLOT_TS_WRAP] |-> (o_valid[SRC_N-1:0] == '0));
  // Nothing is stamped in the ARM clock.
  a_arm_drops :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_arm |-> (o_valid == '0));
  // ts stays within 1 to 2^TS_W - 1: from the top it holds or reloads,
  // never wraps to 0.
  a_ts_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ts_r != '0);
  a_ts_no_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (ts_r == TS_MAX) |=> (ts_r == TS_MAX || ts_r == TS_ONE));
`endif

endmodule
