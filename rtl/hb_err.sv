// hb_bridge error unit: sticky cause bits, the address of the first error
// since the last clear, the saturating bad-cycle count and the interrupt.
module hb_err
  import hb_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_end,
    input  logic                    i_end_we,
    input  logic                    i_end_err,
    input  logic                    i_end_tmo,
    input  logic [            31:0] i_end_badr,
    input  logic                    i_bad,
    input  logic [            31:0] i_bad_badr,
    input  logic                    i_clr,
    output logic [  HB_CAUSE_W-1:0] o_cause,
    output logic [            31:0] o_addr,
    output logic [HB_BAD_CNT_W-1:0] o_bad_cycles,
    output logic                    o_irq
);

  localparam logic [HB_BAD_CNT_W-1:0] BAD_CNT_MAX = '1;

  logic [  HB_CAUSE_W-1:0] cause_r;
  logic [  HB_CAUSE_W-1:0] cause_nxt;
  logic [            31:0] addr_r;
  logic [            31:0] addr_nxt;
  logic [HB_BAD_CNT_W-1:0] bad_cnt_r;
  logic [HB_BAD_CNT_W-1:0] bad_cnt_nxt;
  logic                    irq_r;
  logic                    irq_nxt;

  logic [  HB_CAUSE_W-1:0] event_bits;
  logic                    end_fail;
  // The status as it stands after this clock's clear, before its events.
  logic [  HB_CAUSE_W-1:0] cause_kept;
  logic [            31:0] addr_kept;
  logic [HB_BAD_CNT_W-1:0] bad_cnt_kept;

  always_comb begin
    end_fail                       = i_end && (i_end_err || i_end_tmo);
    event_bits                     = '0;
    event_bits[HB_CAUSE_WR_ERR]    = i_end && i_end_err && i_end_we;
    event_bits[HB_CAUSE_RD_ERR]    = i_end && i_end_err && !i_end_we;
    event_bits[HB_CAUSE_TIMEOUT]   = i_end && i_end_tmo;
    event_bits[HB_CAUSE_BAD_CYCLE] = i_bad;

    // A clear takes effect first, so an event of the clear clock is kept.
    cause_kept                     = i_clr ? '0 : cause_r;
    addr_kept                      = i_clr ? '0 : addr_r;
    bad_cnt_kept                   = i_clr ? '0 : bad_cnt_r;

    cause_nxt                      = cause_kept | event_bits;
    addr_nxt                       = addr_kept;
    if (cause_kept == '0) begin
      // An access's host cycle is older than a bad cycle of the same clock.
      if (end_fail) addr_nxt = i_end_badr;
      else if (i_bad) addr_nxt = i_bad_badr;
    end
    bad_cnt_nxt = bad_cnt_kept;
    if (i_bad && (bad_cnt_kept != BAD_CNT_MAX)) bad_cnt_nxt = bad_cnt_kept + 1'b1;
    irq_nxt = (cause_nxt != '0);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cause_r   <= '0;
      addr_r    <= '0;
      bad_cnt_r <= '0;
      irq_r     <= 1'b0;
    end else begin
      cause_r   <= cause_nxt;
      addr_r    <= addr_nxt;
      bad_cnt_r <= bad_cnt_nxt;
      irq_r     <= irq_nxt;
    end
  end

  assign o_cause      = cause_r;
  assign o_addr       = addr_r;
  assign o_bad_cycles = bad_cnt_r;
  assign o_irq        = irq_r;

`ifndef SYNTHESIS
  a_irq_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_irq == (o_cause != '0));
  // Sticky: without a clear no cause bit falls.
  a_sticky :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_clr |=> ((o_cause & $past(
      o_cause
  )) == $past(
      o_cause
  )));
  // A cause bit is set only if it was kept or its event came.
  a_cause_by_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 1'b1 |=> ((o_cause & ~$past(
      cause_kept | event_bits
  )) == '0));
  // Every event sets its bit.
  a_event_sets :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 1'b1 |=> ((o_cause & $past(
      event_bits
  )) == $past(
      event_bits
  )));
  // The first error's address stays until a clear.
  a_addr_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_cause != '0) && !i_clr |=> $stable(
      o_addr
  ));
  // The count saturates and never wraps.
  a_count_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_clr |=> (o_bad_cycles == $past(
      o_bad_cycles
  )) || ((o_bad_cycles == $past(
      o_bad_cycles
  ) + 1'b1) && $past(
      i_bad
  )));
  a_count_sat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_bad_cycles == BAD_CNT_MAX) && !i_clr |=> (o_bad_cycles == BAD_CNT_MAX));
`endif

endmodule
