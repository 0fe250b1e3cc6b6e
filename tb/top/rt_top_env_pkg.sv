// Top-level test environment of ribbon_trace: the checks, the scoreboard,
// the directed cases, the target measurements and the random rounds, as one
// class driving the bench through its interfaces.
package rt_top_env_pkg;
  /* verilator tracing_off */
  import rt_top_pkg::*;

  class top_env #(
      int unsigned DATA_W = 16,
      int unsigned ADDR_W = 4,
      int unsigned DEPTH  = 64,
      int unsigned TS_W   = 16,
      int unsigned TCNT_W = 8
  );
    localparam int unsigned LANES = DATA_W / 8;
    localparam int unsigned WCNT_W = (TCNT_W > WCNT_FLOOR) ? TCNT_W : WCNT_FLOOR;
    localparam int unsigned TMAX = (1 << TCNT_W) - 1;
    localparam int unsigned WMAX = (1 << WCNT_W) - 1;
    localparam int unsigned TSMAX = (1 << TS_W) - 1;
    localparam logic [31:0] DMASK = (DATA_W == 32) ? 32'hFFFF_FFFF : ((32'h1 << DATA_W) - 1);
    localparam logic [31:0] AMASK = (32'h1 << ADDR_W) - 1;
    localparam logic [3:0] LMASK = (4'h1 << LANES) - 1;
    localparam int unsigned ERROR_STOP = 40;

    typedef top_model#(DATA_W, ADDR_W, DEPTH, TS_W, TCNT_W) model_t;

    virtual hbus_host_if #(
        .ADDR_W(16),
        .DATA_W(32)
    ) host;
    virtual rt_target_if tgt;
    virtual rt_wb_if wb;
    virtual rt_trip_if trp;
    virtual rt_ctl_if ctl;

    function new(
    virtual hbus_host_if #(
        .ADDR_W(16),
        .DATA_W(32)
    ) host_vif,
                 virtual rt_target_if tgt_vif, virtual rt_wb_if wb_vif, virtual rt_trip_if trip_vif,
                 virtual rt_ctl_if ctl_vif);
      host = host_vif;
      tgt = tgt_vif;
      wb = wb_vif;
      trp = trip_vif;
      ctl = ctl_vif;
      mdl = new();
      n_checks = 0;
      n_clock_checks = 0;
      n_fail = 0;
      host_go = 1'b0;
      trip_go = 1'b0;
      host_paused = 1'b1;
      trip_paused = 1'b1;
      new_addr = 1'b0;
      cur_l_to = 64;
      last_addr = 0;
      ctrl_latency = 0;
      arm_clock = 0;
      n_stops = 0;
      n_resets = 0;
      n_arms = 0;
      verbose = $test$plusargs("verbose");
      trace_from = 0;
      trace_to = 0;
      void'($value$plusargs("trace_from=%d", trace_from));
      void'($value$plusargs("trace_to=%d", trace_to));
    endfunction

    // ------------------------------------------------------------ checking
    model_t          mdl;
    int unsigned     n_checks;  // record, register and status comparisons
    longint unsigned n_clock_checks;  // clocks whose outputs were compared
    int unsigned     n_fail;
    string           test_name;
    // +verbose prints every record read back; +trace_from=N +trace_to=M add
    // the pins and the pipeline valid bits of the clocks in between.
    bit              verbose;
    longint unsigned trace_from;
    longint unsigned trace_to;

    function void fail(string what);
      n_fail++;
      $error("%s", what);
      // Stop early, but through the normal verdict so the run still reports.
      if (n_fail >= ERROR_STOP) begin
        $display("TEST FAILED: %s, stopped after %0d mismatches", test_name, n_fail);
        $finish;
      end
    endfunction

    function void chk(bit ok, string what);
      n_checks++;
      if (!ok) fail(what);
    endfunction

    // ------------------------------------------------------------- utilities
    function longint unsigned now();
      return mdl.clk;  // right after a rising edge: the clock that edge starts
    endfunction

    task clocks(input int unsigned n);
      repeat (n) @(posedge ctl.clk);
    endtask

    task wait_until(input longint unsigned edge_no);
      if (now() > edge_no)
        fail($sformatf("schedule: clock %0d already passed (now %0d)", edge_no, now()));
      while (now() < edge_no) @(posedge ctl.clk);
    endtask

    task do_reset(input int unsigned n);
      @(posedge ctl.clk);
      #2 ctl.rst_n = 1'b0;
      repeat (n) @(posedge ctl.clk);
      #2 ctl.rst_n = 1'b1;
      @(posedge ctl.clk);
    endtask

    task wr(input logic [11:0] a, input logic [31:0] d, input logic [3:0] sel = 4'hF,
            input bit exp_err = 1'b0);
      logic err;
      wb.wb_write(a, d, sel, err);
      chk(err == exp_err, $sformatf(
          "write 0x%03h = 0x%08h sel %b: %s, expected %s",
          a,
          d,
          sel,
          err ? "ERR" : "ACK",
          exp_err ? "ERR" : "ACK"
          ));
    endtask

    task rd(input logic [11:0] a, output logic [31:0] d, input bit exp_err = 1'b0);
      logic err;
      wb.wb_read(a, d, err);
      chk(err == exp_err, $sformatf(
          "read 0x%03h: %s, expected %s", a, err ? "ERR" : "ACK", exp_err ? "ERR" : "ACK"));
      if (err) chk(d == 0, $sformatf("read 0x%03h: data 0x%08h with ERR, expected 0", a, d));
    endtask

    // A read checked against a value written down from doc/spec.rst.
    task rd_expect(input logic [11:0] a, input logic [31:0] exp,
                   input logic [31:0] mask = 32'hFFFF_FFFF);
      logic [31:0] d;
      rd(a, d);
      chk((d & mask) == (exp & mask), $sformatf(
          "read 0x%03h: 0x%08h, expected 0x%08h (mask 0x%08h)", a, d, exp, mask));
    endtask

    longint unsigned arm_clock;  // ARM pulse clock a: the clock after the ACK clock

    task arm();
      wr(A_CTRL, CTRL_ARM);
      n_arms++;
      arm_clock = wb.last_resp_clk + 1;
      chk(mdl.arm_clk == arm_clock, $sformatf(
          "ARM pulse clock: model %0d, ACK clock + 1 = %0d", mdl.arm_clk, arm_clock));
      chk(mdl.cstate == S_PRE, "ARM did not enter PRE in the model");
    endtask

    task stop();
      wr(A_CTRL, CTRL_STOP);
      n_stops++;
    endtask

    task force_trigger();
      wr(A_CTRL, CTRL_FORCE);
    endtask

    // Trigger setup; the writes are refused while capturing, so call between
    // captures.
    task trig_setup(input logic [31:0] tc, input logic [31:0] amask, input logic [31:0] aval,
                    input logic [31:0] dmask, input logic [31:0] dval, input logic [31:0] vmask,
                    input int unsigned pre);
      wr(A_TRIG_CTRL, tc);
      wr(A_TRIG_ADDR_MASK, amask);
      wr(A_TRIG_ADDR_VAL, aval);
      wr(A_TRIG_DATA_MASK, dmask);
      wr(A_TRIG_DATA_VAL, dval);
      wr(A_TRIG_VIOL_MASK, vmask);
      wr(A_PRE_DEPTH, pre);
    endtask

    // Sequence mode and stage A (SEQ_CTRL, TRIGA_*); locked while capturing.
    task seq_setup(input bit en, input int unsigned window, input logic [31:0] ta,
                   input logic [31:0] amask, input logic [31:0] aval, input logic [31:0] dmask,
                   input logic [31:0] dval, input logic [31:0] vmask);
      wr(A_SEQ_CTRL, (32'(window) << SEQ_WINDOW_LSB) | (en ? SEQ_EN : 32'h0));
      wr(A_TRIGA_CTRL, ta);
      wr(A_TRIGA_ADDR_MASK, amask);
      wr(A_TRIGA_ADDR_VAL, aval);
      wr(A_TRIGA_DATA_MASK, dmask);
      wr(A_TRIGA_DATA_VAL, dval);
      wr(A_TRIGA_VIOL_MASK, vmask);
    endtask

    // Post-trigger stop count (POST_COUNT).
    bit cur_post_en;
    int unsigned cur_post_n;
    task post_setup(input bit en, input int unsigned count);
      wr(A_POST_COUNT, (32'(count) << POST_COUNT_LSB) | (en ? POST_EN : 32'h0));
      cur_post_en = en;
      cur_post_n  = count;
    endtask

    // Records kept after the trigger record (doc/spec.rst, Capture control):
    // the room left, or with the stop count enabled the smaller of the two.
    function int unsigned post_after(int unsigned pre);
      int unsigned room = DEPTH - 1 - pre;
      return (cur_post_en && cur_post_n < room) ? cur_post_n : room;
    endfunction

    // The target measurements run with sequence mode and the stop count off,
    // then again with each on (+seq=1, +post=1).
    bit tgt_seq;
    bit tgt_post;
    function string mode_str();
      string seq_s = "off";
      string post_s = "off";
      if (tgt_seq) seq_s = "on";
      if (tgt_post) post_s = $sformatf("on(%0d)", cur_post_n);
      return {" seq=", seq_s, " post=", post_s};
    endfunction

    // Sequence mode for the targets: stage A on cycles at address 0, no
    // window limit. The target cases run address i in cycle i, so cycle 0
    // arms stage B; their trigger cycles never have address 0 (a stage-A
    // record is not counted as a B event).
    task seq_addr0_a();
      seq_setup(1'b1, 0, TC_SRC_CYCLE | TC_KIND_RD | TC_KIND_WR, AMASK, 0, 0, 0, 32'h1FF);
    endtask

    task limits_setup(input int unsigned las, input int unsigned lcs, input int unsigned lst,
                      input int unsigned lhold, input int unsigned lto);
      wr(A_LIMIT_AS, las);
      wr(A_LIMIT_CS, lcs);
      wr(A_LIMIT_ST, lst);
      wr(A_LIMIT_HOLD, lhold);
      wr(A_LIMIT_TIMEOUT, lto);
    endtask

    function logic [31:0] count_n(int unsigned n);
      return 32'(n) << TC_COUNT_LSB;
    endfunction

    // Data values unique over 256 consecutive indices at every DATA_W.
    function logic [31:0] uid(int unsigned i);
      return (32'(i) * 32'h9E37_79B1 + 32'h0000_005A) & DMASK;
    endfunction

    function host_cycle mk(bit write, int unsigned a, logic [31:0] d);
      host_cycle c = new();
      c.nominal(write, 16'(a), d);
      return c;
    endfunction

    // One cycle of the host, with the target's wait states and read data.
    // Checks the host model itself: it saw the target's wait states, and a
    // read took the target's data at the end of its strobe.
    task bus_cycle(input host_cycle c);
      tgt.set_cycle(c.wait_w, c.data, c.t_st, c.data_jitter);
      host.run_cycle(c);
      if (!c.cs_only && c.t_st > 0) begin
        chk(c.waits_seen == c.wait_w, $sformatf(
            "host model: %0d wait states seen, the target gave %0d (%s)",
            c.waits_seen,
            c.wait_w,
            c.sprint()
            ));
        if (!c.is_write)
          chk((c.rdata & DMASK) == (c.data & DMASK), $sformatf(
              "host model: read data %h, the target drove %h (%s)", c.rdata, c.data, c.sprint()));
      end
    endtask

    // Clocks a cycle takes from the call to its finish sample.
    function int unsigned cyc_len(host_cycle c);
      return host.cycle_len(c, c.wait_w);
    endfunction

    task run(input host_cycle cs[$]);
      foreach (cs[i]) bus_cycle(cs[i]);
    endtask

    // Idle bus long enough for every record in flight to reach the buffer.
    task settle(input int unsigned n = 12);
      host.idle(n);
    endtask

    // ---------------------------------------------------------- scoreboard
    // Every field of a record against its expected value.
    function void cmp_fields(string where, trec_t got, trec_t exp);
      chk(got.kind == exp.kind, $sformatf(
          "%s kind %s, expected %s", where, kind_name(got.kind), kind_name(exp.kind)));
      chk(got.mark == exp.mark, $sformatf("%s mark %b, expected %b", where, got.mark, exp.mark));
      chk(got.be == exp.be, $sformatf("%s be %h, expected %h", where, got.be, exp.be));
      chk(got.addr == exp.addr, $sformatf("%s addr %h, expected %h", where, got.addr, exp.addr));
      chk(got.data == exp.data, $sformatf("%s data %h, expected %h", where, got.data, exp.data));
      chk(got.viol == exp.viol, $sformatf("%s viol %03h, expected %03h", where, got.viol, exp.viol
          ));
      chk(got.delta == exp.delta, $sformatf(
          "%s delta %0d, expected %0d", where, got.delta, exp.delta));
    endfunction

    // A record read through the window against the model's, and the
    // window's unused bits.
    function void cmp_rec(string tag, int unsigned i, trec_t got, trec_t exp, logic [31:0] w[4]);
      string where = $sformatf("%s record %0d", tag, i);
      cmp_fields(where, got, exp);
      chk(w[1][30:27] == 0 && w[1][23:20] == 0 && w[2][31:24] == 0 && w[3][31:9] == 0, $sformatf(
          "%s unused window bits set: %h %h %h", where, w[1], w[2], w[3]));
    endfunction

    // Reads STATUS and every held record, all four words, and compares each
    // field with the reference model; the first index at held must give ERR.
    task readout(input string tag, output trec_t got[$]);
      logic [31:0] st;
      logic [31:0] w[4];
      trec_t exp[$];
      int unsigned n_held;
      got.delete();
      rd(A_STATUS, st);
      mdl.held_records(exp);
      chk(st[2:0] == mdl.cstate, $sformatf(
          "%s STATUS state %0d, expected %0d", tag, st[2:0], mdl.cstate));
      chk(st[3] == mdl.triggered, $sformatf(
          "%s STATUS TRIGGERED %b, expected %b", tag, st[3], mdl.triggered));
      n_held = st[15:8];
      chk(n_held == exp.size(), $sformatf(
          "%s STATUS held %0d, expected %0d", tag, n_held, exp.size()));
      if (mdl.triggered)
        chk(st[23:16] == mdl.trig_index, $sformatf(
            "%s STATUS trigger index %0d, expected %0d", tag, st[23:16], mdl.trig_index));
      for (int unsigned i = 0; i < n_held; i++) begin
        trec_t rec;
        for (int unsigned k = 0; k < 4; k++) rd(A_WINDOW + 12'(16 * i + 4 * k), w[k]);
        rec = rec_from_words(w[0], w[1], w[2], w[3]);
        got.push_back(rec);
        if (i < exp.size()) cmp_rec(tag, i, rec, exp[i], w);
        if (verbose) $display("  %s %0d: %s", tag, i, rec_str(rec));
      end
      if (n_held < 128) rd(A_WINDOW + 12'(16 * n_held), w[0], 1'b1);
      $display("%s: state %0d, %0d record(s) held, trigger index %0d%s", tag, st[2:0], n_held,
               st[23:16], st[3] ? "" : " (not triggered)");
    endtask

    function int find_mark(trec_t recs[$]);
      foreach (recs[i]) if (recs[i].mark) return i;
      return -1;
    endfunction

    // Explicit checks of cycle records against the host cycles they came from.
    function void expect_cycle(string tag, int unsigned i, trec_t rec, host_cycle c,
                               logic [8:0] viol);
      logic [2:0] kind = c.cs_only ? K_CS_ONLY : ((c.is_write || c.f_rw_both) ? K_WRITE : K_READ);
      logic [3:0] be = (kind == K_WRITE) ? (c.lanes & LMASK) : ((kind == K_READ) ? LMASK : 4'd0);
      string where = $sformatf("%s record %0d (%s)", tag, i, c.sprint());
      chk(rec.kind == kind, $sformatf(
          "%s: kind %s, expected %s", where, kind_name(rec.kind), kind_name(kind)));
      chk(rec.be == be, $sformatf("%s: be %h, expected %h", where, rec.be, be));
      chk(rec.addr == (c.addr & AMASK), $sformatf(
          "%s: addr %h, expected %h", where, rec.addr, c.addr & AMASK));
      // a timeout records the sample of the timeout clock, a wait state
      if (!(mdl.l_to != 0 && c.wait_w > mdl.l_to && !c.cs_only))
        chk(rec.data == (c.data & DMASK), $sformatf(
            "%s: data %h, expected %h", where, rec.data, c.data & DMASK));
      chk(rec.viol == viol, $sformatf("%s: violation %03h, expected %03h", where, rec.viol, viol));
    endfunction

    // Runs the cycles in captures of at most DEPTH (an even count, so a case
    // stays with the cycle before it), each ended by STOP with N = 0, and
    // checks every record against its cycle and expected violation code.
    task run_checked(input string tag, input host_cycle cyc[$], input logic [8:0] exp[$],
                     input string names[$], output trec_t all[$]);
      trec_t got[$];
      int unsigned first = 0;
      int unsigned per_cycle = 1;
      int unsigned chunk;
      int unsigned longest = 0;
      all.delete();
      // Records can be up to two cycle lengths apart (after a timeout); where
      // that reaches 2^TS_W - 1 clocks (short timestamps at the largest
      // limits) TS_WRAP markers come between them: leave room for them in the
      // buffer and skip them when matching records to cycles. The scoreboard
      // checks them against the model with the rest.
      foreach (cyc[i]) if (cyc_len(cyc[i]) > longest) longest = cyc_len(cyc[i]);
      if (2 * longest >= TSMAX) per_cycle = 2 + longest / TSMAX;
      chunk = (DEPTH / per_cycle) & ~32'd1;
      while (first < cyc.size()) begin
        int unsigned n = cyc.size() - first;
        if (n > chunk) n = chunk;
        trig_setup(TC_KIND_RD | TC_KIND_WR | count_n(0), 0, 0, 0, 0, 32'h1FF, DEPTH - 1);
        arm();
        for (int unsigned i = first; i < first + n; i++) bus_cycle(cyc[i]);
        settle();
        stop();
        settle();
        readout(tag, got);
        for (int i = got.size() - 1; i >= 0; i--) if (got[i].kind == K_TS_WRAP) got.delete(i);
        chk(got.size() == n, $sformatf("%s: %0d records, expected %0d", tag, got.size(), n));
        foreach (got[i]) begin
          if (i < n) begin
            expect_cycle({tag, " ", names[first+i]}, first + i, got[i], cyc[first+i], exp[first+i]);
            all.push_back(got[i]);
          end
        end
        first += n;
      end
    endtask

    // Reset values of the limits and the interrupt, before each directed case.
    task defaults();
      limits_setup(1, 1, 3, 1, 64);
      wr(A_IRQ_ENABLE, 0);
      wr(A_IRQ_STATUS, 3);
      seq_setup(1'b0, 0, TA_RESET, 0, 0, 0, 0, 32'h1FF);
      post_setup(1'b0, 0);
    endtask

    // ------------------------------------------------------ directed tests
    task t_reset_values();
      $display("CASE reset_values: identification and reset values");
      rd_expect(A_ID, 32'h5254_0200);
      rd_expect(A_CONFIG0, {8'(TS_W), 8'(ADDR_W), 8'(DATA_W), 8'(DEPTH)});
      rd_expect(A_CONFIG1, {8'd0, 8'd4, 8'(WCNT_W), 8'(TCNT_W)});
      rd_expect(A_CTRL, 0);
      rd_expect(A_STATUS, 0);
      rd_expect(A_IRQ_STATUS, 0);
      rd_expect(A_IRQ_ENABLE, 0);
      rd_expect(A_TRIG_CTRL, 32'h0000_0130);
      rd_expect(A_TRIG_ADDR_VAL, 0);
      rd_expect(A_TRIG_ADDR_MASK, 0);
      rd_expect(A_TRIG_DATA_VAL, 0);
      rd_expect(A_TRIG_DATA_MASK, 0);
      rd_expect(A_TRIG_VIOL_MASK, 32'h1FF);
      rd_expect(A_PRE_DEPTH, 0);
      rd_expect(A_POST_COUNT, 0);
      rd_expect(A_SEQ_CTRL, 0);
      rd_expect(A_TRIGA_CTRL, 32'h0000_0030);
      rd_expect(A_TRIGA_ADDR_VAL, 0);
      rd_expect(A_TRIGA_ADDR_MASK, 0);
      rd_expect(A_TRIGA_DATA_VAL, 0);
      rd_expect(A_TRIGA_DATA_MASK, 0);
      rd_expect(A_TRIGA_VIOL_MASK, 32'h1FF);
      rd_expect(A_LIMIT_AS, 1);
      rd_expect(A_LIMIT_CS, 1);
      rd_expect(A_LIMIT_ST, 3);
      rd_expect(A_LIMIT_HOLD, 1);
      rd_expect(A_LIMIT_TIMEOUT, 64);
      rd_expect(A_STAT_CYCLES, 0);
      rd_expect(A_STAT_VIOL_CYCLES, 0);
      rd_expect(A_STAT_VIOL_OR, 0);
    endtask

    // Nominal BFM reads and writes back to back around a data-match trigger.
    task t_nominal();
      host_cycle cyc[$];
      trec_t got[$];
      int unsigned trig_at = DEPTH / 2;
      int unsigned pre = DEPTH / 4;
      int unsigned total = DEPTH + DEPTH / 2;
      int unsigned first = trig_at - pre;
      logic [31:0] v;
      t_reset_values();
      $display("CASE nominal: %0d back-to-back nominal cycles, trigger on cycle %0d, PRE_DEPTH %0d",
               total, trig_at, pre);
      trig_setup(TC_SRC_CYCLE | TC_KIND_RD | TC_KIND_WR | count_n(1), 0, 0, DMASK, uid(trig_at),
                 32'h1FF, pre);
      wr(A_IRQ_ENABLE, 3);
      for (int unsigned i = 0; i < total; i++) cyc.push_back(mk(i % 3 != 1, i, uid(i)));
      arm();
      run(cyc);
      settle();
      chk(mdl.cstate == S_DONE, "nominal: capture did not reach DONE");
      readout("nominal", got);
      chk(got.size() == DEPTH, $sformatf(
          "nominal: %0d records held, expected %0d", got.size(), DEPTH));
      foreach (got[i]) begin
        if (first + i < cyc.size()) begin
          host_cycle c = cyc[first+i];
          expect_cycle("nominal", i, got[i], c, 9'h000);
          chk(got[i].mark == (first + i == trig_at), $sformatf(
              "nominal record %0d: mark %b", i, got[i].mark));
          // back to back, the stamping clocks are one cycle length apart
          chk(got[i].delta == cyc_len(c), $sformatf(
              "nominal record %0d: delta %0d, expected the cycle length %0d",
              i,
              got[i].delta,
              cyc_len(
                  c
              )
              ));
        end
      end
      rd_expect(A_STAT_VIOL_CYCLES, 0);
      rd_expect(A_STAT_VIOL_OR, 0);
      rd(A_STAT_CYCLES, v);
      chk(v >= DEPTH, $sformatf("nominal: STAT_CYCLES %0d below %0d", v, DEPTH));
      rd_expect(A_IRQ_STATUS, 3);
      chk(ctl.irq == 1'b1, "nominal: o_irq low with TRIGGERED and DONE enabled");
      wr(A_IRQ_STATUS, 1);
      rd_expect(A_IRQ_STATUS, 2);
      wr(A_IRQ_ENABLE, 1);
      clocks(2);
      chk(ctl.irq == 1'b0, "nominal: o_irq high with only DONE set and only TRIGGERED enabled");
      wr(A_IRQ_STATUS, 2);
      rd_expect(A_IRQ_STATUS, 0);
    endtask

    // Each violation alone (and two combinations), one capture ended by STOP.
    task t_viol_each();
      host_cycle cyc[$];
      logic [8:0] exp_viol[$];
      string names[$];
      trec_t got[$];
      host_cycle c;
      int unsigned a = 1;
      $display("CASE viol_each: every violation bit alone");
      defaults();
      limits_setup(1, 1, 3, 1, 8);
      for (int unsigned k = 0; k < 12; k++) begin
        // a nominal cycle before every case
        cyc.push_back(mk(k % 2 == 0, a++, uid(100 + k)));
        exp_viol.push_back(9'h000);
        names.push_back("nominal");
        c = mk(1'b1, a++, uid(k));
        case (k)
          0: begin
            c.t_as = 0;
            exp_viol.push_back(9'h001);
            names.push_back("SHORT_AS");
          end
          1: begin
            c.is_write = 1'b0;
            c.t_hold = 0;
            c.t_cs = 0;
            exp_viol.push_back(9'h002);
            names.push_back("SHORT_CS");
          end
          2: begin
            c.is_write = 1'b0;
            c.t_hold = 0;
            c.t_st = 2;
            exp_viol.push_back(9'h004);
            names.push_back("SHORT_ST");
          end
          3: begin
            c.t_hold = 0;
            exp_viol.push_back(9'h008);
            names.push_back("SHORT_HOLD");
          end
          4: begin
            // chip select active in setup, inactive from the first strobe clock
            c.is_write = 1'b0;
            c.t_hold = 0;
            c.f_cs_drop_at = 0;
            exp_viol.push_back(9'h010);
            names.push_back("NO_CS");
          end
          5: begin
            c.f_rw_both = 1'b1;
            exp_viol.push_back(9'h020);
            names.push_back("RW_BOTH");
          end
          6: begin
            c.f_cs_drop_at  = 1;
            c.f_cs_drop_len = 1;
            exp_viol.push_back(9'h040);
            names.push_back("CS_LOST");
          end
          7: begin
            if (LANES > 1) begin
              c.f_lane_short = LANES - 1;
              c.f_lane_cut   = 1;
              exp_viol.push_back(9'h080);
              names.push_back("LANE_MISMATCH");
            end else begin
              exp_viol.push_back(9'h000);
              names.push_back("nominal (one lane: no LANE_MISMATCH)");
            end
          end
          8: begin
            c.is_write = 1'b0;
            c.t_hold   = 0;
            c.wait_w   = 9;
            exp_viol.push_back(9'h100);
            names.push_back("TIMEOUT");
          end
          9: begin
            // strobe without chip select: also T_cs = 0 and no hold
            c.f_no_cs = 1'b1;
            exp_viol.push_back(9'h01A);
            names.push_back("NO_CS+SHORT_CS+SHORT_HOLD");
          end
          10: begin
            c.is_write = 1'b0;
            c.t_hold   = 0;
            c.wait_w   = 8;
            exp_viol.push_back(9'h000);
            names.push_back("wait run at the timeout");
          end
          default: begin
            c.t_as   = 0;
            c.t_st   = 1;
            c.t_hold = 0;
            exp_viol.push_back(9'h00D);
            names.push_back("SHORT_AS+SHORT_ST+SHORT_HOLD");
          end
        endcase
        cyc.push_back(c);
      end
      run_checked("viol_each", cyc, exp_viol, names, got);
    endtask

    // Calibrated latency from a CTRL write call to its pulse clock.
    int unsigned ctrl_latency;
    task calibrate_ctrl();
      longint unsigned start;
      @(posedge ctl.clk);
      start = now();
      force_trigger();
      ctrl_latency = int'(mdl.force_clk - start);
      chk(mdl.force_clk == wb.last_resp_clk + 1, $sformatf(
          "FORCE pulse clock %0d, expected the clock after the ACK clock %0d",
          mdl.force_clk,
          wb.last_resp_clk + 1
          ));
    endtask

    // Runs c so that its close sample is edge k.
    task run_closing_at(input host_cycle c, input longint unsigned k);
      wait_until(k - cyc_len(c));
      bus_cycle(c);
    endtask

    // Each trigger source, N-th event, N = 0, same-clock ordering and FORCE.
    task t_trig_sources();
      trec_t got[$];
      host_cycle cyc[$];
      int m;
      longint unsigned k;
      defaults();
      calibrate_ctrl();

      $display("CASE trig_cycle_addr: SRC_CYCLE on an address");
      trig_setup(TC_SRC_CYCLE | TC_KIND_RD | TC_KIND_WR | count_n(1), AMASK, 3 & AMASK, 0, 0, 0, 4);
      cyc.delete();
      for (int unsigned i = 0; i < 10; i++)
        cyc.push_back(mk(i % 2 == 1, (i == 6) ? 3 : 5 - (i % 2), uid(i)));
      arm();
      run(cyc);
      settle();
      stop();
      settle();
      readout("trig_cycle_addr", got);
      m = find_mark(got);
      chk(m >= 0 && got[m].addr == (3 & AMASK) && got[m].kind == K_READ, $sformatf(
          "trig_cycle_addr: marked record %0d", m));

      $display("CASE trig_cycle_data_read: SRC_CYCLE on data, reads only");
      trig_setup(TC_SRC_CYCLE | TC_KIND_RD | count_n(1), 0, 0, DMASK, uid(77), 0, 2);
      cyc.delete();
      cyc.push_back(mk(1'b1, 1, uid(77)));  // a write with the data: no event
      cyc.push_back(mk(1'b0, 2, uid(78)));
      cyc.push_back(mk(1'b0, 1, uid(77)));  // the read with the data fires
      cyc.push_back(mk(1'b1, 2, uid(79)));
      arm();
      run(cyc);
      settle();
      stop();
      settle();
      readout("trig_cycle_data_read", got);
      chk(find_mark(got) == 2, $sformatf(
          "trig_cycle_data_read: marked record %0d, expected 2", find_mark(got)));

      $display("CASE trig_cycle_kind_write: SRC_CYCLE, writes only, masks 0");
      trig_setup(TC_SRC_CYCLE | TC_KIND_WR | count_n(1), 0, 0, 0, 0, 0, 3);
      cyc.delete();
      cyc.push_back(mk(1'b0, 1, uid(1)));
      cyc.push_back(mk(1'b0, 2, uid(2)));
      cyc.push_back(mk(1'b1, 1, uid(3)));
      cyc.push_back(mk(1'b0, 2, uid(4)));
      arm();
      run(cyc);
      settle();
      stop();
      settle();
      readout("trig_cycle_kind_write", got);
      chk(find_mark(got) == 2, $sformatf(
          "trig_cycle_kind_write: marked record %0d, expected 2", find_mark(got)));

      $display("CASE trig_viol: SRC_VIOL on SHORT_ST only");
      trig_setup(TC_SRC_VIOL | count_n(1), 0, 0, 0, 0, 32'h004, 3);
      cyc.delete();
      cyc.push_back(mk(1'b1, 1, uid(1)));
      cyc.push_back(mk(1'b1, 2, uid(2)));
      cyc[1].t_hold = 0;  // SHORT_HOLD: not in the mask
      cyc.push_back(mk(1'b0, 1, uid(3)));
      cyc[2].t_st = 2;  // SHORT_ST fires
      cyc.push_back(mk(1'b0, 2, uid(4)));
      arm();
      run(cyc);
      settle();
      stop();
      settle();
      readout("trig_viol", got);
      chk(find_mark(got) == 2, $sformatf("trig_viol: marked record %0d, expected 2", find_mark(got)
          ));

      $display("CASE trig_trip: SRC_TRIP");
      trig_setup(TC_SRC_TRIP | count_n(1), 0, 0, 0, 0, 0, 3);
      arm();
      run('{mk(1'b1, 1, uid(1)), mk(1'b0, 2, uid(2))});
      trp.pulse(1, 3);
      @(posedge ctl.clk);
      run('{mk(1'b1, 1, uid(3)), mk(1'b0, 2, uid(4))});
      settle();
      stop();
      settle();
      readout("trig_trip", got);
      m = find_mark(got);
      chk(m == 2 && got[m].kind == K_TRIP, $sformatf("trig_trip: marked record %0d", m));

      $display("CASE trig_force: FORCE_TRIGGER with no source enabled");
      trig_setup(TC_KIND_RD | TC_KIND_WR | count_n(1), 0, 0, 0, 0, 32'h1FF, 2);
      arm();
      run('{mk(1'b1, 1, uid(1)), mk(1'b0, 2, uid(2)), mk(1'b1, 1, uid(3))});
      settle();
      force_trigger();
      force_trigger();  // after the trigger fired: dropped
      run('{mk(1'b1, 2, uid(4)), mk(1'b0, 1, uid(5))});
      settle();
      stop();
      settle();
      readout("trig_force", got);
      m = find_mark(got);
      chk(m == 2 && got[m].kind == K_FORCE, $sformatf("trig_force: marked record %0d", m));
      chk(got.size() == 5, $sformatf(
          "trig_force: %0d records, expected 5 (second FORCE dropped)", got.size()));

      $display("CASE trig_nth: N = 3 on an address");
      trig_setup(TC_SRC_CYCLE | TC_KIND_RD | TC_KIND_WR | count_n(3), AMASK, 1, 0, 0, 0, 8);
      cyc.delete();
      for (int unsigned i = 0; i < 12; i++) cyc.push_back(mk(i % 3 == 0, i % 2, uid(i)));
      arm();
      run(cyc);
      settle();
      stop();
      settle();
      readout("trig_nth", got);
      chk(find_mark(got) == 5, $sformatf(
          "trig_nth: marked record %0d, expected 5 (third odd address)", find_mark(got)));

      $display("CASE trig_n0: N = 0 never fires");
      trig_setup(TC_SRC_CYCLE | TC_SRC_VIOL | TC_SRC_TRIP | TC_KIND_RD | TC_KIND_WR, 0, 0, 0, 0,
                 32'h1FF, 4);
      cyc.delete();
      for (int unsigned i = 0; i < 300; i++) cyc.push_back(mk(i % 2 == 0, i % 2, uid(i)));
      arm();
      run(cyc);
      settle();
      chk(mdl.cstate == S_PRE && !mdl.triggered, "trig_n0: capture left PRE");
      stop();
      settle();
      readout("trig_n0", got);
      chk(find_mark(got) < 0, "trig_n0: a record is marked");

      for (int unsigned prior = 0; prior < 2; prior++) begin
        host_cycle c = mk(1'b1, 2, uid(9));
        $display("CASE trig_same_clock_%0d: cycle and trip events in one clock, N = 2, %0d before",
                 prior, prior);
        trig_setup(TC_SRC_CYCLE | TC_SRC_TRIP | TC_KIND_RD | TC_KIND_WR | count_n(2), AMASK, 2, 0,
                   0, 0, 4);
        arm();
        if (prior != 0) run('{mk(1'b0, 2, uid(8))});
        run('{mk(1'b0, 1, uid(7))});
        @(posedge ctl.clk);
        k = now() + cyc_len(c) + 2;
        fork
          run_closing_at(c, k);
          begin
            // trip event at k + 2 at the trigger stage: first sampled at k - 2
            wait_until(k - 3);
            trp.pulse(1, 3);
            if (verbose)
              $display(
                  "  same clock: close sample %0d, trip first sampled at %0d (t=%0t)",
                  k,
                  trp.last_first_edge,
                  $time
              );
          end
        join
        run('{mk(1'b0, 1, uid(6))});
        settle();
        stop();
        settle();
        readout($sformatf("trig_same_clock_%0d", prior), got);
        m = find_mark(got);
        if (prior == 0)
          chk(m >= 0 && got[m].kind == K_TRIP && got[m-1].kind == K_WRITE && got[m].delta == 0,
              $sformatf("trig_same_clock_0: marked record %0d should be the trip after the cycle", m
              ));
        else
          chk(m >= 0 && got[m].kind == K_WRITE && got[m+1].kind == K_TRIP && !got[m+1].mark,
              $sformatf("trig_same_clock_1: marked record %0d should be the cycle", m));
      end

      begin
        host_cycle c = mk(1'b1, 2, uid(10));
        $display("CASE trig_force_same_clock: FORCE in the clock a cycle fires is dropped");
        trig_setup(TC_SRC_CYCLE | TC_KIND_RD | TC_KIND_WR | count_n(1), AMASK, 2, 0, 0, 0, 4);
        arm();
        run('{mk(1'b0, 1, uid(11))});
        @(posedge ctl.clk);
        k = now() + cyc_len(c) + 4 + ctrl_latency;
        fork
          run_closing_at(c, k);
          begin
            // FORCE pulse in clock k + 2, the trigger stage of the cycle
            wait_until(k + 2 - ctrl_latency);
            force_trigger();
          end
        join
        chk(mdl.force_clk == k + 2, $sformatf(
            "trig_force_same_clock: FORCE pulse in clock %0d, aimed at %0d", mdl.force_clk, k + 2));
        run('{mk(1'b0, 1, uid(12))});
        settle();
        stop();
        settle();
        readout("trig_force_same_clock", got);
        m = find_mark(got);
        chk(m == 1 && got[m].kind == K_WRITE && got.size() == 3, $sformatf(
            "trig_force_same_clock: marked record %0d of %0d, expected the cycle and no FORCE",
            m,
            got.size()
            ));
      end

      begin
        host_cycle c = mk(1'b0, 2, uid(13));
        $display("CASE fifo_three: cycle, trip and FORCE records in one clock (FIFO at 3)");
        trig_setup(TC_KIND_RD | TC_KIND_WR | count_n(0), 0, 0, 0, 0, 32'h1FF, 4);
        arm();
        run('{mk(1'b1, 1, uid(14))});
        @(posedge ctl.clk);
        k = now() + cyc_len(c) + 4 + ctrl_latency;
        fork
          run_closing_at(c, k);
          begin
            wait_until(k - 3);
            trp.pulse(1, 3);
          end
          begin
            wait_until(k + 2 - ctrl_latency);
            force_trigger();
          end
        join
        run('{mk(1'b1, 1, uid(15))});
        settle();
        stop();
        settle();
        readout("fifo_three", got);
        chk(mdl.fifo_peak >= 3, $sformatf("fifo_three: FIFO peak %0d, expected 3", mdl.fifo_peak));
        if (got.size() == 5) begin
          chk(
              got[1].kind == K_READ && got[2].kind == K_TRIP && got[3].kind == K_FORCE &&
                  got[3].mark && got[2].delta == 0 && got[3].delta == 0 && got[1].delta != 0,
              $sformatf(
              "fifo_three: %s / %s / %s", rec_str(got[1]), rec_str(got[2]), rec_str(got[3])));
        end else fail($sformatf("fifo_three: %0d records, expected 5", got.size()));
      end

      $display("CASE trig_force_idle: FORCE and STOP while not capturing do nothing");
      force_trigger();
      stop();
      settle();
      readout("trig_force_idle", got);

      for (int unsigned late = 0; late < 2; late++) begin
        host_cycle c = mk(1'b1, 2, uid(40));
        $display("CASE irq_w1c_%0d: clear of IRQ_STATUS.TRIGGERED in clock w + %0d", late,
                 late + 1);
        trig_setup(TC_SRC_CYCLE | TC_KIND_RD | TC_KIND_WR | count_n(1), AMASK, 2, 0, 0, 0, 4);
        wr(A_IRQ_ENABLE, IRQ_TRIGGERED);
        wr(A_IRQ_STATUS, IRQ_TRIGGERED | IRQ_DONE);
        arm();
        run('{mk(1'b0, 1, uid(41))});
        @(posedge ctl.clk);
        // the marked record is written at the end of w = k + 4 (FIFO empty);
        // the event pulse is in w + 1 and sets IRQ_STATUS, shown from w + 2. A
        // clear acting in w + 1 loses to the set; one acting in w + 2 clears.
        k = now() + cyc_len(c) + 2;
        fork
          run_closing_at(c, k);
          begin
            wait_until(k + 4 + late);
            wr(A_IRQ_STATUS, IRQ_TRIGGERED);
          end
        join
        chk(wb.last_resp_clk == k + 5 + late, $sformatf(
            "irq_w1c_%0d: clear acted in clock %0d, aimed at %0d",
            late,
            wb.last_resp_clk,
            k + 5 + late
            ));
        rd_expect(A_STATUS, 32'h0000_0008, 32'h0000_0008);
        rd_expect(A_IRQ_STATUS, (late == 0) ? IRQ_TRIGGERED : 32'h0);
        chk(ctl.irq == (late == 0), $sformatf("irq_w1c_%0d: o_irq %b", late, ctl.irq));
        stop();
        settle();
        wr(A_IRQ_STATUS, IRQ_TRIGGERED | IRQ_DONE);
        wr(A_IRQ_ENABLE, 0);
      end

      // The largest count, N = 255, on each source: the 255th event fires.
      $display("CASE trig_n255_cycle: SRC_CYCLE, N = 255");
      trig_setup(TC_SRC_CYCLE | TC_KIND_RD | TC_KIND_WR | count_n(255), AMASK, 1 & AMASK, 0, 0, 0,
                 4);
      cyc.delete();
      for (int unsigned i = 0; i < 258; i++) cyc.push_back(mk(i % 2 == 0, 1, uid(i)));
      arm();
      run(cyc);
      settle();
      stop();
      settle();
      readout("trig_n255_cycle", got);
      m = find_mark(got);
      chk(m == 4 && got[m].data == (uid(254) & DMASK), $sformatf(
          "trig_n255_cycle: marked record %0d, expected 4 (the 255th cycle)", m));

      $display("CASE trig_n255_viol: SRC_VIOL on SHORT_ST, N = 255");
      trig_setup(TC_SRC_VIOL | count_n(255), 0, 0, 0, 0, 32'h004, 4);
      cyc.delete();
      for (int unsigned i = 0; i < 258; i++) begin
        cyc.push_back(mk(1'b0, i % 2, uid(i)));
        cyc[i].t_st = 2;
      end
      arm();
      run(cyc);
      settle();
      stop();
      settle();
      readout("trig_n255_viol", got);
      m = find_mark(got);
      chk(m == 4 && got[m].data == (uid(254) & DMASK), $sformatf(
          "trig_n255_viol: marked record %0d, expected 4 (the 255th violating cycle)", m));

      $display("CASE trig_n255_trip: SRC_TRIP, N = 255");
      trig_setup(TC_SRC_TRIP | count_n(255), 0, 0, 0, 0, 0, 4);
      arm();
      for (int unsigned i = 0; i < 258; i++) begin
        trp.pulse(1, 3);
        repeat (2) @(posedge ctl.clk);
      end
      settle();
      stop();
      settle();
      readout("trig_n255_trip", got);
      m = find_mark(got);
      chk(m == 4 && got[m].kind == K_TRIP, $sformatf(
          "trig_n255_trip: marked record %0d, expected 4 (the 255th trip)", m));

      $display("CASE trig_n255_force: FORCE_TRIGGER with N = 255 and no source");
      trig_setup(TC_KIND_RD | TC_KIND_WR | count_n(255), 0, 0, 0, 0, 32'h1FF, 2);
      arm();
      run('{mk(1'b1, 1, uid(1)), mk(1'b0, 2, uid(2)), mk(1'b1, 1, uid(3))});
      settle();
      force_trigger();
      settle();
      stop();
      settle();
      readout("trig_n255_force", got);
      m = find_mark(got);
      chk(m == 2 && got[m].kind == K_FORCE, $sformatf("trig_n255_force: marked record %0d", m));
    endtask

    // Pre-trigger history: depth 0, a middle value and DEPTH-1, with more
    // cycles than DEPTH before the trigger.
    task pretrigger_case(input string tag, input int unsigned pre, input int unsigned prior,
                         input bit print_target);
      host_cycle cyc[$];
      trec_t got[$];
      int m;
      int unsigned exp_before = (prior < pre) ? prior : pre;
      int unsigned exp_held = exp_before + 1 + post_after(pre);
      trig_setup(TC_SRC_CYCLE | TC_KIND_RD | TC_KIND_WR | count_n(1), 0, 0, DMASK, uid(prior),
                 32'h1FF, pre);
      for (int unsigned i = 0; i < prior + DEPTH + 2; i++) cyc.push_back(mk(i % 2 == 0, i, uid(i)));
      arm();
      run(cyc);
      settle();
      chk(mdl.cstate == S_DONE, $sformatf("%s: capture not DONE", tag));
      readout(tag, got);
      m = find_mark(got);
      chk(m == int'(exp_before), $sformatf(
          "%s: trigger record at index %0d, expected %0d", tag, m, exp_before));
      chk(got.size() == exp_held, $sformatf(
          "%s: %0d records held, expected %0d", tag, got.size(), exp_held));
      // the records before the trigger are the cycles right before it
      foreach (got[i]) begin
        int idx = int'(prior) - m + int'(i);
        if (m >= 0 && idx >= 0 && idx < cyc.size()) expect_cycle(tag, i, got[i], cyc[idx], 9'h000);
      end
      if (print_target)
        $display(
            "TARGET pretrigger DEPTH=%0d DATA_W=%0d programmed=%0d before=%0d held=%0d/%0d%s",
            DEPTH,
            DATA_W,
            pre,
            m,
            got.size(),
            exp_held,
            mode_str()
        );
      chk(m == int'(pre) || prior < pre, $sformatf(
          "%s: %0d records before the trigger, programmed %0d", tag, m, pre));
    endtask

    task t_pretrig();
      defaults();
      $display("CASE pretrig: PRE_DEPTH 0, %0d and %0d", DEPTH / 2 - 3, DEPTH - 1);
      pretrigger_case("pretrig_0", 0, DEPTH + 5, 1'b0);
      pretrigger_case("pretrig_mid", DEPTH / 2 - 3, DEPTH + 5, 1'b0);
      pretrigger_case("pretrig_max", DEPTH - 1, DEPTH + 5, 1'b0);
    endtask

    // Trigger on the first cycle after arming, and on the fifth, with less
    // history than programmed.
    task t_trig_first();
      defaults();
      $display("CASE trig_first: trigger with less history than PRE_DEPTH");
      pretrigger_case("trig_first_0", DEPTH / 2, 0, 1'b0);
      pretrigger_case("trig_first_4", DEPTH / 2, 4, 1'b0);
      pretrigger_case("trig_first_max", DEPTH - 1, 3, 1'b0);
    endtask

    // Ready held past the timeout, then clean cycles; the limit values 0 and
    // maximum never flag.
    task t_timeout();
      host_cycle cyc[$];
      host_cycle from[$];  // the host cycle of each expected record
      logic [8:0] exp[$];
      trec_t got[$];
      host_cycle c;
      host_cycle no_cs;
      int unsigned reopened;  // index of the record opened on the strobe left after RESYNC
      defaults();
      $display("CASE timeout: ready past the 64-clock timeout, then a clean cycle");
      trig_setup(TC_KIND_RD | TC_KIND_WR, 0, 0, 0, 0, 32'h1FF, DEPTH - 1);
      c = mk(1'b0, 1, uid(1));
      c.wait_w = 65;
      cyc.push_back(c);
      from.push_back(c);
      exp.push_back(9'h100);
      c = mk(1'b1, 2, uid(2));
      cyc.push_back(c);
      from.push_back(c);
      exp.push_back(9'h000);
      c = mk(1'b0, 1, uid(3));
      c.wait_w = 64;
      cyc.push_back(c);
      from.push_back(c);
      exp.push_back(9'h000);
      c = mk(1'b1, 2, uid(4));
      c.wait_w = 70;
      cyc.push_back(c);
      from.push_back(c);
      exp.push_back(9'h100);  // no SHORT_HOLD after a timeout
      c = mk(1'b0, 1, uid(5));
      cyc.push_back(c);
      from.push_back(c);
      exp.push_back(9'h000);
      // A read strobe without chip select, ready high for 80 strobe clocks:
      // it times out at the 65th (TIMEOUT, NO_CS, and SHORT_CS as T_cs = 0).
      // Chip select is already inactive, so RESYNC lasts one sample and the
      // strobe still active opens a second NO_CS cycle from IDLE in the next;
      // its 14 wait clocks stay under the limit and it ends on ready at the
      // finish sample, with the target's data (NO_CS and SHORT_CS).
      no_cs = mk(1'b0, 2, uid(6));
      no_cs.f_no_cs = 1'b1;
      no_cs.wait_w = 80;
      cyc.push_back(no_cs);
      from.push_back(no_cs);
      exp.push_back(9'h112);
      reopened = from.size();
      from.push_back(no_cs);
      exp.push_back(9'h012);
      c = mk(1'b1, 1, uid(7));
      cyc.push_back(c);
      from.push_back(c);
      exp.push_back(9'h000);
      arm();
      run(cyc);
      settle();
      stop();
      settle();
      readout("timeout", got);
      chk(got.size() == from.size(), $sformatf(
          "timeout: %0d records, expected %0d", got.size(), from.size()));
      foreach (got[i]) if (i < from.size()) expect_cycle("timeout", i, got[i], from[i], exp[i]);
      // The reopened cycle's last strobe clock has ready low: it carries the
      // read data. It closes at the finish sample, wait_w + t_st samples after
      // the first strobe sample; the timeout closed the first one L_to after it.
      if (got.size() == from.size()) begin
        chk(got[reopened].data == (no_cs.data & DMASK), $sformatf(
            "timeout record %0d (reopened after RESYNC): data %h, expected %h",
            reopened,
            got[reopened].data,
            no_cs.data & DMASK
            ));
        chk(got[reopened].delta == no_cs.wait_w + no_cs.t_st - 64, $sformatf(
            "timeout record %0d (reopened after RESYNC): delta %0d, expected %0d",
            reopened,
            got[reopened].delta,
            no_cs.wait_w + no_cs.t_st - 64
            ));
      end

      $display("CASE timeout_zero: LIMIT_TIMEOUT 0 never flags");
      limits_setup(1, 1, 3, 1, 0);
      c = mk(1'b0, 1, uid(8));
      c.wait_w = 100;
      arm();
      run('{c, mk(1'b1, 2, uid(9))});
      settle();
      stop();
      settle();
      readout("timeout_zero", got);
      if (got.size() == 2) begin
        expect_cycle("timeout_zero", 0, got[0], c, 9'h000);
      end else fail($sformatf("timeout_zero: %0d records, expected 2", got.size()));

      $display("CASE timeout_max: LIMIT_TIMEOUT %0d never flags (the run saturates)", WMAX);
      limits_setup(1, 1, 3, 1, WMAX);
      c = mk(1'b0, 1, uid(10));
      c.wait_w = WMAX + 20;
      arm();
      run('{c, mk(1'b1, 2, uid(11))});
      settle();
      stop();
      settle();
      readout("timeout_max", got);
      if (got.size() == 2) expect_cycle("timeout_max", 0, got[0], c, 9'h000);
      else fail($sformatf("timeout_max: %0d records, expected 2", got.size()));
      limits_setup(1, 1, 3, 1, 64);
    endtask

    // Chip select released under a write strobe held through a ready timeout
    // (specification, Cycle framing, RESYNC): RESYNC ends on the first sample
    // with chip select inactive, and the strobe still active opens a NO_CS
    // cycle from IDLE in the next sample. That cycle times out again under
    // the chip select that comes back, and the next release opens a third,
    // closed by the idle sample. The pins are driven sample by sample.
    task t_resync_cs();
      // Samples from the address-setup sample 0: chip select from sample 1,
      // the lane-0 write strobe from 2 to 146 with ready high throughout,
      // chip select high again in 72-73 and 144-146, every pin inactive from
      // 147 (the host model's idle), then a nominal read.
      int unsigned seg_len[6] = '{1, 1, 70, 2, 70, 3};
      logic seg_cs_n[6] = '{1'b1, 1'b0, 1'b0, 1'b1, 1'b0, 1'b1};
      logic seg_wr_n[6] = '{1'b1, 1'b1, 1'b0, 1'b0, 1'b0, 1'b0};
      logic [15:0] addr_w = 16'(32'h5 & AMASK);
      logic [15:0] addr_r = addr_w ^ 16'h1;
      logic [31:0] data_w = uid(40);
      host_cycle rd_cyc = mk(1'b0, addr_r, uid(41));
      int unsigned n_smp = 0;
      int unsigned n_ready = 0;  // strobe samples with ready low
      longint unsigned s0 = 0;  // the clock edge of sample 0
      longint unsigned closes[4];
      logic [8:0] codes[4];
      trec_t want[$];
      trec_t mdl_recs[$];
      trec_t got[$];
      $display("CASE resync_cs: chip select released under a strobe held after a ready timeout");
      if (mdl.capturing()) stop();
      defaults();
      // a trigger that never fires (N = 0), the whole history kept
      trig_setup(TC_SRC_CYCLE | TC_SRC_VIOL | TC_KIND_RD | TC_KIND_WR | count_n(0), 0, 0, 0, 0,
                 32'h1FF, DEPTH - 1);
      // the samples before sample 0 carry another address
      host.held_addr = addr_r;
      host.idle(2);
      arm();
      host.idle(4);
      // wait states on every strobe clock of the stream
      tgt.set_cycle(1000, data_w, 3, 1'b0);
      foreach (seg_len[k]) begin
        repeat (seg_len[k]) begin
          host.drive(seg_cs_n[k], 1'b1, {3'b111, seg_wr_n[k]}, addr_w, data_w, 1'b1);
          if (n_smp == 0) s0 = now();
          if (!seg_wr_n[k] && host.last_rdy_n !== 1'b1) n_ready++;
          n_smp++;
        end
      end
      chk(n_smp == 147 && now() == s0 + 146 && n_ready == 0, $sformatf(
          "resync_cs: stimulus of %0d samples ending at sample %0d, %0d ready strobe sample(s)",
          n_smp,
          now() - s0,
          n_ready
          ));
      host.held_addr = addr_w;
      host.idle(4);
      // the read closes at its finish sample
      closes[3] = now() + cyc_len(rd_cyc);
      bus_cycle(rd_cyc);
      settle();
      stop();
      settle();

      // Expected records, by hand from the specification at the reset limits
      // (L_as 1, L_cs 1, L_st 3, L_hold 1, L_to 64):
      // - sample 1 opens CS_SETUP (T_cs 1, T_as 1), 2 starts the strobe;
      //   the live wait run reaches 65 > L_to at sample 66: closed by
      //   TIMEOUT there; no SHORT_HOLD after a timeout. RESYNC in 67-71
      //   (chip select active: nothing opens), IDLE after sample 72.
      // - sample 73 opens a cycle on the strobe from IDLE without chip
      //   select: NO_CS, T_cs 0 (SHORT_CS), T_as 1 (sample 72); chip select
      //   back in 74-143 is no CS_LOST, as it was inactive at the first
      //   strobe sample; the run reaches 65 at sample 137: TIMEOUT. RESYNC
      //   in 138-143, IDLE after sample 144.
      // - sample 145 opens a third NO_CS cycle, two strobe samples, closed
      //   by the idle sample 147: SHORT_CS, SHORT_ST (T_st 2), SHORT_HOLD
      //   (T_hold 0, no timeout), NO_CS.
      // - the nominal read: no flag.
      // The write cycles carry lane 0 only and the data of their last strobe
      // sample; each record is stamped three clocks after its close sample.
      closes[0] = s0 + 66;
      closes[1] = s0 + 137;
      closes[2] = s0 + 147;
      codes = '{9'h100, 9'h112, 9'h01E, 9'h000};
      for (int unsigned i = 0; i < 4; i++) begin
        trec_t rec = '0;
        bit write = i < 3;
        rec.kind = write ? K_WRITE : K_READ;
        rec.be = write ? 4'h1 : LMASK;
        rec.addr = write ? addr_w : addr_r;
        rec.data = (write ? data_w : rd_cyc.data) & DMASK;
        rec.viol = codes[i];
        rec.delta = 24'((i == 0) ? closes[0] + 3 - arm_clock : closes[i] - closes[i-1]);
        want.push_back(rec);
      end

      // The DUT against the reference model, every record and STATUS.
      readout("resync_cs", got);
      // The DUT against the records written down above.
      chk(got.size() == want.size(), $sformatf(
          "resync_cs: %0d records, expected %0d", got.size(), want.size()));
      foreach (got[i])
        if (i < want.size()) cmp_fields($sformatf("resync_cs record %0d", i), got[i], want[i]);
      // The reference model against the same records.
      mdl.held_records(mdl_recs);
      chk(mdl_recs.size() == want.size(), $sformatf(
          "resync_cs: the model holds %0d records, expected %0d", mdl_recs.size(), want.size()));
      foreach (mdl_recs[i])
        if (i < want.size())
          cmp_fields($sformatf("resync_cs model record %0d", i), mdl_recs[i], want[i]);
      // STOPPED in PRE, not triggered, four records held (no trigger index).
      rd_expect(A_STATUS, {16'd0, 8'd4, 4'd0, 1'b0, S_STOPPED}, 32'hFF00_FFFF);
      rd_expect(A_STAT_CYCLES, 4);
      rd_expect(A_STAT_VIOL_CYCLES, 3);
      rd_expect(A_STAT_VIOL_OR, 32'h11E);
    endtask

    // One- and two-clock i_trip pulses, longer ones, a glitch no edge sees and
    // a short pulse across one edge; deltas from the first sampling edges.
    task t_trip_pulse();
      trec_t got[$];
      longint unsigned firsts[$];
      int unsigned lens[5] = '{1, 2, 5, 1, 3};
      defaults();
      $display("CASE trip_pulse: pulses of 1, 2 and 5 clocks, a glitch, a short pulse");
      trig_setup(TC_KIND_RD | TC_KIND_WR, 0, 0, 0, 0, 32'h1FF, DEPTH - 1);
      @(posedge ctl.clk);
      trp.pulse(1, 4);  // not capturing: no record
      clocks(8);
      arm();
      for (int unsigned i = 0; i < 5; i++) begin
        clocks(3 + i);
        trp.pulse(lens[i], 1 + 2 * i);
        firsts.push_back(trp.last_first_edge);
        @(posedge ctl.clk);
      end
      clocks(5);
      trp.glitch(2, 5);
      @(posedge ctl.clk);
      clocks(5);
      trp.short_across_edge();
      firsts.push_back(trp.last_first_edge);
      @(posedge ctl.clk);
      clocks(10);
      stop();
      settle();
      readout("trip_pulse", got);
      chk(got.size() == firsts.size(), $sformatf(
          "trip_pulse: %0d trip records, expected %0d", got.size(), firsts.size()));
      foreach (got[i]) begin
        if (i < firsts.size()) begin
          // event p+2, stamped p+5; the first delta counts from the ARM clock
          longint unsigned exp_delta = (i == 0) ? firsts[0] + 5 - arm_clock : firsts[i] - firsts[i-1];
          chk(
              got[i].kind == K_TRIP && !got[i].mark && got[i].be == 0 && got[i].addr == 0 &&
                  got[i].data == 0 && got[i].viol == 0,
              $sformatf("trip_pulse record %0d: %s", i, rec_str(got[i])));
          chk(got[i].delta == exp_delta, $sformatf(
              "trip_pulse record %0d: delta %0d, expected %0d", i, got[i].delta, exp_delta));
        end
      end

      $display("CASE trip_nth: SRC_TRIP with N = 2");
      trig_setup(TC_SRC_TRIP | count_n(2), 0, 0, 0, 0, 0, 3);
      arm();
      for (int unsigned i = 0; i < 3; i++) begin
        clocks(4);
        trp.pulse(2, 5);
        @(posedge ctl.clk);
      end
      clocks(10);
      stop();
      settle();
      readout("trip_nth", got);
      chk(find_mark(got) == 1, $sformatf("trip_nth: marked record %0d, expected 1", find_mark(got)
          ));
    endtask

    // Reset during PRE, during POST and during a bus cycle; then a clean
    // capture.
    task t_reset_capture();
      trec_t got[$];
      host_cycle cyc[$];
      host_cycle c;
      logic [31:0] v;
      defaults();
      $display("CASE reset_pre: reset during PRE");
      trig_setup(TC_SRC_CYCLE | TC_KIND_WR | count_n(2), 0, 0, 0, 0, 32'h1FF, 5);
      limits_setup(2, 2, 4, 2, 30);
      wr(A_IRQ_ENABLE, 3);
      arm();
      run('{mk(1'b0, 1, uid(1)), mk(1'b1, 2, uid(2)), mk(1'b0, 1, uid(3))});
      do_reset(2);
      chk(mdl.cstate == S_IDLE, "reset_pre: model not IDLE");
      t_reset_values();
      rd(A_WINDOW, v, 1'b1);
      chk(ctl.irq == 1'b0, "reset_pre: o_irq high after reset");

      $display("CASE reset_post: reset during POST");
      trig_setup(TC_SRC_CYCLE | TC_KIND_WR | count_n(1), 0, 0, 0, 0, 32'h1FF, 2);
      wr(A_IRQ_ENABLE, 1);
      arm();
      run('{mk(1'b0, 1, uid(1)), mk(1'b1, 2, uid(2)), mk(1'b0, 1, uid(3))});
      settle(4);
      chk(mdl.cstate == S_POST, "reset_post: not in POST");
      do_reset(1);
      t_reset_values();
      readout("reset_post", got);
      chk(got.size() == 0, "reset_post: records held after reset");

      $display("CASE reset_in_cycle: reset in the middle of a strobe, re-arm at once");
      c = mk(1'b0, 3, uid(4));
      c.wait_w = 40;
      fork
        bus_cycle(c);
        begin
          clocks(10);
          do_reset(2);
          arm();
        end
      join
      settle();
      stop();
      settle();
      readout("reset_in_cycle", got);
      // decoded from the first sample after reset: address setup 0, strobe
      // from IDLE so T_cs = 0, the strobe clocks since reset
      if (got.size() == 1) begin
        chk(got[0].kind == K_READ && got[0].addr == (3 & AMASK) && got[0].data == (uid(4) & DMASK),
            $sformatf("reset_in_cycle: %s", rec_str(got[0])));
        chk(got[0].viol == 9'h003, $sformatf(
            "reset_in_cycle: violation %03h, expected 003", got[0].viol));
      end else fail($sformatf("reset_in_cycle: %0d records, expected 1", got.size()));

      $display("CASE reset_addr_change: a strobe across reset, new address at the first sample");
      begin
        logic [15:0] addr_old = 16'(3 & AMASK);
        logic [15:0] addr_new = 16'(2 & AMASK);
        logic [31:0] data = uid(5) & DMASK;
        fork
          begin
            // read strobe with wait states; samples s+1 to s+6 carry the old
            // address, s+7 on the new one, then three ready strobe clocks
            tgt.set_cycle(12, data, 3, 1'b0);
            repeat (6) host.drive(1'b0, 1'b0, '1, addr_old, data, 1'b0);
            repeat (6) host.drive(1'b0, 1'b0, '1, addr_new, data, 1'b0);
            repeat (3) host.drive(1'b0, 1'b0, '1, addr_new, data, 1'b0);
            host.held_addr = addr_new;
            host.idle(1);
          end
          begin
            // reset edges s+5 and s+6: the first sample after reset is s+7
            clocks(3);
            do_reset(2);
            arm();
          end
        join
        settle();
        stop();
        settle();
        readout("reset_addr_change", got);
        // the address differs from the reset clock's sample: T_as = 0, so
        // SHORT_AS; strobe from IDLE, T_cs = 0, so SHORT_CS
        if (got.size() == 1) begin
          chk(got[0].kind == K_READ && got[0].addr == addr_new && got[0].data == data, $sformatf(
              "reset_addr_change: %s", rec_str(got[0])));
          chk(got[0].viol == 9'h003, $sformatf(
              "reset_addr_change: violation %03h, expected 003", got[0].viol));
        end else fail($sformatf("reset_addr_change: %0d records, expected 1", got.size()));
      end

      $display("CASE reset_then_clean: a clean capture after reset");
      trig_setup(TC_SRC_CYCLE | TC_KIND_RD | TC_KIND_WR | count_n(1), 0, 0, DMASK, uid(6), 32'h1FF,
                 3);
      for (int unsigned i = 0; i < DEPTH + 4; i++) cyc.push_back(mk(i % 2 == 1, i, uid(i)));
      arm();
      run(cyc);
      settle();
      chk(mdl.cstate == S_DONE, "reset_then_clean: not DONE");
      readout("reset_then_clean", got);
      chk(find_mark(got) == 3, $sformatf("reset_then_clean: trigger index %0d", find_mark(got)));
    endtask

    // Every ERR case of doc/spec.rst, Wishbone slave, through the top.
    task t_wb_err();
      logic [31:0] v;
      logic [11:0] holes[$] = '{
          12'h00C,
          12'h054,
          12'h058,
          12'h05C,
          12'h06C,
          12'h08C,
          12'h090,
          12'h0F0,
          12'h0FC
      };
      logic [11:0] high[$] = '{12'h100, 12'h104, 12'h200, 12'h400, 12'h7F0, 12'h7FC};
      logic [11:0] ro[$] = '{
          A_ID,
          A_CONFIG0,
          A_CONFIG1,
          A_STATUS,
          A_STAT_CYCLES,
          A_STAT_VIOL_CYCLES,
          A_STAT_VIOL_OR
      };
      logic [11:0] locked[$] = '{
          A_TRIG_CTRL,
          A_TRIG_ADDR_VAL,
          A_TRIG_ADDR_MASK,
          A_TRIG_DATA_VAL,
          A_TRIG_DATA_MASK,
          A_TRIG_VIOL_MASK,
          A_PRE_DEPTH,
          A_LIMIT_AS,
          A_LIMIT_CS,
          A_LIMIT_ST,
          A_LIMIT_HOLD,
          A_LIMIT_TIMEOUT,
          A_POST_COUNT,
          A_SEQ_CTRL,
          A_TRIGA_CTRL,
          A_TRIGA_ADDR_VAL,
          A_TRIGA_ADDR_MASK,
          A_TRIGA_DATA_VAL,
          A_TRIGA_DATA_MASK,
          A_TRIGA_VIOL_MASK
      };
      logic [31:0] fields[$];
      trec_t got[$];
      host_cycle cyc[$];
      bit seen;
      do_reset(2);
      $display("CASE wb_err_map: holes in 0x000-0x0FF and 0x100-0x7FF");
      foreach (holes[i]) begin
        rd(holes[i], v, 1'b1);
        wr(holes[i], 32'hFFFF_FFFF, 4'hF, 1'b1);
      end
      foreach (high[i]) begin
        rd(high[i], v, 1'b1);
        wr(high[i], 32'hFFFF_FFFF, 4'hF, 1'b1);
      end
      $display("CASE wb_err_ro: writes to read-only registers and the window");
      foreach (ro[i]) wr(ro[i], 32'hFFFF_FFFF, 4'hF, 1'b1);
      wr(A_WINDOW, 32'h1, 4'hF, 1'b1);
      wr(12'hFFC, 32'h1, 4'hF, 1'b1);
      t_reset_values();
      $display("CASE wb_err_idle_window: window read with nothing held");
      rd(A_WINDOW, v, 1'b1);
      rd(A_WINDOW + 12'h00C, v, 1'b1);

      $display("CASE wb_fields: field widths and byte selects");
      fields = '{
          32'h0000_FF37,
          AMASK,
          AMASK,
          DMASK,
          DMASK,
          32'h1FF,
          32'(DEPTH - 1),
          32'(TMAX),
          32'(TMAX),
          32'(TMAX),
          32'(TMAX),
          32'(WMAX),
          32'h0000_FF01,
          32'hFFFF_0001,
          32'h0000_0037,
          AMASK,
          AMASK,
          DMASK,
          DMASK,
          32'h1FF
      };
      foreach (locked[i]) begin
        wr(locked[i], 32'hFFFF_FFFF);
        rd_expect(locked[i], fields[i]);
        wr(locked[i], 32'h0000_0000);
        rd_expect(locked[i], 0);
      end
      // back to the reset values of the registers with a nonzero one
      wr(A_TRIG_VIOL_MASK, 32'h1FF);
      wr(A_TRIGA_CTRL, 32'h30);
      wr(A_TRIGA_VIOL_MASK, 32'h1FF);
      wr(A_IRQ_ENABLE, 32'hFFFF_FFFF);
      rd_expect(A_IRQ_ENABLE, 3);
      wr(A_IRQ_ENABLE, 0);
      wr(A_TRIG_DATA_MASK, 32'hA5A5_A5A5, 4'b0010);
      rd_expect(A_TRIG_DATA_MASK, 32'h0000_A500 & DMASK);
      wr(A_TRIG_DATA_MASK, 32'h5A5A_5A5A, 4'b1101);
      rd_expect(A_TRIG_DATA_MASK, 32'h5A5A_A55A & DMASK);
      wr(A_TRIG_CTRL, 32'h0000_0135, 4'b0001);
      rd_expect(A_TRIG_CTRL, 32'h0000_0035);
      limits_setup(1, 1, 3, 1, 64);
      wr(A_CTRL, CTRL_ARM, 4'b1110);  // byte 0 not selected: no ARM
      clocks(2);
      chk(mdl.cstate == S_IDLE, "wb_fields: CTRL write without byte 0 armed");
      rd_expect(A_STATUS, 0);

      $display("CASE wb_abort: abandoned requests have no effect");
      wb.wb_abort(1'b1, A_TRIG_ADDR_VAL, 32'h1, 4'hF, 1'b1, seen);
      chk(!seen, "wb_abort: response to an abandoned write");
      wb.wb_abort(1'b1, A_CTRL, CTRL_ARM, 4'hF, 1'b0, seen);
      chk(!seen, "wb_abort: response to an abandoned CTRL write");
      wb.wb_abort(1'b0, A_ID, 0, 4'hF, 1'b0, seen);
      chk(!seen, "wb_abort: response to an abandoned read");
      rd_expect(A_TRIG_ADDR_VAL, 0);
      rd_expect(A_STATUS, 0);

      $display("CASE wb_err_capturing: configuration writes and window reads while capturing");
      trig_setup(TC_SRC_CYCLE | TC_KIND_RD | TC_KIND_WR | count_n(0), 0, 0, 0, 0, 32'h1FF, 3);
      arm();
      run('{mk(1'b1, 1, uid(1)), mk(1'b0, 2, uid(2))});
      foreach (locked[i]) wr(locked[i], 32'h0000_0002, 4'hF, 1'b1);
      rd_expect(A_TRIG_CTRL, TC_SRC_CYCLE | TC_KIND_RD | TC_KIND_WR);
      rd_expect(A_PRE_DEPTH, 3);
      rd_expect(A_LIMIT_ST, 3);
      rd(A_WINDOW, v, 1'b1);
      rd(A_WINDOW + 12'h014, v, 1'b1);
      wr(A_IRQ_ENABLE, 2);
      wr(A_IRQ_STATUS, 3);
      rd_expect(A_STATUS, 32'h0000_0201, 32'h0000_FFFF);
      for (int unsigned i = 0; i < DEPTH + 3; i++) cyc.push_back(mk(i % 2 == 0, i, uid(i)));
      run(cyc);
      settle();
      rd_expect(A_STATUS, 32'h0000_0001 | (32'(DEPTH) << 8), 32'h0000_FFFF);
      stop();
      settle();
      $display("CASE wb_err_held: window reads at and past the records held (full buffer)");
      readout("wb_err_held", got);
      chk(got.size() == DEPTH, $sformatf("wb_err_held: %0d held", got.size()));
      rd(A_WINDOW + 12'(16 * (DEPTH - 1) + 12), v);
      if (DEPTH < 128) begin
        rd(A_WINDOW + 12'(16 * DEPTH), v, 1'b1);
        rd(A_WINDOW + 12'(16 * DEPTH + 4), v, 1'b1);
        rd(12'hFF0, v, 1'b1);
        rd(12'hFFC, v, 1'b1);
      end
      wr(A_WINDOW + 12'h010, 32'h0, 4'hF, 1'b1);
      $display("CASE wb_err_partial: window read at held after a short capture");
      arm();
      run('{mk(1'b1, 1, uid(1)), mk(1'b0, 2, uid(2)), mk(1'b1, 1, uid(3))});
      settle();
      stop();
      settle();
      readout("wb_err_partial", got);
      rd(A_WINDOW + 12'(16 * 3 + 8), v, 1'b1);
      rd(A_WINDOW + 12'(16 * 2 + 8), v);
    endtask

    // TS_WRAP markers after 2^TS_W - 1 clocks without a record; a record in
    // the wrap clock takes the delta itself.
    task t_ts_wrap();
      trec_t got[$];
      host_cycle c = mk(1'b1, 1, uid(1));
      longint unsigned k;
      defaults();
      if (TS_W > 12) begin
        $display("CASE ts_wrap: skipped at TS_W %0d (run on a TS_W 8 build)", TS_W);
        return;
      end
      $display("CASE ts_wrap: markers every %0d idle clocks, a record in a wrap clock", TSMAX);
      trig_setup(TC_KIND_RD | TC_KIND_WR, 0, 0, 0, 0, 32'h1FF, DEPTH - 1);
      arm();
      // stamped in a + 3*TSMAX, where ts reads TSMAX: no marker there
      k = arm_clock + 3 * TSMAX - 3;
      run_closing_at(c, k);
      host.idle(TSMAX + 10);
      stop();
      settle();
      readout("ts_wrap", got);
      if (got.size() == 4) begin
        for (int unsigned i = 0; i < 4; i++) begin
          trec_t exp = '0;
          exp.kind  = (i == 2) ? K_WRITE : K_TS_WRAP;
          exp.delta = 24'(TSMAX);
          if (i == 2) begin
            exp.be   = LMASK;
            exp.addr = 1;
            exp.data = uid(1) & DMASK;
          end
          chk(got[i] == exp, $sformatf(
              "ts_wrap record %0d: %s, expected %s", i, rec_str(got[i]), rec_str(exp)));
        end
      end else fail($sformatf("ts_wrap: %0d records, expected 4", got.size()));

      begin
        host_cycle c2 = mk(1'b0, 2, uid(2));
        longint unsigned a;
        $display("CASE ts_wrap_arm: ARM in a wrap clock makes no marker");
        calibrate_ctrl();
        arm();
        // no record since ARM: ts reads TSMAX in a + TSMAX, the wrap clock
        a = arm_clock + TSMAX;
        wait_until(a - ctrl_latency);
        arm();
        chk(arm_clock == a, $sformatf(
            "ts_wrap_arm: ARM pulse in clock %0d, aimed at %0d", arm_clock, a));
        k = a + 20;
        run_closing_at(c2, k);
        settle();
        stop();
        settle();
        readout("ts_wrap_arm", got);
        if (got.size() == 1)
          chk(got[0].kind == K_READ && got[0].delta == k + 3 - a, $sformatf(
              "ts_wrap_arm: %s, expected the READ with delta %0d", rec_str(got[0]), k + 3 - a));
        else fail($sformatf("ts_wrap_arm: %0d records, expected 1 (no marker)", got.size()));
      end
    endtask

    // STOP before the trigger, short and wrapped; STOP in POST; STOP elsewhere.
    task t_stop_pre();
      trec_t got[$];
      host_cycle cyc[$];
      defaults();
      $display("CASE stop_pre_short: STOP in PRE before the buffer wraps");
      trig_setup(TC_SRC_CYCLE | TC_KIND_RD | TC_KIND_WR | count_n(1), AMASK, 0, DMASK, 32'h1, 0, 4);
      for (int unsigned i = 0; i < 7; i++) cyc.push_back(mk(i % 2 == 0, 1 + i % 2, uid(i)));
      arm();
      run(cyc);
      settle();
      stop();
      settle();
      chk(mdl.cstate == S_STOPPED, "stop_pre_short: not STOPPED");
      readout("stop_pre_short", got);
      chk(got.size() == 7 && find_mark(got) < 0, $sformatf("stop_pre_short: %0d records", got.size()
          ));
      foreach (got[i])
        if (i < cyc.size()) expect_cycle("stop_pre_short", i, got[i], cyc[i], 9'h000);
      rd_expect(A_IRQ_STATUS, 0);

      $display("CASE stop_pre_wrapped: STOP in PRE after %0d cycles keeps the last %0d", DEPTH + 9,
               DEPTH);
      cyc.delete();
      for (int unsigned i = 0; i < DEPTH + 9; i++) cyc.push_back(mk(i % 2 == 0, 1 + i % 2, uid(i)));
      arm();
      run(cyc);
      settle();
      stop();
      settle();
      readout("stop_pre_wrapped", got);
      chk(got.size() == DEPTH, $sformatf("stop_pre_wrapped: %0d records", got.size()));
      foreach (got[i]) expect_cycle("stop_pre_wrapped", i, got[i], cyc[9+i], 9'h000);

      begin
        host_cycle c = mk(1'b1, 2, uid(20));
        longint unsigned k;
        $display(
            "CASE stop_stats: a cycle record at the trigger stage in the STOP clock is counted, not held");
        calibrate_ctrl();
        trig_setup(TC_KIND_RD | TC_KIND_WR | count_n(0), 0, 0, 0, 0, 32'h1FF, 4);
        arm();
        run('{mk(1'b1, 1, uid(21)), mk(1'b0, 2, uid(22))});
        @(posedge ctl.clk);
        k = now() + cyc_len(c) + 4 + ctrl_latency;
        fork
          run_closing_at(c, k);
          begin
            // STOP pulse in clock k + 2, the trigger stage of the third cycle:
            // the stage accepts it (still capturing) and the statistics count
            // it in k + 3, but it reaches the FIFO after the capture ended
            wait_until(k + 2 - ctrl_latency);
            stop();
          end
        join
        chk(mdl.stop_clk == k + 2, $sformatf(
            "stop_stats: STOP pulse in clock %0d, aimed at %0d", mdl.stop_clk, k + 2));
        settle();
        rd_expect(A_STAT_CYCLES, 3);
        readout("stop_stats", got);
        chk(got.size() == 2, $sformatf("stop_stats: %0d records, expected 2", got.size()));
      end

      $display("CASE stop_post: STOP in POST keeps what is held");
      trig_setup(TC_SRC_CYCLE | TC_KIND_RD | TC_KIND_WR | count_n(1), 0, 0, DMASK, uid(3), 0, 2);
      cyc.delete();
      for (int unsigned i = 0; i < 8; i++) cyc.push_back(mk(i % 2 == 0, 1 + i % 2, uid(i)));
      arm();
      run(cyc);
      settle();
      chk(mdl.cstate == S_POST, "stop_post: not in POST");
      stop();
      settle();
      readout("stop_post", got);
      chk(got.size() == 7 && find_mark(got) == 2, $sformatf(
          "stop_post: %0d records, mark %0d", got.size(), find_mark(got)));
      rd_expect(A_IRQ_STATUS, 1);
      wr(A_IRQ_STATUS, 3);
      stop();  // ignored in STOPPED
      clocks(2);
      chk(mdl.cstate == S_STOPPED, "stop_post: second STOP changed the state");
    endtask

    // ARM during PRE and during POST restarts the capture.
    task t_rearm();
      trec_t got[$];
      host_cycle cyc[$];
      defaults();
      $display("CASE rearm_pre: ARM again during PRE");
      trig_setup(TC_SRC_CYCLE | TC_KIND_RD | TC_KIND_WR | count_n(2), AMASK, 2, 0, 0, 0, 6);
      arm();
      run('{mk(1'b1, 2, uid(1)), mk(1'b0, 1, uid(2)), mk(1'b1, 3, uid(3))});
      settle(3);
      arm();  // the earlier address-2 event no longer counts
      run('{mk(1'b1, 2, uid(4)), mk(1'b0, 1, uid(5)), mk(1'b1, 2, uid(6)), mk(1'b0, 1, uid(7))});
      settle();
      stop();
      settle();
      readout("rearm_pre", got);
      chk(got.size() == 4 && find_mark(got) == 2, $sformatf(
          "rearm_pre: %0d records, mark %0d", got.size(), find_mark(got)));
      if (got.size() > 0)
        chk(got[0].data == (uid(4) & DMASK), "rearm_pre: first record is not the first after ARM");

      $display("CASE rearm_post: ARM again during POST");
      trig_setup(TC_SRC_CYCLE | TC_KIND_RD | TC_KIND_WR | count_n(1), AMASK, 2, 0, 0, 0, 1);
      arm();
      run('{mk(1'b1, 2, uid(8)), mk(1'b0, 1, uid(9))});
      settle(3);
      chk(mdl.cstate == S_POST, "rearm_post: not in POST");
      arm();
      for (int unsigned i = 0; i < DEPTH + 2; i++)
        cyc.push_back(mk(i % 2 == 0, 1 + 2 * (i % 2), uid(i)));
      run(cyc);
      settle();
      stop();
      settle();
      readout("rearm_post", got);
      chk(find_mark(got) < 0 && got.size() == DEPTH, $sformatf(
          "rearm_post: %0d records, mark %0d (no address-2 cycle after the re-arm)",
          got.size(),
          find_mark(
              got
          )
          ));

      begin
        host_cycle c = mk(1'b1, 2, uid(30));
        longint unsigned k;
        longint unsigned a;
        $display("CASE rearm_boundary: ARM in a cycle's trigger-stage clock, a trip in the next");
        calibrate_ctrl();
        trig_setup(TC_SRC_CYCLE | TC_SRC_TRIP | TC_KIND_RD | TC_KIND_WR | count_n(1), AMASK, 2, 0,
                   0, 0, 2);
        arm();
        run('{mk(1'b0, 1, uid(31))});
        @(posedge ctl.clk);
        // the address-2 cycle closes in sample k and would fire at its trigger
        // stage k + 2, the ARM clock a; the trip event reaches the stage in
        // a + 1 (first sampled at k - 1) and is the first event of the new capture
        k = now() + cyc_len(c) + 4 + ctrl_latency;
        a = k + 2;
        fork
          run_closing_at(c, k);
          begin
            wait_until(k - 2);
            trp.pulse(1, 3);
          end
          begin
            wait_until(a - ctrl_latency);
            arm();
          end
        join
        chk(arm_clock == a, $sformatf(
            "rearm_boundary: ARM pulse in clock %0d, aimed at %0d", arm_clock, a));
        chk(trp.last_first_edge == k - 1, $sformatf(
            "rearm_boundary: trip first sampled at %0d, aimed at %0d", trp.last_first_edge, k - 1));
        run('{mk(1'b0, 1, uid(32)), mk(1'b1, 2, uid(33))});
        settle();
        stop();
        settle();
        // the dropped cycle is neither held nor counted
        rd_expect(A_STAT_CYCLES, 2);
        readout("rearm_boundary", got);
        if (got.size() == 3) begin
          chk(got[0].kind == K_TRIP && got[0].mark && got[0].delta == 2, $sformatf(
              "rearm_boundary record 0: %s, expected the marked TRIP with delta 2", rec_str(got[0])
              ));
          chk(got[1].kind == K_READ && got[2].kind == K_WRITE && !got[1].mark && !got[2].mark,
              $sformatf("rearm_boundary records 1, 2: %s / %s", rec_str(got[1]), rec_str(got[2])));
        end else fail($sformatf("rearm_boundary: %0d records, expected 3", got.size()));
      end
    endtask

    // ------------------------------------------------------ byte lanes
    // The data compare by byte lane (doc/spec.rst, Trigger): every mask
    // pattern over the lanes against every set of written lanes, with the
    // carried lanes matching or one masked bit off, and the lanes not written
    // showing random data or the very value compared; reads with a matching
    // and a missing lane. Each case is one capture: the cycle under test,
    // then a read that always matches; the mark says which one fired.
    function logic [7:0] lane_of(logic [31:0] v, int unsigned lane);
      return v[8*lane+:8];
    endfunction

    task byte_lane_case(input string tag, input host_cycle c, input logic [31:0] dmask,
                        input logic [31:0] dval, input bit exp_hit, ref int unsigned n_hit,
                        ref int unsigned n_miss);
      trec_t got[$];
      host_cycle sentinel = mk(1'b0, 2, dval & DMASK);
      wr(A_TRIG_DATA_MASK, dmask);
      wr(A_TRIG_DATA_VAL, dval);
      arm();
      run('{c, sentinel});
      settle();
      stop();
      settle();
      readout(tag, got);
      chk(got.size() == 2 && find_mark(got) == (exp_hit ? 0 : 1), $sformatf(
          "%s: %s with dmask %h dval %h: marked record %0d of %0d, expected %0d (%s)",
          tag,
          c.sprint(),
          dmask,
          dval,
          find_mark(
              got
          ),
          got.size(),
          exp_hit ? 0 : 1,
          exp_hit ? "match" : "miss"
          ));
      if (exp_hit) n_hit++;
      else n_miss++;
    endtask

    task t_byte_lane();
      int unsigned n_hit = 0;
      int unsigned n_miss = 0;
      defaults();
      $display("CASE byte_lane: data compare by byte lane, %0d lane(s)", LANES);
      trig_setup(TC_SRC_CYCLE | TC_KIND_RD | TC_KIND_WR | count_n(1), 0, 0, 0, 0, 0, 1);
      for (int unsigned mset = 1; mset < (1 << LANES); mset++) begin
        for (int unsigned lset = 0; lset <= (1 << LANES); lset++) begin
          // lset 1 .. 2^LANES-1: a write of those lanes; 2^LANES: a read
          for (int unsigned variant = 0; variant < 3; variant++) begin
            bit is_read = lset == (1 << LANES);
            logic [3:0] carried = is_read ? LMASK : 4'(lset);
            logic [31:0] dmask = 0;
            logic [31:0] dval = $urandom & DMASK;
            logic [31:0] data = 0;
            bit exp_hit;
            int unsigned off_lane = LANES;
            host_cycle c;
            if (lset == 0) continue;
            // variant 0: carried lanes match, idle lanes random; 1: carried
            // lanes match, idle lanes show the compared value; 2: one masked
            // bit off on a carried lane
            for (int unsigned l = 0; l < LANES; l++) begin
              logic [7:0] m = mset[l] ? 8'($urandom_range(1, 255)) : 8'h00;
              logic [7:0] dv = lane_of(dval, l);
              logic [7:0] lane_data;
              dmask[8*l+:8] = m;
              if (carried[l]) lane_data = (dv & m) | (8'($urandom) & ~m);
              else if (variant == 1) lane_data = dv;
              else lane_data = 8'($urandom);
              data[8*l+:8] = lane_data;
              if (variant == 2 && carried[l] && m != 0 && off_lane == LANES) off_lane = l;
            end
            if (variant == 2) begin
              logic [7:0] m;
              if (off_lane == LANES) continue;
              m = dmask[8*off_lane+:8];
              // flip the lowest masked bit of that lane
              data[8*off_lane+:8] = data[8*off_lane+:8] ^ (m & ~(m - 8'd1));
            end
            exp_hit = ((mset & ~carried) == 0) && variant != 2;
            c = mk(!is_read, 1, data);
            if (!is_read) c.lanes = carried;
            byte_lane_case(
                $sformatf("byte_lane m%0h %s%0h v%0d", mset, is_read ? "rd" : "wr", carried, variant
                ), c, dmask, dval, exp_hit, n_hit, n_miss);
          end
        end
      end
      $display("byte_lane: %0d lane(s), %0d matches and %0d misses checked", LANES, n_hit, n_miss);
      chk(n_hit > 0 && n_miss > 0, "byte_lane: no match or no miss ran");
      trig_setup(TC_KIND_RD | TC_KIND_WR, 0, 0, 0, 0, 32'h1FF, 0);
    endtask

    // -------------------------------------------------- sequence trigger
    // Stage B on reads at address 2, stage A on writes at address 1 unless a
    // case says otherwise (addresses 2 and 1 differ at ADDR_W 1 too).
    localparam logic [31:0] B_READ2 = TC_SRC_CYCLE | TC_KIND_RD;
    localparam logic [31:0] A_WRITE1 = TC_SRC_CYCLE | TC_KIND_WR;

    task seq_std(input int unsigned n, input int unsigned window);
      trig_setup(B_READ2 | count_n(n), AMASK, 2, 0, 0, 0, 8);
      seq_setup(1'b1, window, A_WRITE1, AMASK, 1, 0, 0, 0);
    endtask

    function host_cycle a_cyc(int unsigned i);
      return mk(1'b1, 1, uid(i));
    endfunction

    function host_cycle b_cyc(int unsigned i);
      return mk(1'b0, 2, uid(i));
    endfunction

    // Ends the capture if still running and reads it back.
    task seq_finish(input string tag, output trec_t got[$]);
      settle();
      if (mdl.capturing()) stop();
      settle();
      readout(tag, got);
    endtask

    task seq_expect_mark(input string tag, input trec_t got[$], input int exp_mark,
                         input int unsigned exp_n);
      chk(find_mark(got) == exp_mark && got.size() == exp_n, $sformatf(
          "%s: marked record %0d of %0d, expected %0d of %0d",
          tag,
          find_mark(
              got
          ),
          got.size(),
          exp_mark,
          exp_n
          ));
    endtask

    // STATUS.SEQ_ARMED read now, against a value from the case's own timing.
    task seq_armed_expect(input string tag, input bit exp);
      logic [31:0] st;
      rd(A_STATUS, st);
      chk(st[ST_SEQ_ARMED] == exp, $sformatf(
          "%s: STATUS.SEQ_ARMED %b, expected %b", tag, st[ST_SEQ_ARMED], exp));
    endtask

    // A, then B closing `distance` clocks after A (trigger-stage clocks differ
    // by the same), with window W.
    task seq_window_case(input string tag, input int unsigned window, input int unsigned distance,
                         input bit exp_fire);
      trec_t got[$];
      host_cycle a = a_cyc(1);
      host_cycle b = b_cyc(2);
      longint unsigned k;
      $display("CASE %s: A, then B %0d clocks later, WINDOW %0d", tag, distance, window);
      seq_std(1, window);
      arm();
      run('{mk(1'b0, 3, uid(0))});
      seq_armed_expect(tag, 1'b0);
      @(posedge ctl.clk);
      k = now() + cyc_len(a) + 2;
      run_closing_at(a, k);
      // A at the trigger stage in k + 2; the window is open from k + 3
      if (distance >= 16) begin
        clocks(3);
        seq_armed_expect(tag, 1'b1);
      end
      run_closing_at(b, k + distance);
      seq_finish(tag, got);
      seq_expect_mark(tag, got, exp_fire ? 2 : -1, 3);
      if (!exp_fire) chk(mdl.cstate == S_STOPPED, $sformatf("%s: trigger fired", tag));
    endtask

    task t_seq();
      trec_t got[$];
      longint unsigned k;
      defaults();
      seq_window_case("seq_inside", 20, 19, 1'b1);
      seq_window_case("seq_edge", 20, 20, 1'b1);
      seq_window_case("seq_past", 20, 21, 1'b0);
      seq_window_case("seq_edge_short", 8, 8, 1'b1);
      seq_window_case("seq_past_short", 8, 9, 1'b0);

      $display("CASE seq_expired_status: SEQ_ARMED clears when the window expires");
      seq_std(1, 12);
      arm();
      run('{a_cyc(1)});
      clocks(20);
      seq_armed_expect("seq_expired_status", 1'b0);
      seq_finish("seq_expired_status", got);
      seq_expect_mark("seq_expired_status", got, -1, 1);

      $display("CASE seq_b_first: B before any A is not counted");
      seq_std(1, 0);
      arm();
      run('{b_cyc(1), b_cyc(2), a_cyc(3), b_cyc(4), b_cyc(5)});
      seq_finish("seq_b_first", got);
      seq_expect_mark("seq_b_first", got, 3, 5);

      $display("CASE seq_a_repeat: a second A restarts the window from its own clock");
      seq_std(1, 20);
      arm();
      @(posedge ctl.clk);
      k = now() + cyc_len(a_cyc(1)) + 2;
      run_closing_at(a_cyc(1), k);
      run_closing_at(a_cyc(2), k + 15);
      // 33 clocks after the first A, 18 after the second
      run_closing_at(b_cyc(3), k + 33);
      seq_finish("seq_a_repeat", got);
      seq_expect_mark("seq_a_repeat", got, 2, 3);

      $display("CASE seq_a_repeat_late: without the second A, B 33 clocks later is outside");
      seq_std(1, 20);
      arm();
      @(posedge ctl.clk);
      k = now() + cyc_len(a_cyc(1)) + 2;
      run_closing_at(a_cyc(1), k);
      run_closing_at(mk(1'b0, 3, uid(2)), k + 15);
      run_closing_at(b_cyc(3), k + 33);
      seq_finish("seq_a_repeat_late", got);
      seq_expect_mark("seq_a_repeat_late", got, -1, 3);

      $display("CASE seq_n2_window: N = 2, both B events in one window");
      seq_std(2, 40);
      arm();
      @(posedge ctl.clk);
      k = now() + cyc_len(a_cyc(1)) + 2;
      run_closing_at(a_cyc(1), k);
      run_closing_at(b_cyc(2), k + 10);
      run_closing_at(b_cyc(3), k + 20);
      run_closing_at(b_cyc(4), k + 30);
      seq_finish("seq_n2_window", got);
      seq_expect_mark("seq_n2_window", got, 2, 4);

      $display("CASE seq_n2_expiry: N = 2, the count is cleared when the window expires");
      seq_std(2, 20);
      arm();
      @(posedge ctl.clk);
      k = now() + cyc_len(a_cyc(1)) + 2;
      run_closing_at(a_cyc(1), k);
      run_closing_at(b_cyc(2), k + 10);  // count 1
      // expiry in k + 21; A again in k + 30
      run_closing_at(a_cyc(3), k + 30);
      run_closing_at(b_cyc(4), k + 40);  // count 1 again
      run_closing_at(b_cyc(5), k + 48);  // count 2: fires
      seq_finish("seq_n2_expiry", got);
      seq_expect_mark("seq_n2_expiry", got, 4, 5);

      $display("CASE seq_n2_rearm: N = 2, a new A inside the window keeps the count");
      seq_std(2, 20);
      arm();
      @(posedge ctl.clk);
      k = now() + cyc_len(a_cyc(1)) + 2;
      run_closing_at(a_cyc(1), k);
      run_closing_at(b_cyc(2), k + 10);  // count 1
      run_closing_at(a_cyc(3), k + 18);  // window from k + 18
      run_closing_at(b_cyc(4), k + 34);  // count 2 inside the new window
      seq_finish("seq_n2_rearm", got);
      seq_expect_mark("seq_n2_rearm", got, 3, 4);

      $display("CASE seq_window0: WINDOW 0, B 400 clocks after A");
      seq_std(1, 0);
      arm();
      run('{a_cyc(1)});
      clocks(200);
      seq_armed_expect("seq_window0", 1'b1);
      clocks(200);
      run('{b_cyc(2)});
      seq_finish("seq_window0", got);
      // a short timestamp (TS_W 8) puts TS_WRAP markers in the idle stretch
      for (int i = got.size() - 1; i >= 0; i--) if (got[i].kind == K_TS_WRAP) got.delete(i);
      seq_expect_mark("seq_window0", got, 1, 2);
      seq_armed_expect("seq_window0 after the trigger", 1'b0);

      $display("CASE seq_a_and_b: a record matching both stages arms only, however often");
      trig_setup(TC_SRC_CYCLE | TC_KIND_WR | count_n(1), AMASK, 2, 0, 0, 0, 8);
      seq_setup(1'b1, 0, TC_SRC_CYCLE | TC_KIND_WR, AMASK, 2, DMASK, uid(1), 0);
      arm();
      run('{mk(1'b1, 2, uid(1)), mk(1'b1, 2, uid(1)), mk(1'b1, 2, uid(2)), mk(1'b1, 2, uid(3))});
      seq_finish("seq_a_and_b", got);
      seq_expect_mark("seq_a_and_b", got, 2, 4);

      $display("CASE seq_trip_a: an overcurrent trip as A, a write to the drive as B");
      trig_setup(TC_SRC_CYCLE | TC_KIND_WR | count_n(1), AMASK, 2, 0, 0, 0, 8);
      seq_setup(1'b1, 30, TC_SRC_TRIP, 0, 0, 0, 0, 0);
      arm();
      run('{mk(1'b1, 2, uid(1))});  // before the trip: not counted
      @(posedge ctl.clk);
      trp.pulse(1, 3);
      @(posedge ctl.clk);
      // trip event at the trigger stage in p + 4; the write closes 16 later
      run_closing_at(mk(1'b1, 2, uid(2)), trp.last_first_edge + 14);
      seq_finish("seq_trip_a", got);
      seq_expect_mark("seq_trip_a", got, 2, 3);
      if (got.size() == 3) chk(got[1].kind == K_TRIP, "seq_trip_a: record 1 is not the trip");

      $display("CASE seq_trip_a_late: the write 31 clocks after the trip is outside WINDOW 30");
      arm();
      @(posedge ctl.clk);
      trp.pulse(1, 3);
      @(posedge ctl.clk);
      run_closing_at(mk(1'b1, 2, uid(2)), trp.last_first_edge + 33);
      seq_finish("seq_trip_a_late", got);
      seq_expect_mark("seq_trip_a_late", got, -1, 2);

      $display("CASE seq_viol_a: a violation as A");
      trig_setup(B_READ2 | count_n(1), AMASK, 2, 0, 0, 0, 8);
      seq_setup(1'b1, 0, TC_SRC_VIOL, 0, 0, 0, 0, 32'(1 << V_SHORT_ST));
      begin
        host_cycle short_st = mk(1'b0, 1, uid(2));
        host_cycle short_hold = mk(1'b1, 1, uid(3));
        short_st.t_st = 2;
        short_hold.t_hold = 0;  // SHORT_HOLD: not in stage A's mask
        arm();
        run('{b_cyc(1), short_hold, b_cyc(4), short_st, b_cyc(5)});
      end
      seq_finish("seq_viol_a", got);
      seq_expect_mark("seq_viol_a", got, 4, 5);

      for (int unsigned order = 0; order < 2; order++) begin
        host_cycle c = mk(1'b1, 2, uid(9));
        string tag = (order == 0) ? "seq_same_clock_a_cycle" : "seq_same_clock_a_trip";
        $display(
            "CASE %s: cycle and trip records in one clock, %s", tag,
            (order == 0) ? "A the cycle, B the trip: the trip counts" : "A the trip, B the cycle: the cycle is taken first and does not count");
        if (order == 0) begin
          trig_setup(TC_SRC_TRIP | count_n(1), 0, 0, 0, 0, 0, 8);
          seq_setup(1'b1, 0, TC_SRC_CYCLE | TC_KIND_WR, AMASK, 2, 0, 0, 0);
        end else begin
          trig_setup(TC_SRC_CYCLE | TC_KIND_WR | count_n(1), AMASK, 2, 0, 0, 0, 8);
          seq_setup(1'b1, 0, TC_SRC_TRIP, 0, 0, 0, 0, 0);
        end
        arm();
        run('{mk(1'b0, 1, uid(7))});
        @(posedge ctl.clk);
        k = now() + cyc_len(c) + 2;
        fork
          run_closing_at(c, k);
          begin
            wait_until(k - 3);
            trp.pulse(1, 3);
          end
        join
        run('{mk(1'b1, 2, uid(6))});
        seq_finish(tag, got);
        if (got.size() == 4) begin
          chk(got[1].kind == K_WRITE && got[2].kind == K_TRIP && got[2].delta == 0, $sformatf(
              "%s: records 1, 2 are %s / %s", tag, rec_str(got[1]), rec_str(got[2])));
          seq_expect_mark(tag, got, (order == 0) ? 2 : 3, 4);
        end else fail($sformatf("%s: %0d records, expected 4", tag, got.size()));
      end

      $display("CASE seq_off: SEQ_EN 0 ignores stage A (release-1 behaviour)");
      trig_setup(B_READ2 | count_n(1), AMASK, 2, 0, 0, 0, 8);
      seq_setup(1'b0, 5, A_WRITE1, AMASK, 1, 0, 0, 0);
      arm();
      run('{mk(1'b0, 3, uid(1)), b_cyc(2), a_cyc(3)});
      seq_finish("seq_off", got);
      seq_expect_mark("seq_off", got, 1, 3);

      $display("CASE seq_locked: SEQ_CTRL and TRIGA_* refused while capturing");
      seq_std(1, 20);
      arm();
      wr(A_SEQ_CTRL, 0, 4'hF, 1'b1);
      wr(A_TRIGA_CTRL, 0, 4'hF, 1'b1);
      wr(A_TRIGA_ADDR_VAL, 0, 4'hF, 1'b1);
      rd_expect(A_SEQ_CTRL, (32'd20 << SEQ_WINDOW_LSB) | SEQ_EN);
      rd_expect(A_TRIGA_ADDR_VAL, 1 & AMASK);
      stop();
      settle();
      defaults();
    endtask

    // ------------------------------------------- post-trigger stop count
    task post_case(input string tag, input int unsigned pre, input int unsigned prior,
                   input int unsigned count);
      logic [31:0] v;
      post_setup(1'b1, count);
      $display("CASE %s: POST_COUNT %0d, PRE_DEPTH %0d, %0d cycles before the trigger", tag, count,
               pre, prior);
      wr(A_IRQ_STATUS, 3);
      pretrigger_case(tag, pre, prior, 1'b0);
      rd(A_IRQ_STATUS, v);
      chk(v[1] == 1'b1, $sformatf("%s: IRQ_STATUS.DONE not set", tag));
    endtask

    task t_post();
      trec_t got[$];
      int unsigned pre = DEPTH / 2;
      int unsigned room = DEPTH - 1 - pre;
      int unsigned counts[4] = '{0, 1, room / 2, room + 3};
      string names[4] = '{"0", "1", "mid", "above_room"};
      string hist[2] = '{"full", "short"};
      defaults();
      wr(A_IRQ_ENABLE, 3);
      for (int unsigned h = 0; h < 2; h++) begin
        for (int unsigned i = 0; i < 4; i++) begin
          // full history (more cycles before the trigger than PRE_DEPTH) or short
          post_case($sformatf("post_%s_%s", names[i], hist[h]), pre, (h == 0) ? DEPTH + 5 : pre / 2,
                    counts[i]);
        end
      end
      post_case("post_pre0_1", 0, 3, 1);
      post_case("post_premax_5", DEPTH - 1, DEPTH + 2, 5);

      $display("CASE post_disabled: ENABLE 0 with COUNT 2 keeps the room left");
      post_setup(1'b0, 2);
      pretrigger_case("post_disabled", pre, DEPTH + 1, 1'b0);

      $display("CASE post_stop: STOP before the count is reached");
      post_setup(1'b1, 10);
      trig_setup(TC_SRC_CYCLE | TC_KIND_RD | TC_KIND_WR | count_n(1), 0, 0, DMASK, uid(6), 32'h1FF,
                 4);
      arm();
      for (int unsigned i = 0; i < 10; i++) bus_cycle(mk(i % 2 == 0, i, uid(i)));
      settle();
      chk(mdl.cstate == S_POST, "post_stop: not in POST after 3 records past the trigger");
      stop();
      settle();
      readout("post_stop", got);
      seq_expect_mark("post_stop", got, 4, 8);
      chk(mdl.cstate == S_STOPPED, "post_stop: not STOPPED");

      $display("CASE post_rearm: ARM during POST restarts with the count");
      arm();
      for (int unsigned i = 0; i < 9; i++) bus_cycle(mk(i % 2 == 0, i, uid(i)));
      settle();
      chk(mdl.cstate == S_POST, "post_rearm: not in POST");
      arm();
      for (int unsigned i = 0; i < 30; i++) bus_cycle(mk(i % 2 == 0, i, uid(i)));
      settle();
      chk(mdl.cstate == S_DONE, "post_rearm: not DONE after the count");
      readout("post_rearm", got);
      seq_expect_mark("post_rearm", got, 4, 15);
      if (got.size() == 15) chk(got[0].data == (uid(2) & DMASK), "post_rearm: wrong first record");

      $display("CASE post_locked: POST_COUNT refused while capturing");
      arm();
      wr(A_POST_COUNT, 0, 4'hF, 1'b1);
      rd_expect(A_POST_COUNT, (32'd10 << POST_COUNT_LSB) | POST_EN);
      stop();
      settle();
      defaults();
    endtask

    // ------------------------------------------- lock rule, back to back
    // The registers locked while capturing and in the ARM pulse clock
    // (specification, Wishbone slave), with their implemented bits (Registers).
    task locked_map(output logic [11:0] addrs[$], output logic [31:0] fields[$]);
      addrs = '{
          A_TRIG_CTRL,
          A_TRIG_ADDR_VAL,
          A_TRIG_ADDR_MASK,
          A_TRIG_DATA_VAL,
          A_TRIG_DATA_MASK,
          A_TRIG_VIOL_MASK,
          A_PRE_DEPTH,
          A_POST_COUNT,
          A_LIMIT_AS,
          A_LIMIT_CS,
          A_LIMIT_ST,
          A_LIMIT_HOLD,
          A_LIMIT_TIMEOUT,
          A_SEQ_CTRL,
          A_TRIGA_CTRL,
          A_TRIGA_ADDR_VAL,
          A_TRIGA_ADDR_MASK,
          A_TRIGA_DATA_VAL,
          A_TRIGA_DATA_MASK,
          A_TRIGA_VIOL_MASK
      };
      fields = '{
          TC_FIELDS,
          AMASK,
          AMASK,
          DMASK,
          DMASK,
          32'h1FF,
          32'(DEPTH - 1),
          POST_FIELDS,
          32'(TMAX),
          32'(TMAX),
          32'(TMAX),
          32'(TMAX),
          32'(WMAX),
          SEQ_FIELDS,
          TA_FIELDS,
          AMASK,
          AMASK,
          DMASK,
          DMASK,
          32'h1FF
      };
    endtask

    // A register's value as the reference model holds it.
    function logic [31:0] model_value(logic [11:0] a);
      bit err;
      logic [31:0] v;
      mdl.decide(1'b0, a[11:2], err, v);
      if (err) fail($sformatf("model_value: 0x%03h is not a readable register", a));
      return v;
    endfunction

    // Two transfers back to back: the second request is decided in the clock
    // right after the first response clock. Each response is checked against
    // the caller's expectation from the specification, and every clock against
    // the model as well. Returns the first response clock and the second
    // read's data.
    task xfer_pair(input string tag, input bit we1, input logic [11:0] a1, input logic [31:0] d1,
                   input bit exp_err1, input bit we2, input logic [11:0] a2, input logic [31:0] d2,
                   input bit exp_err2, output longint unsigned resp1_clk,
                   output logic [31:0] rdata2);
      logic [31:0] rdata1;
      logic err1;
      logic err2;
      longint unsigned req1_clk;
      wb.wb_xfer_pair(we1, a1, d1, 4'hF, we2, a2, d2, 4'hF, rdata1, err1, rdata2, err2, req1_clk,
                      resp1_clk);
      chk(resp1_clk == req1_clk + 1, $sformatf(
          "%s: first response in clock %0d, request in %0d", tag, resp1_clk, req1_clk));
      chk(wb.last_req_clk == resp1_clk + 1, $sformatf(
          "%s: second request in clock %0d, first response in %0d (not back to back)",
          tag,
          wb.last_req_clk,
          resp1_clk
          ));
      chk(err1 == exp_err1, $sformatf(
          "%s: %s 0x%03h: %s, expected %s",
          tag,
          we1 ? "write" : "read",
          a1,
          err1 ? "ERR" : "ACK",
          exp_err1 ? "ERR" : "ACK"
          ));
      chk(err2 == exp_err2, $sformatf(
          "%s: %s 0x%03h: %s, expected %s",
          tag,
          we2 ? "write" : "read",
          a2,
          err2 ? "ERR" : "ACK",
          exp_err2 ? "ERR" : "ACK"
          ));
      if (err2 && !we2) chk(rdata2 == 0, $sformatf("%s: read data 0x%08h with ERR", tag, rdata2));
    endtask

    // CTRL.ARM and, back to back, a second transfer decided in the ARM pulse
    // clock (the clock after the CTRL write's ACK clock).
    task arm_pair(input string tag, input bit we, input logic [11:0] a, input logic [31:0] d,
                  input bit exp_err, output logic [31:0] rdata);
      longint unsigned resp1_clk;
      xfer_pair(tag, 1'b1, A_CTRL, CTRL_ARM, 1'b0, we, a, d, exp_err, resp1_clk, rdata);
      n_arms++;
      arm_clock = resp1_clk + 1;
      chk(mdl.arm_clk == arm_clock, $sformatf(
          "%s: ARM pulse clock: model %0d, ACK clock + 1 = %0d", tag, mdl.arm_clk, arm_clock));
      chk(wb.last_req_clk == mdl.arm_clk, $sformatf(
          "%s: second request in clock %0d, ARM pulse clock %0d", tag, wb.last_req_clk, mdl.arm_clk
          ));
      chk(mdl.cstate == S_PRE, {tag, ": ARM did not enter PRE in the model"});
    endtask

    // The lock rule with back-to-back requests: a locked write decided in the
    // ARM pulse clock (capturing still low) or while capturing is refused and
    // changes nothing; one decided just before the ARM pulse clock acts and
    // the capture uses it; reads and the other registers are not locked.
    task t_arm_lock_b2b();
      logic [11:0] locked[$];
      logic [31:0] fields[$];
      logic [31:0] old_v;
      logic [31:0] rdata;
      logic err;
      int mark;
      longint unsigned resp1_clk;
      int unsigned exp_arm_locked;
      int unsigned exp_cap_locked;
      int unsigned arm_locked0;
      int unsigned cap_locked0;
      trec_t got[$];
      host_cycle cyc[$];
      locked_map(locked, fields);
      defaults();
      arm_locked0 = mdl.cov_lock_arm_clock;
      cap_locked0 = mdl.cov_lock_capturing;
      exp_arm_locked = 0;
      exp_cap_locked = 0;

      $display("CASE arm_lock_b2b_idle: ARM, then at once each locked write: ERR, no effect");
      // After another case of a directed run a capture may still be open.
      if (mdl.capturing()) stop();
      chk(!mdl.capturing(), "arm_lock_b2b_idle: capturing at the start");
      foreach (locked[i]) begin
        string tag = $sformatf("arm_lock_b2b_idle 0x%03h", locked[i]);
        old_v = model_value(locked[i]);
        // From IDLE (alone) or the state the case before left, then STOPPED.
        arm_pair(tag, 1'b1, locked[i], ~old_v & fields[i], 1'b1, rdata);
        exp_arm_locked++;
        rd_expect(locked[i], old_v);
        stop();
        chk(mdl.cstate == S_STOPPED, {tag, ": not STOPPED after STOP"});
        rd_expect(locked[i], old_v);
      end

      $display("CASE arm_lock_b2b_done: ARM from DONE, then at once a locked write: ERR");
      post_setup(1'b1, 0);
      arm();
      force_trigger();
      settle(4);
      chk(mdl.cstate == S_DONE, "arm_lock_b2b_done: not DONE after FORCE with a post count of 0");
      old_v = model_value(A_LIMIT_ST);
      arm_pair("arm_lock_b2b_done", 1'b1, A_LIMIT_ST, ~old_v & 32'(TMAX), 1'b1, rdata);
      exp_arm_locked++;
      stop();
      rd_expect(A_LIMIT_ST, old_v);
      post_setup(1'b0, 0);

      $display(
          "CASE arm_lock_b2b_open: in the ARM pulse clock reads and unlocked writes are answered");
      old_v = model_value(A_TRIG_VIOL_MASK);
      arm_pair("arm_lock_b2b_read", 1'b0, A_TRIG_VIOL_MASK, 0, 1'b0, rdata);
      chk(rdata == old_v, $sformatf(
          "arm_lock_b2b_read: TRIG_VIOL_MASK 0x%08h, expected 0x%08h", rdata, old_v));
      stop();
      arm_pair("arm_lock_b2b_irq_enable", 1'b1, A_IRQ_ENABLE, 32'h3, 1'b0, rdata);
      rd_expect(A_IRQ_ENABLE, 32'h3);
      wr(A_IRQ_ENABLE, 0);
      stop();
      // STOP and FORCE_TRIGGER outside a capture do not lock: the write acts.
      xfer_pair("arm_lock_b2b_stop_idle", 1'b1, A_CTRL, CTRL_STOP, 1'b0, 1'b1, A_LIMIT_HOLD, 32'h2,
                1'b0, resp1_clk, rdata);
      rd_expect(A_LIMIT_HOLD, 32'h2);
      xfer_pair("arm_lock_b2b_force_idle", 1'b1, A_CTRL, CTRL_FORCE, 1'b0, 1'b1, A_LIMIT_HOLD,
                32'h1, 1'b0, resp1_clk, rdata);
      rd_expect(A_LIMIT_HOLD, 32'h1);
      // CTRL with byte 0 not selected is no ARM: the next write acts.
      wb.wb_xfer(1'b1, A_CTRL, CTRL_ARM, 4'hE, 1'b1, rdata, err);
      chk(!err, "arm_lock_b2b_no_arm: CTRL write ERR");
      wb.wb_xfer(1'b1, A_LIMIT_HOLD, 32'h2, 4'hF, 1'b0, rdata, err);
      chk(!err, "arm_lock_b2b_no_arm: LIMIT_HOLD write after a CTRL write without ARM: ERR");
      chk(mdl.cstate == S_STOPPED, "arm_lock_b2b_no_arm: CTRL without byte 0 armed");
      rd_expect(A_LIMIT_HOLD, 32'h2);
      wr(A_LIMIT_HOLD, 1);

      $display(
          "CASE arm_lock_b2b_before: a locked write, then at once ARM: both ACK, the capture uses it");
      trig_setup(TC_SRC_CYCLE | TC_KIND_RD | TC_KIND_WR | count_n(4), 0, 0, 0, 0, 32'h1FF, 0);
      xfer_pair("arm_lock_b2b_before_pre", 1'b1, A_PRE_DEPTH, 32'h2, 1'b0, 1'b1, A_CTRL, CTRL_ARM,
                1'b0, resp1_clk, rdata);
      n_arms++;
      arm_clock = wb.last_resp_clk + 1;
      chk(mdl.arm_clk == arm_clock, "arm_lock_b2b_before_pre: ARM pulse clock");
      chk(mdl.cstate == S_PRE, "arm_lock_b2b_before_pre: not PRE");
      rd_expect(A_PRE_DEPTH, 32'h2);
      cyc.delete();
      for (int unsigned i = 0; i < 6; i++) cyc.push_back(mk(i % 2 == 0, 1 + i % 3, uid(40 + i)));
      run(cyc);
      settle();
      stop();
      readout("arm_lock_b2b_before_pre", got);
      // The 4th cycle fires; PRE_DEPTH 2 keeps cycles 2 and 3 before it.
      mark = find_mark(got);
      chk(got.size() == 5 && mark == 2, $sformatf(
          "arm_lock_b2b_before_pre: %0d held, mark at %0d; expected 5 and 2", got.size(), mark));
      foreach (got[i])
        if (i < 5) expect_cycle("arm_lock_b2b_before_pre", i, got[i], cyc[i+1], 9'h000);
      wr(A_PRE_DEPTH, 0);
      xfer_pair("arm_lock_b2b_before_trig", 1'b1, A_TRIG_CTRL,
                TC_SRC_CYCLE | TC_KIND_RD | TC_KIND_WR | count_n(2), 1'b0, 1'b1, A_CTRL, CTRL_ARM,
                1'b0, resp1_clk, rdata);
      n_arms++;
      arm_clock = wb.last_resp_clk + 1;
      chk(mdl.arm_clk == arm_clock, "arm_lock_b2b_before_trig: ARM pulse clock");
      run(cyc);
      settle();
      stop();
      readout("arm_lock_b2b_before_trig", got);
      // N = 2 from the write just before ARM: the 2nd cycle fires, none kept before it.
      mark = find_mark(got);
      chk(got.size() == 5 && mark == 0, $sformatf(
          "arm_lock_b2b_before_trig: %0d held, mark at %0d; expected 5 and 0", got.size(), mark));
      foreach (got[i])
        if (i < 5) expect_cycle("arm_lock_b2b_before_trig", i, got[i], cyc[i+1], 9'h000);

      $display("CASE arm_lock_b2b_capturing: back-to-back locked writes while capturing: ERR");
      trig_setup(TC_KIND_RD | TC_KIND_WR | count_n(0), 0, 0, 0, 0, 32'h1FF, 0);
      arm();
      xfer_pair("arm_lock_b2b_capturing", 1'b1, A_LIMIT_AS, 32'h2, 1'b1, 1'b1, A_TRIGA_DATA_VAL,
                32'h5, 1'b1, resp1_clk, rdata);
      exp_cap_locked += 2;
      // A re-ARM while capturing: the write in its pulse clock is refused too.
      arm_pair("arm_lock_b2b_rearm", 1'b1, A_SEQ_CTRL, 32'h0001_0001, 1'b1, rdata);
      exp_cap_locked++;
      // STOP: its pulse clock is still a capturing clock (Capture control).
      xfer_pair("arm_lock_b2b_stop", 1'b1, A_CTRL, CTRL_STOP, 1'b0, 1'b1, A_POST_COUNT,
                32'h0000_0301, 1'b1, resp1_clk, rdata);
      exp_cap_locked++;
      chk(mdl.cstate == S_STOPPED, "arm_lock_b2b_stop: not STOPPED");
      rd_expect(A_LIMIT_AS, 1);
      rd_expect(A_TRIGA_DATA_VAL, 0);
      rd_expect(A_SEQ_CTRL, 0);
      rd_expect(A_POST_COUNT, 0);
      // After the STOP clock the same write acts.
      wr(A_POST_COUNT, 32'h0000_0301);
      rd_expect(A_POST_COUNT, 32'h0000_0301);
      post_setup(1'b0, 0);

      chk(mdl.cov_lock_arm_clock - arm_locked0 == exp_arm_locked, $sformatf(
          "arm_lock_b2b: %0d locked write(s) in an ARM pulse clock outside capture, expected %0d",
          mdl.cov_lock_arm_clock - arm_locked0,
          exp_arm_locked
          ));
      chk(mdl.cov_lock_capturing - cap_locked0 == exp_cap_locked, $sformatf(
          "arm_lock_b2b: %0d locked write(s) while capturing, expected %0d",
          mdl.cov_lock_capturing - cap_locked0,
          exp_cap_locked
          ));
      $display(
          "arm_lock_b2b: %0d locked write(s) decided in the ARM pulse clock, %0d while capturing",
          mdl.cov_lock_arm_clock - arm_locked0, mdl.cov_lock_capturing - cap_locked0);
      defaults();
    endtask

    // ----------------------------------------------------------- targets
    // (1) no record lost with back-to-back nominal cycles around a trigger.
    task target_no_loss();
      host_cycle cyc[$];
      trec_t got[$];
      int unsigned pre = DEPTH / 4;
      int unsigned trig_at = DEPTH / 2 + 3;
      int unsigned total = trig_at + DEPTH + 8;
      int unsigned first = trig_at - pre;
      int unsigned lost = 0;
      int unsigned j = 0;
      int unsigned exp_held = pre + 1 + post_after(pre);
      trig_setup(TC_SRC_CYCLE | TC_KIND_RD | TC_KIND_WR | count_n(1), 0, 0, DMASK, uid(trig_at),
                 32'h1FF, pre);
      limits_setup(1, 1, 3, 1, 64);
      for (int unsigned i = 0; i < total; i++) cyc.push_back(mk(($urandom % 2) == 1, i, uid(i)));
      arm();
      run(cyc);
      settle();
      readout("no_record_lost", got);
      // every cycle from trig_at - pre to the last one kept after the trigger
      // must be held, in order
      for (int unsigned i = first; i < first + exp_held; i++) begin
        host_cycle c = cyc[i];
        if (j < got.size() && got[j].data == (c.data & DMASK) && got[j].addr == (c.addr & AMASK) &&
            got[j].kind == (c.is_write ? K_WRITE : K_READ) && got[j].viol == 0) begin
          j++;
        end else begin
          lost++;
        end
      end
      $display("TARGET no_record_lost DEPTH=%0d DATA_W=%0d lost=%0d held=%0d/%0d%s", DEPTH, DATA_W,
               lost, got.size(), exp_held, mode_str());
      chk(lost == 0 && got.size() == exp_held, $sformatf(
          "no_record_lost: %0d lost, %0d held, expected %0d", lost, got.size(), exp_held));
    endtask

    // (3) every phase one clock under its limit flagged, none at the limit.
    task limits_case(input string tag, input int unsigned las, input int unsigned lcs,
                     input int unsigned lst, input int unsigned lhold, input int unsigned lto,
                     input bit print_target, input string set_name = "", input string to_note = "");
      host_cycle cyc[$];
      logic [8:0] exp[$];
      string names[$];
      int unsigned phase[$];  // the phase under test, 0 to 4
      bit under[$];
      trec_t got[$];
      int unsigned n_under[5], n_under_flag[5], n_at[5], n_at_flag[5];
      int unsigned bits[5] = '{V_SHORT_AS, V_SHORT_CS, V_SHORT_ST, V_SHORT_HOLD, V_TIMEOUT};
      int unsigned lims[5] = '{las, lcs, lst, lhold, lto};
      string pname[5] = '{"as", "cs", "st", "hold", "timeout"};
      int unsigned a = 0;
      limits_setup(las, lcs, lst, lhold, lto);
      for (int unsigned p = 0; p < 5; p++) begin
        n_under[p] = 0;
        n_under_flag[p] = 0;
        n_at[p] = 0;
        n_at_flag[p] = 0;
      end
      for (int unsigned r = 0; r < 4; r++) begin
        for (int unsigned p = 0; p < 5; p++) begin
          for (int unsigned u = 0; u < 2; u++) begin
            // every other phase at its limit; the phase under test at or one under
            host_cycle c = mk(p == 3 || (r % 2 == 1 && p != 4), a, uid(a));
            logic [8:0] code = (u == 1) ? (9'h1 << bits[p]) : 9'h000;
            a++;
            c.t_as   = las;
            c.t_cs   = lcs;
            c.t_st   = lst;
            c.t_hold = c.is_write ? lhold : 0;
            case (p)
              0: c.t_as = las - u;
              1: c.t_cs = lcs - u;
              2: c.t_st = lst - u;
              3: c.t_hold = lhold - u;
              default: begin
                // one wait clock over the timeout is the violation; the
                // timeout closes the cycle after L_to + 1 strobe clocks
                c.wait_w = lto + u;
                if (u == 1 && lto + 1 < lst) code[V_SHORT_ST] = 1'b1;
              end
            endcase
            cyc.push_back(c);
            exp.push_back(code);
            names.push_back($sformatf("%s %s limit", pname[p], (u == 1) ? "one under" : "at"));
            phase.push_back(p);
            under.push_back(u == 1);
          end
        end
      end
      run_checked(tag, cyc, exp, names, got);
      foreach (got[i]) begin
        if (i < cyc.size()) begin
          int unsigned p = phase[i];
          bit flag = got[i].viol[bits[p]];
          if (under[i]) begin
            n_under[p]++;
            if (flag) n_under_flag[p]++;
          end else begin
            n_at[p]++;
            if (flag) n_at_flag[p]++;
          end
        end
      end
      for (int unsigned p = 0; p < 5; p++) begin
        if (print_target)
          $display(
              "TARGET limits DEPTH=%0d DATA_W=%0d phase=%s limit=%0d under_flagged=%0d/%0d at_limit_flagged=%0d/%0d set=%s%s%s",
              DEPTH,
              DATA_W,
              pname[p],
              lims[p],
              n_under_flag[p],
              n_under[p],
              n_at_flag[p],
              n_at[p],
              set_name,
              mode_str(),
              (p == 4) ? to_note : ""
          );
        chk(n_under[p] > 0 && n_under_flag[p] == n_under[p] && n_at[p] > 0 && n_at_flag[p] == 0,
            $sformatf(
            "%s %s: %0d/%0d under flagged, %0d/%0d at the limit flagged",
            tag,
            pname[p],
            n_under_flag[p],
            n_under[p],
            n_at_flag[p],
            n_at[p]
            ));
      end
      limits_setup(1, 1, 3, 1, 64);
    endtask

    task t_limits();
      defaults();
      $display("CASE limits_mid: limits 2, 3, 4, 2 and timeout 6");
      limits_case("limits_mid", 2, 3, 4, 2, 6, 1'b0);
      $display("CASE limits_max: phase limits at %0d", TMAX);
      limits_case("limits_max", TMAX, TMAX, TMAX, TMAX, 20, 1'b0);
      $display("CASE limits_zero: limit 0 never flags");
      begin
        host_cycle c = mk(1'b1, 1, uid(1));
        trec_t got[$];
        limits_setup(0, 0, 0, 0, 0);
        c.t_as   = 0;
        c.t_cs   = 0;
        c.t_st   = 1;
        c.t_hold = 0;
        c.wait_w = 3;
        arm();
        run('{c, mk(1'b0, 2, uid(2))});
        settle();
        stop();
        settle();
        readout("limits_zero", got);
        if (got.size() == 2) expect_cycle("limits_zero", 0, got[0], c, 9'h000);
        else fail($sformatf("limits_zero: %0d records", got.size()));
        limits_setup(1, 1, 3, 1, 64);
      end
    endtask

    // The three targets at one setting of sequence mode and the stop count.
    task target_round();
      target_no_loss();
      pretrigger_case("target_pre_0", 0, DEPTH + 3, 1'b1);
      pretrigger_case("target_pre_mid", DEPTH / 2, DEPTH + 3, 1'b1);
      pretrigger_case("target_pre_max", DEPTH - 1, DEPTH + 3, 1'b1);
      limits_case("target_limits", 2, 2, 4, 2, 5, 1'b1, "mid");
      // the requirements' defaults: one clock under the address and
      // chip-select limits is no setup clock at all
      limits_case("target_limits_default", 1, 1, 3, 1, 64, 1'b1, "default");
      // the largest phase limits; the timeout limit one below its largest
      // value, the largest that can flag (at 2^WCNT_W - 1 the wait run
      // saturates and never exceeds it)
      limits_case("target_limits_largest", TMAX, TMAX, TMAX, TMAX, WMAX - 1, 1'b1, "largest",
                  $sformatf(
                  " (timeout limit 2^WCNT_W-2=%0d, the largest that can flag: the wait run saturates at 2^WCNT_W-1=%0d)",
                  WMAX - 1,
                  WMAX
                  ));
    endtask

    task t_target();
      tgt_seq  = $test$plusargs("seq");
      tgt_post = $test$plusargs("post");
      defaults();
      if (tgt_seq) seq_addr0_a();
      if (tgt_post) post_setup(1'b1, DEPTH / 4);
      $display("CASE target:%s", mode_str());
      target_round();
    endtask

    // ------------------------------------------------------------- sigrok
    // Clean writes with varied data and knobs on a traced bus; the write data
    // read back from the buffer goes to rec_writes.txt for sigrok_cmp.sh.
    task t_sigrok();
      host_cycle cyc[$];
      trec_t got[$];
      int fd;
      int unsigned n_wr = 0;
      defaults();
      $display("CASE sigrok: %0d-bit write data for the parallel decoder", DATA_W);
      trig_setup(TC_KIND_RD | TC_KIND_WR, 0, 0, 0, 0, 32'h1FF, DEPTH - 1);
      for (int unsigned i = 0; i < 24; i++) begin
        host_cycle c = mk(1'b1, i, $urandom);
        c.gap = $urandom_range(0, 3);
        c.t_as = $urandom_range(1, 2);
        c.t_cs = $urandom_range(1, 2);
        c.t_st = $urandom_range(1, 4);
        c.t_hold = $urandom_range(1, 2);
        c.wait_w = ($urandom_range(0, 3) == 0) ? $urandom_range(1, 3) : 0;
        cyc.push_back(c);
      end
      $dumpfile("bus.vcd");
      $dumpvars(0);
      arm();
      run(cyc);
      settle();
      stop();
      settle();
      // one more strobe edge after the capture, so the decoder emits the last word
      run('{mk(1'b1, 1, 32'h0)});
      settle();
      $dumpflush;
      readout("sigrok", got);
      fd = $fopen("rec_writes.txt", "w");
      foreach (got[i]) begin
        if (got[i].kind == K_WRITE) begin
          $fdisplay(fd, "%0h", got[i].data);
          n_wr++;
        end
      end
      $fclose(fd);
      chk(n_wr == cyc.size(), $sformatf("sigrok: %0d write records, expected %0d", n_wr, cyc.size()
          ));
      foreach (got[i]) if (i < cyc.size()) expect_cycle("sigrok", i, got[i], cyc[i], got[i].viol);
    endtask

    // ------------------------------------------------------------- random
    bit                 host_go;
    bit                 host_paused;
    bit                 trip_go;
    bit                 trip_paused;
    bit                 new_addr;  // the next cycle must change the address (after a reset)
    int unsigned        p_wait;  // per mille of cycles with wait states
    int unsigned        p_fault;  // per mille of cycles with a fault
    int unsigned        p_long_gap;
    int unsigned        p_chain;
    int unsigned        gap_max;
    int unsigned        trip_gap_max;
    int unsigned        cur_l_to;
    int unsigned        n_stops;
    int unsigned        n_resets;
    int unsigned        n_arms;
    logic        [15:0] last_addr;

    function int unsigned pick(int unsigned per_mille);
      return ($urandom_range(0, 999) < per_mille) ? 1 : 0;
    endfunction

    function host_cycle rand_cycle();
      host_cycle   c = new();
      int unsigned r = $urandom_range(0, 99);
      c.is_write = r < 48;
      c.cs_only = r >= 96;
      c.addr = ($urandom_range(0, 3) == 0) ? last_addr : 16'($urandom);
      if (new_addr) c.addr = 16'(host.held_addr) ^ 16'h1;
      new_addr = 1'b0;
      last_addr = c.addr;
      c.data = $urandom;
      c.lanes = (c.is_write && $urandom_range(0, 7) == 0) ? 4'($urandom_range(1, 15)) : 4'hF;
      if ((c.lanes & LMASK) == 0) c.lanes = 4'h1;
      c.gap = pick(p_long_gap) ? $urandom_range(gap_max, 3 * gap_max) : $urandom_range(0, 2);
      c.t_as = $urandom_range(0, 2);
      c.t_cs = ($urandom_range(0, 3) == 0) ? $urandom_range(0, 3) : 1;
      c.t_st = ($urandom_range(0, 3) == 0) ? $urandom_range(1, 6) : 3;
      c.t_hold = c.is_write ? (($urandom_range(0, 3) == 0) ? $urandom_range(0, 3) : 1) :
          (($urandom_range(0, 5) == 0) ? 1 : 0);
      if (c.cs_only && c.t_cs == 0) c.t_cs = 1;
      if (pick(p_wait)) begin
        case ($urandom_range(
            0, 3
        ))
          0: c.wait_w = cur_l_to + 1 + $urandom_range(0, 3);
          1: c.wait_w = cur_l_to;
          default: c.wait_w = $urandom_range(1, 5);
        endcase
        if (c.wait_w > 150) c.wait_w = $urandom_range(1, 5);
      end
      c.data_jitter = $urandom_range(0, 9) == 0;
      if (pick(p_fault)) begin
        case ($urandom_range(
            0, 3
        ))
          0: c.f_no_cs = 1'b1;
          1: c.f_rw_both = 1'b1;
          2: begin
            c.f_cs_drop_at  = $urandom_range(0, 2);
            c.f_cs_drop_len = $urandom_range(0, 2);
          end
          default: begin
            if (LANES > 1) begin
              c.f_lane_short = $urandom_range(0, LANES - 1);
              c.f_lane_cut   = $urandom_range(1, 2);
              c.lanes        = 4'hF;
            end
          end
        endcase
      end
      return c;
    endfunction

    task host_loop();
      forever begin
        if (!host_go) begin
          host_paused = 1'b1;
          host.idle(1);
        end else begin
          host_cycle c = rand_cycle();
          if (pick(p_chain) && !c.cs_only && c.f_cs_drop_at < 0 && !c.f_no_cs) begin
            // second strobe under a chip select held after the first
            host_cycle c2 = rand_cycle();
            c.skip_finish = 1'b1;
            if (c.t_hold == 0) c.t_hold = 1;
            c2.chained = 1'b1;
            c2.cs_only = 1'b0;
            c2.f_no_cs = 1'b0;
            bus_cycle(c);
            bus_cycle(c2);
          end else begin
            bus_cycle(c);
          end
        end
      end
    endtask

    task trip_loop();
      forever begin
        if (!trip_go) begin
          trip_paused = 1'b1;
          @(posedge ctl.clk);
        end else begin
          clocks($urandom_range(2, trip_gap_max));
          if (trip_go) begin
            case ($urandom_range(
                0, 9
            ))
              0, 1, 2, 3: trp.pulse($urandom_range(1, 2), $urandom_range(1, 8));
              4, 5, 6: trp.pulse($urandom_range(3, 12), $urandom_range(1, 8));
              7: trp.glitch($urandom_range(1, 4), $urandom_range(1, 4));
              default: trp.short_across_edge();
            endcase
            @(posedge ctl.clk);
          end
        end
      end
    endtask

    task pause_all();
      host_go = 1'b0;
      trip_go = 1'b0;
      while (!host_paused || !trip_paused) @(posedge ctl.clk);
      clocks(10);
    endtask

    task resume_all(input bit trips);
      host_paused = 1'b0;
      host_go = 1'b1;
      if (trips) begin
        trip_paused = 1'b0;
        trip_go = 1'b1;
      end
    endtask

    // ARM in whatever the bus, i_trip and the stamper are doing: records at
    // the trigger stage in the ARM clock belong to the old capture.
    task rand_arm();
      // ARM with STOP or FORCE in the same write: only ARM acts
      if ($urandom_range(0, 3) == 0) begin
        wr(A_CTRL, CTRL_ARM | (32'($urandom_range(1, 3)) << 1));
        n_arms++;
        arm_clock = wb.last_resp_clk + 1;
        chk(mdl.arm_clk == arm_clock && mdl.cstate == S_PRE, "ARM with STOP/FORCE did not arm");
      end else begin
        arm();
      end
    endtask

    function logic [31:0] sparse(logic [31:0] mask);
      logic [31:0] v = 0;
      int unsigned n = $urandom_range(0, 3);
      for (int unsigned i = 0; i < n; i++) v[$urandom_range(0, 31)] = 1'b1;
      return v & mask;
    endfunction

    // A data mask of a few bits, or of whole byte lanes, so that partial
    // writes meet masks on lanes they did not carry.
    function logic [31:0] rand_dmask();
      logic [31:0] m = 0;
      if ($urandom_range(0, 2) != 0) return sparse(DMASK);
      for (int unsigned l = 0; l < LANES; l++) if ($urandom_range(0, 1) != 0) m[8*l+:8] = 8'hFF;
      return m;
    endfunction

    // Sequence mode with a random stage A and window, and the post-trigger
    // stop count, each on part of the time.
    task rand_seq_post();
      logic [31:0] ta = 0;
      int unsigned window;
      int unsigned count;
      if ($urandom_range(0, 1)) ta |= TC_SRC_CYCLE;
      if ($urandom_range(0, 2) == 0) ta |= TC_SRC_VIOL;
      if ($urandom_range(0, 2) == 0) ta |= TC_SRC_TRIP;
      if ($urandom_range(0, 3) != 0) ta |= TC_KIND_RD;
      if ($urandom_range(0, 3) != 0) ta |= TC_KIND_WR;
      case ($urandom_range(
          0, 4
      ))
        0: window = 0;
        1, 2: window = $urandom_range(1, 40);
        3: window = $urandom_range(41, 600);
        default: window = $urandom_range(0, 65535);
      endcase
      seq_setup($urandom_range(0, 4) < 2, window, ta, sparse(AMASK), $urandom, rand_dmask(),
                $urandom, ($urandom_range(0, 1) != 0) ? 32'h1FF : sparse(32'h1FF));
      case ($urandom_range(
          0, 3
      ))
        0: count = 0;
        1: count = 1;
        default: count = $urandom_range(0, (DEPTH + 8 > 255) ? 255 : DEPTH + 8);
      endcase
      post_setup($urandom_range(0, 2) == 0, count);
    endtask

    task rand_config();
      logic [31:0] tc = 0;
      int unsigned n;
      int unsigned lto;
      int unsigned pre;
      if ($urandom_range(0, 1)) tc |= TC_SRC_CYCLE;
      if ($urandom_range(0, 2) == 0) tc |= TC_SRC_VIOL;
      if ($urandom_range(0, 2) == 0) tc |= TC_SRC_TRIP;
      if ($urandom_range(0, 3) != 0) tc |= TC_KIND_RD;
      if ($urandom_range(0, 3) != 0) tc |= TC_KIND_WR;
      case ($urandom_range(
          0, 9
      ))
        0: n = 0;
        1, 2: n = $urandom_range(2, 6);
        3: n = $urandom_range(7, 40);
        default: n = 1;
      endcase
      tc |= count_n(n);
      case ($urandom_range(
          0, 5
      ))
        0: lto = 0;
        1: lto = WMAX;
        2: lto = 64;
        default: lto = $urandom_range(2, 12);
      endcase
      cur_l_to = lto;
      case ($urandom_range(
          0, 5
      ))
        0: pre = 0;
        1: pre = DEPTH - 1;
        default: pre = $urandom_range(0, DEPTH - 1);
      endcase
      trig_setup(tc, sparse(AMASK), $urandom, rand_dmask(), $urandom, ($urandom_range(0, 1
                 ) != 0) ? 32'h1FF : sparse(32'h1FF), pre);
      rand_seq_post();
      limits_setup($urandom_range(0, 2), $urandom_range(0, 2), $urandom_range(0, 4), $urandom_range(
                   0, 2), lto);
      wr(A_IRQ_ENABLE, $urandom_range(0, 3));
      // sometimes a partial write over one register
      if ($urandom_range(0, 3) == 0) wr(A_TRIG_DATA_VAL, $urandom, 4'($urandom_range(0, 15)));
    endtask

    task rand_wb_action();
      logic [31:0] v;
      int unsigned r = $urandom_range(0, 99);
      logic [11:0] cfg[$] = '{
          A_TRIG_CTRL,
          A_TRIG_ADDR_VAL,
          A_PRE_DEPTH,
          A_LIMIT_AS,
          A_LIMIT_TIMEOUT,
          A_TRIG_VIOL_MASK,
          A_POST_COUNT,
          A_SEQ_CTRL,
          A_TRIGA_CTRL,
          A_TRIGA_DATA_MASK
      };
      bit seen;
      if (r < 5) force_trigger();
      else if (r < 8) stop();
      else if (r < 30) rd(A_STATUS, v);
      else if (r < 36) begin
        logic err;
        // ACK or ERR and the data are checked against the model every clock
        wb.wb_read(A_WINDOW | 12'($urandom_range(0, 511) << 2), v, err);
      end else if (r < 42) begin
        logic [11:0] a = cfg[$urandom_range(0, cfg.size()-1)];
        logic err;
        // refused while capturing; the clock-level comparison checks the ERR
        wb.wb_write(a, $urandom, 4'hF, err);
      end else if (r < 48) wr(A_IRQ_STATUS, $urandom_range(0, 3));
      else if (r < 52) wr(A_IRQ_ENABLE, $urandom_range(0, 3));
      else if (r < 56) begin
        wb.wb_abort($urandom_range(0, 1), A_CTRL, 32'($urandom_range(1, 7)), 4'hF, $urandom_range(
                    0, 1), seen);
        chk(!seen, "random: response to an abandoned request");
      end else if (r < 64) begin
        rd(A_STAT_CYCLES + 12'($urandom_range(0, 2) << 2), v);
      end else if (r < 66) begin
        // STOP and FORCE together: only STOP acts
        wr(A_CTRL, CTRL_STOP | CTRL_FORCE);
      end
    endtask

    task t_random();
      int unsigned rounds = 12;
      trec_t got[$];
      void'($value$plusargs("rounds=%d", rounds));
      $display("CASE random: %0d rounds", rounds);
      fork
        host_loop();
        trip_loop();
      join_none
      for (int unsigned r = 0; r < rounds; r++) begin
        int unsigned n_cyc = $urandom_range(DEPTH / 2, 3 * DEPTH);
        longint unsigned start;
        bit trips = $urandom_range(0, 2) != 0;
        bit resets = $urandom_range(0, 4) == 0;
        int unsigned busy_wb = $urandom_range(5, 60);
        pause_all();
        p_wait = $urandom_range(0, 300);
        p_fault = $urandom_range(0, 150);
        p_long_gap = (TS_W <= 10) ? $urandom_range(0, 30) : $urandom_range(0, 10);
        p_chain = $urandom_range(0, 100);
        gap_max = (TS_W <= 10) ? TSMAX / 2 : 40;
        trip_gap_max = $urandom_range(4, 200);
        rand_config();
        $display("round %0d: wait %0d fault %0d chain %0d trips %0d resets %0d", r, p_wait,
                 p_fault, p_chain, trips, resets);
        rand_arm();
        start = host.cycles_done;
        resume_all(trips);
        while (host.cycles_done - start < n_cyc) begin
          clocks($urandom_range(1, busy_wb));
          if (resets && $urandom_range(0, 99) < 3) begin
            trip_go = 1'b0;
            while (!trip_paused) @(posedge ctl.clk);
            clocks(4);
            do_reset($urandom_range(1, 3));
            n_resets++;
            // half the time the first cycle after reset must change the
            // address; otherwise it is drawn as usual
            new_addr = $urandom_range(0, 1) != 0;
            rand_config();
            pause_all();
            rand_arm();
            resume_all(trips);
          end else if ($urandom_range(0, 99) < 2) begin
            // re-arm with the bus and i_trip quiet, or with traffic running
            if ($urandom_range(0, 1) != 0) begin
              pause_all();
              rand_arm();
              resume_all(trips);
            end else begin
              rand_arm();
            end
          end else begin
            rand_wb_action();
          end
        end
        pause_all();
        if (mdl.capturing()) begin
          stop();
          clocks(10);
        end
        readout($sformatf("random round %0d", r), got);
        if (mdl.triggered)
          chk(got.size() > mdl.trig_index && got[mdl.trig_index].mark, $sformatf(
              "random round %0d: no marked record at the trigger index", r));
      end
      host_go = 1'b0;
      trip_go = 1'b0;
      $display("random: FIFO peak %0d entries", mdl.fifo_peak);
      $display(
          "random: records by kind READ %0d WRITE %0d TRIP %0d FORCE %0d TS_WRAP %0d CS_ONLY %0d",
          mdl.cov_kind[K_READ], mdl.cov_kind[K_WRITE], mdl.cov_kind[K_TRIP], mdl.cov_kind[K_FORCE],
          mdl.cov_kind[K_TS_WRAP], mdl.cov_kind[K_CS_ONLY]);
      $display("random: marked READ %0d WRITE %0d TRIP %0d FORCE %0d", mdl.cov_mark[K_READ],
               mdl.cov_mark[K_WRITE], mdl.cov_mark[K_TRIP], mdl.cov_mark[K_FORCE]);
      $display(
          "random: flags AS %0d CS %0d ST %0d HOLD %0d NO_CS %0d RW_BOTH %0d CS_LOST %0d LANE %0d TIMEOUT %0d",
          mdl.cov_viol[0], mdl.cov_viol[1], mdl.cov_viol[2], mdl.cov_viol[3], mdl.cov_viol[4],
          mdl.cov_viol[5], mdl.cov_viol[6], mdl.cov_viol[7], mdl.cov_viol[8]);
      $display("random: %0d STOP, %0d reset, %0d arm", n_stops, n_resets, n_arms);
      $display(
          "random: sequencer arms %0d, B counted %0d, B outside a window %0d, expiries %0d, trip B after an A cycle of its clock %0d; captures ended by POST_COUNT %0d",
          mdl.cov_seq_arm, mdl.cov_seq_b_in, mdl.cov_seq_b_out, mdl.cov_seq_expire,
          mdl.cov_seq_same_clock, mdl.cov_post_short);
      $display(
          "random: ARM clocks with a record at the trigger stage %0d, in the clock after %0d, records flushed %0d, wrap suppressed %0d",
          mdl.cov_arm_stage, mdl.cov_arm_next, mdl.cov_arm_flush, mdl.cov_arm_wrap);
    endtask

    // Every clock: expected outputs of this clock against the DUT, then the
    // model takes the pins of the next edge and the Wishbone signals of this
    // clock. Drivers change pins just after the rising edge, so the values
    // read here are the ones the next edge samples.
    function void on_negedge();
      step_in_t in;
      bit known;
      known = mdl.valid;
      in.rst_n = ctl.rst_n;
      in.cs_n = host.cs_n;
      in.rd_n = host.rd_n;
      in.wr_n = host.wr_n | ~LMASK;
      in.rdy_n = tgt.rdy_n;
      in.addr = host.addr;
      in.data = host.i_data;
      in.trip = trp.trip;
      in.cyc = wb.cyc;
      in.stb = wb.stb;
      in.we = wb.we;
      in.adr = wb.adr;
      in.sel = wb.sel;
      in.dat = wb.dat_w;
      if (verbose && mdl.clk > trace_from && mdl.clk < trace_to)
        $display(
            "  t=%0t clock %0d: cs_n %b rd_n %b wr_n %b trip %b desc %b ck %b src %b%b%b",
            $time,
            mdl.clk,
            in.cs_n,
            in.rd_n,
            in.wr_n,
            in.trip,
            mdl.desc_valid,
            mdl.ck_valid,
            mdl.src_valid[0],
            mdl.src_valid[1],
            mdl.src_valid[2]
        );
      mdl.step(in);
      if (known) begin
        n_clock_checks++;
        if (ctl.trig !== mdl.out_trig)
          fail($sformatf("clock %0d: o_trig %b, expected %b", mdl.clk - 1, ctl.trig, mdl.out_trig));
        if (ctl.irq !== mdl.out_irq)
          fail($sformatf("clock %0d: o_irq %b, expected %b", mdl.clk - 1, ctl.irq, mdl.out_irq));
        if (wb.ack !== mdl.out_ack || wb.err !== mdl.out_err)
          fail($sformatf(
               "clock %0d: Wishbone %s 0x%03h: ack %b err %b, expected ack %b err %b",
               mdl.clk - 1,
               mdl.out_we ? "write" : "read",
               {
                 mdl.req_adr, 2'b00
               },
               wb.ack,
               wb.err,
               mdl.out_ack,
               mdl.out_err
               ));
        else if (mdl.out_ack && !mdl.out_we &&
                 (wb.dat_r & mdl.out_mask) !== (mdl.out_rdata & mdl.out_mask))
          fail($sformatf(
               "clock %0d: read 0x%03h: data 0x%08h, expected 0x%08h (mask 0x%08h)",
               mdl.clk - 1,
               {
                 mdl.req_adr, 2'b00
               },
               wb.dat_r,
               mdl.out_rdata,
               mdl.out_mask
               ));
        if (mdl.errors != 0) fail($sformatf("reference model reports %0d problem(s)", mdl.errors));
        mdl.errors = 0;
      end
    endfunction


    // ---------------------------------------------------------------- run
    task run_test(string name);
      test_name = name;
      host.lanes_n = LANES;
      tgt.lanes_n = LANES;
      case (test_name)
        "nominal": t_nominal();
        "viol_each": t_viol_each();
        "trig_sources": t_trig_sources();
        "pretrig": begin
          t_pretrig();
          t_trig_first();
        end
        "timeout": t_timeout();
        "resync_cs": t_resync_cs();
        "trip_pulse": t_trip_pulse();
        "reset_capture": t_reset_capture();
        "wb_err": t_wb_err();
        "ts_wrap": t_ts_wrap();
        "stop_pre": t_stop_pre();
        "rearm": t_rearm();
        "limits": t_limits();
        "target": t_target();
        "sigrok": t_sigrok();
        "random": t_random();
        "byte_lane": t_byte_lane();
        "seq": t_seq();
        "post": t_post();
        "arm_lock_b2b": t_arm_lock_b2b();
        "directed": begin
          t_nominal();
          t_viol_each();
          t_trig_sources();
          t_pretrig();
          t_trig_first();
          t_timeout();
          t_trip_pulse();
          t_reset_capture();
          t_wb_err();
          t_ts_wrap();
          t_stop_pre();
          t_rearm();
          t_limits();
          t_byte_lane();
          t_seq();
          t_post();
          t_arm_lock_b2b();
          t_resync_cs();
        end
        default: fail($sformatf("unknown test %s", test_name));
      endcase
    endtask

  endclass

endpackage
