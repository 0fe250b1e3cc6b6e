// Wishbone B4 classic slave memory model of the ud_port benches: per-access
// wait states, ERR and no answer (planned or random), an access log, and the
// master-side protocol checks (STB only with CYC, one request held unchanged
// until its answer or dropped, no second request in an answer clock).
interface ud_wb_mem_if
  import ud_line_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n
);
  logic cyc;
  logic stb;
  logic we;
  logic [29:0] adr;
  logic [3:0] sel;
  logic [31:0] dat_w;
  logic [31:0] dat_r;
  logic ack;
  logic err;

  // Knobs of the random answers; plans in plan_q are used first.
  int unsigned max_wait;
  int unsigned err_pct;
  int unsigned none_pct;
  plan_t plan_q[$];
  mem_access_t log_q[$];
  logic [31:0] mem[logic [29:0]];
  longint unsigned clk_count;
  int unsigned n_access;
  int unsigned n_protocol;  // protocol problems seen
  int unsigned most_waits;  // most wait states of an answered access
  longint unsigned longest_req;  // most clocks of one request, answered or dropped

  bit in_xfer;
  plan_t cur_plan;
  int unsigned wait_cnt;
  mem_access_t cur;

  function automatic plan_t draw_plan();
    plan_t plan;
    int unsigned roll;
    if (plan_q.size() > 0) return plan_q.pop_front();
    roll = $urandom_range(99);
    plan.waits = $urandom_range(max_wait);
    if (roll < none_pct) plan.kind = ANS_NONE;
    else if (roll < none_pct + err_pct) plan.kind = ANS_ERR;
    else plan.kind = ANS_ACK;
    return plan;
  endfunction

  // Read data of a word never written: a fixed function of the address.
  function automatic logic [31:0] fill_value(logic [29:0] word_adr);
    return {word_adr[15:0], ~word_adr[15:0]} ^ {2'b00, word_adr} ^ 32'h6B1D_0C57;
  endfunction

  function automatic logic [31:0] peek(logic [29:0] word_adr);
    return mem.exists(word_adr) ? mem[word_adr] : fill_value(word_adr);
  endfunction

  function automatic void poke(logic [29:0] word_adr, logic [31:0] value, logic [3:0] lanes);
    logic [31:0] word = peek(word_adr);
    for (int b = 0; b < 4; b++) if (lanes[b]) word[8*b+:8] = value[8*b+:8];
    mem[word_adr] = word;
  endfunction

  function automatic void clear();
    plan_q.delete();
    log_q.delete();
    mem.delete();
    max_wait = 0;
    err_pct  = 0;
    none_pct = 0;
  endfunction

  initial begin
    clk_count = 0;
    in_xfer = 1'b0;
    wait_cnt = 0;
    n_access = 0;
    n_protocol = 0;
    most_waits = 0;
    longest_req = 0;
    clear();
  end

  // The answer of this clock: ACK or ERR in the clock where the access has
  // waited its planned wait states. The plan of a new request is drawn in
  // its first clock.
  plan_t act_plan;
  always_comb begin
    act_plan = cur_plan;
    ack = 1'b0;
    err = 1'b0;
    if (cyc && stb && in_xfer && wait_cnt == act_plan.waits) begin
      ack = act_plan.kind == ANS_ACK || act_plan.kind == ANS_BOTH;
      err = act_plan.kind == ANS_ERR || act_plan.kind == ANS_BOTH;
    end
    // Junk with ERR or outside an answer: the port must not use it.
    dat_r = (ack && !err && !we) ? peek(adr) : {adr[13:0], adr[29:12]} ^ 32'hA5C3_F069;
  end

  // State that the answer decodes changes by nonblocking assignment, after
  // the port has sampled ACK and ERR at this edge.
  always @(posedge i_clk) begin
    clk_count <= clk_count + 1;
    if (in_xfer) begin
      if (!i_rst_n || !(cyc && stb)) begin
        // The master dropped the request without an answer (a timeout, or
        // a reset of the port).
        cur.result  = ANS_NONE;
        cur.end_clk = clk_count - 1;
        cur.dat_r   = '0;
        if (clk_count - cur.start_clk > longest_req) longest_req = clk_count - cur.start_clk;
        log_q.push_back(cur);
        n_access++;
        in_xfer <= 1'b0;
      end else if (ack || err) begin
        cur.result  = (ack && err) ? ANS_BOTH : (err ? ANS_ERR : ANS_ACK);
        cur.end_clk = clk_count;
        cur.dat_r   = dat_r;
        if (ack && !err && we) poke(adr, dat_w, sel);
        if (wait_cnt > most_waits) most_waits = wait_cnt;
        if (clk_count + 1 - cur.start_clk > longest_req)
          longest_req = clk_count + 1 - cur.start_clk;
        log_q.push_back(cur);
        n_access++;
        in_xfer <= 1'b0;
      end else begin
        if (we !== cur.we || adr !== cur.adr || sel !== cur.sel || (cur.we && dat_w !== cur.dat_w)) begin
          n_protocol++;
          $error("ud_wb_mem: master changed its request before the answer");
        end
        wait_cnt <= wait_cnt + 1;
      end
    end
  end

  // A request starts in the first clock that shows CYC and STB (the port's
  // outputs come from flops, settled by the falling edge); its plan is drawn
  // then, so that a plan of 0 wait states answers in that clock.
  always @(negedge i_clk) begin
    if (cyc === 1'b1 && stb === 1'b1 && !in_xfer) begin
      cur_plan = draw_plan();
      cur.plan = cur_plan;
      cur.we = we;
      cur.adr = adr;
      cur.sel = sel;
      cur.dat_w = dat_w;
      cur.start_clk = clk_count;
      wait_cnt = 0;
      in_xfer = 1'b1;
    end
  end

  a_stb_in_cyc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stb |-> cyc)
  else $error("ud_wb_mem: STB without CYC");

  a_ctrl_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(cyc) && !$isunknown(stb))
  else $error("ud_wb_mem: CYC or STB unknown");

  a_req_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (cyc && stb) |-> (!$isunknown(
      we
  ) && !$isunknown(
      adr
  ) && !$isunknown(
      sel
  ) && (!we || !$isunknown(
      dat_w
  ))))
  else $error("ud_wb_mem: request with unknown WE, ADR, SEL or write data");

endinterface
