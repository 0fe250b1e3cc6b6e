// Wishbone B4 classic protocol checker for a slave with one wait state:
// concurrent assertions on the bus plus request and response counters that
// the bench compares at the end of the run with report().
module rt_wb_checker (
    input logic        i_clk,
    input logic        i_rst_n,
    input logic        i_cyc,
    input logic        i_stb,
    input logic        i_we,
    input logic [11:2] i_adr,
    input logic [ 3:0] i_sel,
    input logic [31:0] i_dat_w,
    input logic [31:0] i_dat_r,
    input logic        i_ack,
    input logic        i_err
);

  logic strobe;
  logic resp;
  logic request;
  assign strobe  = i_cyc && i_stb;
  assign resp    = i_ack || i_err;
  // A request is a clock with CYC and STB high that carries no response.
  assign request = strobe && !resp;

  // Request bookkeeping, outside reset only.
  longint unsigned req_count;
  longint unsigned ack_count;
  longint unsigned err_count;
  longint unsigned abandon_count;
  longint unsigned reset_cut_count;
  longint unsigned missing_count;
  longint unsigned unexpected_count;
  logic            pending_r;

  // Plain always: the counters also start from the initial block.
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      if (pending_r) reset_cut_count <= reset_cut_count + 1;
      pending_r <= 1'b0;
    end else begin
      if (request) req_count <= req_count + 1;
      if (i_ack) ack_count <= ack_count + 1;
      if (i_err) err_count <= err_count + 1;
      if (pending_r) begin
        if (!strobe) abandon_count <= abandon_count + 1;
        else if (!resp) missing_count <= missing_count + 1;
      end else if (resp) begin
        unexpected_count <= unexpected_count + 1;
      end
      pending_r <= request;
    end
  end

  initial begin
    req_count = 0;
    ack_count = 0;
    err_count = 0;
    abandon_count = 0;
    reset_cut_count = 0;
    missing_count = 0;
    unexpected_count = 0;
    pending_r = 1'b0;
  end

  // Compares the counters; returns the number of problems found and prints
  // them. A request still waiting for its response at the call is one.
  function automatic int unsigned report();
    int unsigned problems;
    longint unsigned answered;
    problems = 0;
    answered = req_count - abandon_count - reset_cut_count;
    if (missing_count != 0) begin
      $display("rt_wb_checker: %0d request(s) got no response in the next clock", missing_count);
      problems++;
    end
    if (unexpected_count != 0) begin
      $display("rt_wb_checker: %0d response(s) without a request in the clock before",
               unexpected_count);
      problems++;
    end
    if (pending_r) begin
      $display("rt_wb_checker: a request is still waiting for its response");
      problems++;
    end
    if (ack_count + err_count != answered) begin
      $display("rt_wb_checker: %0d ACK + %0d ERR for %0d answered request(s)", ack_count,
               err_count, answered);
      problems++;
    end
    $display(
        "rt_wb_checker: %0d request(s), %0d ACK, %0d ERR, %0d abandoned, %0d cut by reset, %0d problem(s)",
        req_count, ack_count, err_count, abandon_count, reset_cut_count, problems);
    return problems;
  endfunction

  a_ack_err_excl :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_ack && i_err))
  else $error("rt_wb_checker: ACK and ERR together");

  a_resp_needs_strobe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) resp |-> strobe)
  else $error("rt_wb_checker: ACK or ERR while CYC or STB is low");

  // One wait state: the response comes in the clock after the request,
  // unless the master abandoned it by dropping CYC or STB.
  a_resp_next_clock :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) request |=> (resp || !strobe))
  else $error("rt_wb_checker: request without a response in the next clock");

  // Every response answers a request of the clock before: no second response
  // and none after an abandoned request.
  a_resp_has_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) resp |-> $past(request))
  else $error("rt_wb_checker: response without a request in the clock before");

  // The master holds its request until the response.
  a_master_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) request |=> !strobe || ($stable(
      i_we
  ) && $stable(
      i_adr
  ) && $stable(
      i_sel
  ) && (!i_we || $stable(
      i_dat_w
  ))))
  else $error("rt_wb_checker: master changed its request before the response");

  // Read data is known with ACK and zero with ERR.
  a_read_data_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_ack && !i_we) |-> !$isunknown(
      i_dat_r
  ))
  else $error("rt_wb_checker: read data unknown with ACK");

  a_read_err_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_err && !i_we) |-> i_dat_r == '0)
  else $error("rt_wb_checker: read data 0x%08h with ERR, expected 0", i_dat_r);

  a_resp_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_ack) && !$isunknown(i_err))
  else $error("rt_wb_checker: ACK or ERR unknown");

endmodule
