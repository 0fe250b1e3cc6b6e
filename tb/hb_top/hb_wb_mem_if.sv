// Wishbone B4 classic slave memory model for the hb_bridge benches: per-access
// wait states, ERR and no answer (planned or random), an access log, and a
// protocol checker of the master side (CYC with STB, request held until the
// answer or until the master drops it).
interface hb_wb_mem_if
  import hb_top_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n
);
  // Master side (driven by the bench from the DUT) and slave side.
  logic                   cyc;
  logic                   stb;
  logic                   we;
  logic            [29:0] adr;
  logic            [ 3:0] sel;
  logic            [31:0] dat_w;
  logic            [31:0] dat_r;
  logic                   ack;
  logic                   err;

  // Knobs of the random answers; plans in plan_q are used first.
  int unsigned            max_wait;
  int unsigned            err_pct;
  int unsigned            none_pct;
  plan_t                  plan_q      [$];
  mem_access_t            log_q       [$];
  logic            [31:0] mem         [logic [29:0]];
  longint unsigned        clk_count;
  int unsigned            replan_req;
  int unsigned            replan_done;

  // State of the access in progress.
  bit                     in_xfer;
  plan_t                  cur_plan;
  plan_t                  next_plan;
  int unsigned            wait_cnt;
  mem_access_t            cur;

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
    return {word_adr[15:0], ~word_adr[15:0]} ^ {2'b00, word_adr} ^ 32'h5A3C_96E1;
  endfunction

  function automatic logic [31:0] peek(logic [29:0] word_adr);
    return mem.exists(word_adr) ? mem[word_adr] : fill_value(word_adr);
  endfunction

  function automatic void poke(logic [29:0] word_adr, logic [31:0] value, logic [3:0] lanes);
    logic [31:0] word = peek(word_adr);
    for (int b = 0; b < 4; b++) if (lanes[b]) word[8*b+:8] = value[8*b+:8];
    mem[word_adr] = word;
  endfunction

  task automatic clear();
    plan_q.delete();
    log_q.delete();
    mem.delete();
    max_wait = 0;
    err_pct  = 0;
    none_pct = 0;
    replan();
  endtask

  // Re-draw the plan of the next access: call after changing the knobs or
  // plan_q while the bus is idle; it takes effect at the next clock edge.
  task automatic replan();
    replan_req++;
  endtask

  initial begin
    clk_count = 0;
    replan_req = 0;
    replan_done = 0;
    in_xfer = 1'b0;
    wait_cnt = 0;
    clear();
  end

  // The plan of this clock's access: the one in progress, or the next one.
  plan_t act_plan;
  int unsigned act_cnt;
  always_comb begin
    act_plan = in_xfer ? cur_plan : next_plan;
    act_cnt  = in_xfer ? wait_cnt : 0;
    ack      = 1'b0;
    err      = 1'b0;
    if (cyc && stb && act_cnt == act_plan.waits) begin
      ack = act_plan.kind == ANS_ACK || act_plan.kind == ANS_BOTH;
      err = act_plan.kind == ANS_ERR || act_plan.kind == ANS_BOTH;
    end
    // Junk with ERR: the bridge must not pass it on.
    dat_r = (ack && !err && !we) ? peek(adr) : {adr[15:0], adr[29:14]} ^ 32'hC3A5_0F96;
  end

  always @(posedge i_clk) begin
    clk_count <= clk_count + 1;
    if (replan_done != replan_req && !(cyc && stb) && !in_xfer) begin
      replan_done = replan_req;
      next_plan <= draw_plan();
    end
    if (cyc && stb) begin
      if (!in_xfer) begin
        cur.we = we;
        cur.adr = adr;
        cur.sel = sel;
        cur.dat_w = dat_w;
        cur.start_clk = clk_count;
        cur_plan  <= next_plan;
        next_plan <= draw_plan();
      end
      if (ack || err) begin
        cur.result  = err ? ANS_ERR : ANS_ACK;
        cur.end_clk = clk_count;
        cur.dat_r   = dat_r;
        if (ack && !err && we) poke(adr, dat_w, sel);
        log_q.push_back(cur);
        in_xfer  <= 1'b0;
        wait_cnt <= 0;
      end else begin
        in_xfer  <= 1'b1;
        wait_cnt <= (in_xfer ? wait_cnt : 0) + 1;
      end
    end else if (in_xfer) begin
      // The master dropped the request without an answer.
      cur.result  = ANS_NONE;
      cur.end_clk = clk_count - 1;
      log_q.push_back(cur);
      in_xfer  <= 1'b0;
      wait_cnt <= 0;
    end
  end

  // Master-side protocol: STB only inside CYC, no unknown control after
  // reset, and an unanswered request held unchanged or dropped.
  logic request;
  assign request = cyc && stb && !ack && !err;

  a_stb_in_cyc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stb |-> cyc)
  else $error("hb_wb_mem: STB without CYC");

  a_ctrl_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(cyc) && !$isunknown(stb))
  else $error("hb_wb_mem: CYC or STB unknown");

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
  else $error("hb_wb_mem: request with unknown WE, ADR, SEL or write data");

  a_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) request |=> !(cyc && stb) || ($stable(
      we
  ) && $stable(
      adr
  ) && $stable(
      sel
  ) && (!we || $stable(
      dat_w
  ))))
  else $error("hb_wb_mem: master changed its request before the answer");

endinterface
