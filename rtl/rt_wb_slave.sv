// Wishbone B4 classic slave protocol: one registered ACK or ERR per request,
// in the clock after it is seen, gated by CYC and STB; no pipelining, no bursts.
module rt_wb_slave (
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
    input  logic        i_req_err,
    input  logic [31:0] i_req_rdata,
    output logic        o_wr_valid,
    output logic [11:2] o_wr_adr,
    output logic [ 3:0] o_wr_sel,
    output logic [31:0] o_wr_dat
);

  logic        strobe;
  logic        resp_pending;

  // Registered response of the request clock.
  logic        ack_r;
  logic        ack_nxt;
  logic        err_r;
  logic        err_nxt;
  logic [31:0] rdata_r;
  logic [31:0] rdata_nxt;

  // Write copies of the request clock; qualified by ack_r, so not reset.
  logic        we_r;
  logic        we_nxt;
  logic [11:2] adr_r;
  logic [11:2] adr_nxt;
  logic [ 3:0] sel_r;
  logic [ 3:0] sel_nxt;
  logic [31:0] dat_r;
  logic [31:0] dat_nxt;

  always_comb begin
    strobe       = i_wb_cyc && i_wb_stb;
    // The clock that shows a response is never a new request, whether or not
    // the master still holds STB.
    resp_pending = ack_r || err_r;
    o_req_valid  = strobe && !resp_pending;

    ack_nxt      = o_req_valid && !i_req_err;
    err_nxt      = o_req_valid && i_req_err;
    rdata_nxt    = ack_nxt ? i_req_rdata : '0;

    we_nxt       = we_r;
    adr_nxt      = adr_r;
    sel_nxt      = sel_r;
    dat_nxt      = dat_r;
    if (o_req_valid) begin
      we_nxt  = i_wb_we;
      adr_nxt = i_wb_adr;
      sel_nxt = i_wb_sel;
      dat_nxt = i_wb_dat;
    end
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
    we_r    <= we_nxt;
    adr_r   <= adr_nxt;
    sel_r   <= sel_nxt;
    dat_r   <= dat_nxt;
  end

  assign o_req_we   = i_wb_we;
  assign o_req_adr  = i_wb_adr;

  // A master that has dropped STB or CYC sees no response, and its write is
  // abandoned.
  assign o_wb_ack   = ack_r && strobe;
  assign o_wb_err   = err_r && strobe;
  assign o_wb_dat   = rdata_r;

  // The write commits at the end of its ACK clock.
  assign o_wr_valid = ack_r && we_r && strobe;
  assign o_wr_adr   = adr_r;
  assign o_wr_sel   = sel_r;
  assign o_wr_dat   = dat_r;

`ifndef SYNTHESIS
  a_ack_err_excl :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_wb_ack && o_wb_err));
  a_no_resp_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_wb_cyc && i_wb_stb) |-> !(o_wb_ack || o_wb_err));
  // At most one response per request: never two clocks in a row.
  a_one_resp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_wb_ack || o_wb_err) |=> !(o_wb_ack || o_wb_err));
  // A request is answered in the next clock unless the master abandons it.
  a_resp_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_req_valid |=> (o_wb_ack || o_wb_err || !(i_wb_cyc && i_wb_stb)));
  // A response always follows a request.
  a_resp_has_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_wb_ack || o_wb_err) |-> $past(
      o_req_valid
  ));
  // Only an acknowledged write request commits.
  a_wr_acked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_valid |-> (o_wb_ack && $past(
      o_req_valid && i_wb_we
  )));
`endif

endmodule
