// Formal wrapper of rt_wb_slave (doc/spec.rst, Wishbone slave): exactly one
// ACK or ERR per request and none outside a bus cycle. The master and the
// register-file responder are free inputs; checks read the unit's ports only.
module fv_wb_slave (
    input logic        i_clk,
    input logic        i_rst_n,
    input logic        i_wb_cyc,
    input logic        i_wb_stb,
    input logic        i_wb_we,
    input logic [11:2] i_wb_adr,
    input logic [ 3:0] i_wb_sel,
    input logic [31:0] i_wb_dat,
    input logic        i_req_err,
    input logic [31:0] i_req_rdata
);

  logic [31:0] wb_dat;
  logic        wb_ack;
  logic        wb_err;
  logic        req_valid;
  logic        req_we;
  logic [11:2] req_adr;
  logic        wr_valid;
  logic [11:2] wr_adr;
  logic [ 3:0] wr_sel;
  logic [31:0] wr_dat;

  rt_wb_slave u_dut (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_wb_cyc   (i_wb_cyc),
      .i_wb_stb   (i_wb_stb),
      .i_wb_we    (i_wb_we),
      .i_wb_adr   (i_wb_adr),
      .i_wb_sel   (i_wb_sel),
      .i_wb_dat   (i_wb_dat),
      .o_wb_dat   (wb_dat),
      .o_wb_ack   (wb_ack),
      .o_wb_err   (wb_err),
      .o_req_valid(req_valid),
      .o_req_we   (req_we),
      .o_req_adr  (req_adr),
      .i_req_err  (i_req_err),
      .i_req_rdata(i_req_rdata),
      .o_wr_valid (wr_valid),
      .o_wr_adr   (wr_adr),
      .o_wr_sel   (wr_sel),
      .o_wr_dat   (wr_dat)
  );

  // Formal-only initial values: every trace starts with a reset clock, and
  // prev_run_r is i_rst_n of the previous clock.
  logic first_clk_r = 1'b1;
  logic prev_run_r = 1'b0;
  always_ff @(posedge i_clk) begin
    first_clk_r <= 1'b0;
    prev_run_r  <= i_rst_n;
  end

  always_comb begin
    if (first_clk_r) begin
      assume (!i_rst_n);
    end
  end

  // A request, as the spec defines it: CYC and STB high and no response in
  // that clock. Its decision and write copies are kept for the next clock.
  logic strobe;
  logic resp;
  logic request;
  assign strobe  = i_wb_cyc && i_wb_stb;
  assign resp    = wb_ack || wb_err;
  assign request = strobe && !resp;

  logic        prev_req_r;
  logic        prev_req_err_r;
  logic        prev_req_we_r;
  logic [31:0] prev_req_rdata_r;
  logic [11:2] prev_req_adr_r;
  logic [ 3:0] prev_req_sel_r;
  logic [31:0] prev_req_dat_r;
  always_ff @(posedge i_clk) begin
    prev_req_r       <= request;
    prev_req_err_r   <= i_req_err;
    prev_req_we_r    <= i_wb_we;
    prev_req_rdata_r <= i_req_rdata;
    prev_req_adr_r   <= i_wb_adr;
    prev_req_sel_r   <= i_wb_sel;
    prev_req_dat_r   <= i_wb_dat;
  end

  // A request whose clock was a normal clock edge, so it must be answered.
  logic live_req;
  assign live_req = prev_run_r && prev_req_r;

  always_comb begin
    if (!first_clk_r) begin
      a_wb_ack_err_excl : assert (!(wb_ack && wb_err));
      a_wb_no_resp_idle : assert (strobe || !resp);
      // Answered in the next clock unless the master dropped STB or CYC ...
      a_wb_resp_next : assert (!(live_req && strobe) || resp);
      // ... and a response only for the request of the previous clock, which
      // makes it the only one: a response clock is never a request.
      a_wb_resp_has_req : assert (!resp || live_req);
      // The responder sees exactly the requests.
      a_wb_req_port : assert (req_valid == request);
      if (req_valid) begin
        a_wb_req_fields : assert ((req_we == i_wb_we) && (req_adr == i_wb_adr));
      end
      // ACK or ERR as the responder decided in the request clock.
      if (resp) begin
        a_wb_resp_kind : assert (wb_err == prev_req_err_r);
      end
      if (wb_err) begin
        a_wb_err_data_zero : assert (wb_dat == '0);
      end
      if (wb_ack && !prev_req_we_r) begin
        a_wb_read_data : assert (wb_dat == prev_req_rdata_r);
      end
      // Only an acknowledged write commits, with the request's fields.
      a_wb_wr_commit : assert (wr_valid == (wb_ack && prev_req_we_r));
      if (wr_valid) begin
        a_wb_wr_fields :
        assert ((wr_adr == prev_req_adr_r) && (wr_sel == prev_req_sel_r) &&
                               (wr_dat == prev_req_dat_r));
      end
      if (!prev_run_r) begin
        a_wb_reset_quiet : assert (!resp && !wr_valid);
      end
    end
  end

  // Reachability, for the cover task.
  logic prev_resp_r;
  always_ff @(posedge i_clk) begin
    prev_resp_r <= resp;
  end

  always_comb begin
    if (!first_clk_r && prev_run_r) begin
      c_ack_read : cover (wb_ack && !prev_req_we_r && (wb_dat != '0));
      c_ack_write : cover (wr_valid);
      c_err : cover (wb_err);
      c_abandoned : cover (prev_req_r && !strobe);
      c_back_to_back : cover (prev_resp_r && request);
    end
  end

endmodule
