// ud_port Wishbone B4 classic master: one single access per request, CYC and
// STB held until ACK, ERR or the no-answer timeout of WB_TIMEOUT clocks.
module ud_wb_master
  import ud_pkg::*;
#(
    parameter int unsigned WB_TIMEOUT = 256
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    // request from the command engine (one clock, master idle)
    input  logic                i_req,
    input  logic                i_req_we,
    input  logic [WB_ADR_W-1:0] i_req_adr,
    input  logic [WB_SEL_W-1:0] i_req_sel,
    input  logic [WB_DAT_W-1:0] i_req_dat,
    // Wishbone B4 classic master
    output logic                o_wb_cyc,
    output logic                o_wb_stb,
    output logic                o_wb_we,
    output logic [WB_ADR_W-1:0] o_wb_adr,
    output logic [WB_SEL_W-1:0] o_wb_sel,
    output logic [WB_DAT_W-1:0] o_wb_dat,
    input  logic                i_wb_ack,
    input  logic                i_wb_err,
    // end of the access, in its last CYC clock
    output logic                o_end,
    output logic                o_end_err,
    output logic                o_end_tmo
);

  if (WB_TIMEOUT < 1 || WB_TIMEOUT > UD_WB_TIMEOUT_MAX) begin : g_bad_timeout
    $fatal(1, "ud_wb_master: WB_TIMEOUT must be 1 to 65535, not %0d", WB_TIMEOUT);
  end

  localparam logic [UD_CNT_W-1:0] WAIT_LAST = UD_CNT_W'(WB_TIMEOUT - 1);

  ud_wbm_state_e                state_r;
  ud_wbm_state_e                state_nxt;
  // CYC clocks of the current access before this one.
  logic          [UD_CNT_W-1:0] wait_r;
  logic          [UD_CNT_W-1:0] wait_nxt;
  // The access's fields, loaded at its start; data, not reset.
  logic                         we_r;
  logic          [WB_ADR_W-1:0] adr_r;
  logic          [WB_SEL_W-1:0] sel_r;
  logic          [WB_DAT_W-1:0] dat_r;

  logic                         access;
  logic                         answered;
  logic                         tmo_hit;
  logic                         start;

  // CYC depends on the state alone, in its own statement, so a slave that
  // answers in the first CYC clock sees no loop through the end terms.
  assign access = (state_r == WBM_ACCESS);

  always_comb begin
    answered  = i_wb_ack || i_wb_err;
    tmo_hit   = access && !answered && (wait_r == WAIT_LAST);
    o_end     = access && (answered || tmo_hit);
    // ERR wins over a simultaneous ACK.
    o_end_err = access && i_wb_err;
    o_end_tmo = tmo_hit;
    start     = (state_r == WBM_IDLE) && i_req;

    state_nxt = state_r;
    wait_nxt  = wait_r;
    case (state_r)
      WBM_IDLE: begin
        if (i_req) begin
          state_nxt = WBM_ACCESS;
          wait_nxt  = '0;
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
    if (start) begin
      we_r  <= i_req_we;
      adr_r <= i_req_adr;
      sel_r <= i_req_sel;
      dat_r <= i_req_dat;
    end
  end

  assign o_wb_cyc = access;
  assign o_wb_stb = access;
  assign o_wb_we  = we_r;
  assign o_wb_adr = adr_r;
  assign o_wb_sel = sel_r;
  assign o_wb_dat = dat_r;

`ifndef SYNTHESIS
  a_cyc_stb :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wb_cyc == o_wb_stb);
  // CYC and STB are held until ACK, ERR or the timeout ...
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
  // One access at a time: a request comes only while the master is idle,
  // and an access starts only on a request.
  a_req_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req |-> !o_wb_cyc);
  a_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_wb_cyc |=> (o_wb_cyc == $past(
      i_req
  )));
  // The access's fields hold while CYC is high.
  a_fields_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wb_cyc && $past(
      o_wb_cyc
  ) |-> $stable(
      {o_wb_we, o_wb_adr, o_wb_sel, o_wb_dat}
  ));
  // CYC is high for at most WB_TIMEOUT clocks.
  a_wait_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wb_cyc |-> (wait_r <= WAIT_LAST));
`endif

endmodule
