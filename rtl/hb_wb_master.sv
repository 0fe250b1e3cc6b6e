// hb_bridge Wishbone B4 classic master: one single access per queue entry,
// CYC and STB held until ACK, ERR or the no-answer timeout.
module hb_wb_master
  import hb_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_start,
    input  hb_req_t                   i_head,
    output logic                      o_wb_cyc,
    output logic                      o_wb_stb,
    output logic                      o_wb_we,
    output logic    [   WB_ADR_W-1:0] o_wb_adr,
    output logic    [   WB_SEL_W-1:0] o_wb_sel,
    output logic    [   WB_DAT_W-1:0] o_wb_dat,
    input  logic                      i_wb_ack,
    input  logic                      i_wb_err,
    input  logic    [HB_TMO_IN_W-1:0] i_wb_timeout,
    output logic                      o_end,
    output logic                      o_end_err,
    output logic                      o_end_tmo
);

  hb_wbm_state_e                   state_r;
  hb_wbm_state_e                   state_nxt;
  // Wait clocks of the current access so far, and the timeout taken at its
  // start; both only looked at in ACCESS.
  logic          [   HB_TMO_W-1:0] wait_r;
  logic          [   HB_TMO_W-1:0] wait_nxt;
  logic          [HB_TMO_IN_W-1:0] tmo_r;
  logic          [HB_TMO_IN_W-1:0] tmo_nxt;

  logic                            access;
  logic                            answered;
  logic                            tmo_hit;

  // CYC depends on the state alone, and the end terms on the slave's answer:
  // each in a block of its own, so a slave that answers combinationally,
  // and the queue behind o_end, see no loop through the state logic.
  assign access = (state_r == WBM_ACCESS);

  always_comb begin
    answered  = i_wb_ack || i_wb_err;
    tmo_hit   = access && !answered && (wait_r == hb_tmo_eff(tmo_r));
    o_end     = access && (answered || tmo_hit);
    // ERR wins over a simultaneous ACK.
    o_end_err = access && i_wb_err;
    o_end_tmo = tmo_hit;
  end

  always_comb begin
    state_nxt = state_r;
    wait_nxt  = wait_r;
    tmo_nxt   = tmo_r;
    case (state_r)
      WBM_IDLE: begin
        if (i_start) begin
          state_nxt = WBM_ACCESS;
          wait_nxt  = '0;
          tmo_nxt   = i_wb_timeout;
        end
      end
      WBM_ACCESS: begin
        // CYC drops after every access, so accesses never run back to back.
        if (o_end) state_nxt = WBM_IDLE;
        else wait_nxt = wait_r + 1'b1;
      end
      default: state_nxt = WBM_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= WBM_IDLE;
      wait_r  <= '0;
    end else begin
      state_r <= state_nxt;
      wait_r  <= wait_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    tmo_r <= tmo_nxt;
  end

  assign o_wb_cyc = access;
  assign o_wb_stb = access;
  assign o_wb_we  = i_head.we;
  assign o_wb_adr = i_head.badr[31:2];
  assign o_wb_sel = i_head.sel;
  assign o_wb_dat = i_head.dat;

`ifndef SYNTHESIS
  a_cyc_stb :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wb_cyc == o_wb_stb);
  // CYC and STB are held until ACK, ERR or the timeout.
  a_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wb_cyc && !i_wb_ack && !i_wb_err && !tmo_hit |=> o_wb_cyc);
  // ... and dropped in the clock after the access ends.
  a_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_end |=> !o_wb_cyc);
  a_end_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_end || o_end_err || o_end_tmo) |-> o_wb_cyc);
  a_end_one_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_end_err && o_end_tmo));
  // An access starts only on request.
  a_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_wb_cyc |=> (o_wb_cyc == $past(
      i_start
  )));
  // An access has CYC high for at most T_eff + 1 clocks.
  a_wait_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wb_cyc |-> (wait_r <= hb_tmo_eff(
      tmo_r
  )));
  a_tmo_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wb_cyc && $past(
      o_wb_cyc
  ) |-> $stable(
      tmo_r
  ));
`endif

endmodule
