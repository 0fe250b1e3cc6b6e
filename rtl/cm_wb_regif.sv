// Wishbone B4 classic register-slave front end shared by the drive blocks:
// one registered ACK or ERR per request, in the clock after it; no bursts.
module cm_wb_regif (
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_wb_cyc,
    input  logic        i_wb_stb,
    input  logic        i_wb_we,
    input  logic [11:2] i_wb_adr,
    input  logic [ 3:0] i_wb_sel,
    input  logic [31:0] i_wb_dat,
    output logic [31:0] o_wb_dat,
    output logic        o_wb_ack,
    output logic        o_wb_err,
    output logic        o_req_valid,
    output logic        o_req_we,
    output logic [11:2] o_req_adr,
    output logic [ 3:0] o_req_sel,
    output logic [31:0] o_req_dat,
    input  logic        i_req_err,
    input  logic [31:0] i_req_rdata,
    output logic        o_wr_valid,
    output logic        o_rd_valid
);

  logic        strobe;
  logic        resp_pending;
  logic        ack_r;
  logic        ack_nxt;
  logic        err_r;
  logic        err_nxt;
  // Read data of the request clock; only shown with ACK, so not reset.
  logic [31:0] rdata_r;
  logic [31:0] rdata_nxt;

  // The response clock is never a new request, whether or not the master
  // still holds STB, so each strobe gets exactly one answer. The request
  // depends on the bus and the response flops alone, apart from the terms
  // that take the register file's decode, so no tool sees a loop through it.
  assign strobe       = i_wb_cyc && i_wb_stb;
  assign resp_pending = ack_r || err_r;
  assign o_req_valid  = strobe && !resp_pending;

  always_comb begin
    ack_nxt   = o_req_valid && !i_req_err;
    err_nxt   = o_req_valid && i_req_err;
    rdata_nxt = (ack_nxt && !i_wb_we) ? i_req_rdata : '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ack_r <= 1'b0;
      err_r <= 1'b0;
    end else begin
      ack_r <= ack_nxt;
      err_r <= err_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    rdata_r <= rdata_nxt;
  end

  assign o_req_we   = i_wb_we;
  assign o_req_adr  = i_wb_adr;
  assign o_req_sel  = i_wb_sel;
  assign o_req_dat  = i_wb_dat;

  // A write, or a read with side effects, takes effect in the request clock,
  // the same clock that decides ERR, so the decision and the effect cannot
  // see different state.
  assign o_wr_valid = o_req_valid && i_wb_we && !i_req_err;
  assign o_rd_valid = o_req_valid && !i_wb_we && !i_req_err;

  // A master that has dropped STB or CYC sees no response.
  assign o_wb_ack   = ack_r && strobe;
  assign o_wb_err   = err_r && strobe;
  assign o_wb_dat   = rdata_r;

`ifndef SYNTHESIS
  a_ack_err_excl :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_wb_ack && o_wb_err));
  a_no_resp_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_wb_cyc && i_wb_stb) |-> !(o_wb_ack || o_wb_err));
  // Never two responses in a row: one per strobe.
  a_one_resp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_wb_ack || o_wb_err) |=> !(o_wb_ack || o_wb_err));
  // A request is answered in the next clock unless the master abandons it.
  a_resp_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_req_valid |=> (o_wb_ack || o_wb_err || !(i_wb_cyc && i_wb_stb)));
  a_resp_has_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_wb_ack || o_wb_err) |-> $past(
      o_req_valid
  ));
  a_wr_not_err :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_valid |-> !i_req_err);
`endif

endmodule
