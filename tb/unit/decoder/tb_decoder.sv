// Unit bench of rt_cycle_decoder and rt_timing_checker, wired as in
// ribbon_trace. Drives one decoder sample a clock and checks every output
// against the tb_decoder_pkg reference model, and directed cases against
// the values their stimulus was built to produce.
// +case=NAME picks a case (+case=all: every directed case); +seed=N.
module tb_decoder
  import rt_pkg::*;
  import tb_decoder_pkg::*;
  import tb_decoder_stim_pkg::*;
#(
    parameter int unsigned DATA_W = 16,
    parameter int unsigned ADDR_W = 4,
    parameter int unsigned TCNT_W = 8
);

  localparam int unsigned LANES = DATA_W / 8;
  localparam int unsigned WCNT_W = (TCNT_W > WCNT_W_MIN) ? TCNT_W : WCNT_W_MIN;
  localparam int unsigned TCNT_MAX = (1 << TCNT_W) - 1;
  localparam int unsigned WCNT_MAX = (1 << WCNT_W) - 1;
  localparam bit [LANES_MAX-1:0] ALL_LANES = LANES_MAX'((1 << LANES) - 1);
  localparam int unsigned CLK_HALF_T = 5;
  // Inputs change at the falling edge; combinational outputs are checked
  // this long after.
  localparam int unsigned SETTLE_T = 1;
  localparam int unsigned WATCHDOG_CLOCKS = 4_000_000;
  localparam int unsigned FLUSH_SAMPLES = 8;
  localparam int unsigned RANDOM_CYCLES_DEFAULT = 6000;

  // ------------------------------------------------------------ DUT

  logic                     clk = 1'b0;
  logic                     rst_n = 1'b0;
  logic                     cs = 1'b0;
  logic                     rd = 1'b0;
  logic        [ LANES-1:0] wr = '0;
  logic                     wt = 1'b0;
  logic        [ADDR_W-1:0] addr = '0;
  logic        [DATA_W-1:0] data = '0;
  limits_t                  limits = '0;

  logic                     timeout;
  logic        [WCNT_W-1:0] live_run;
  logic                     desc_valid;
  cycle_desc_t              desc;
  logic                     dec_idle;
  logic                     cyc_valid;
  rec_t                     cyc_rec;

  always #(CLK_HALF_T) clk = ~clk;

  rt_cycle_decoder #(
      .DATA_W(DATA_W),
      .ADDR_W(ADDR_W),
      .TCNT_W(TCNT_W)
  ) u_cycle_decoder (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_cs        (cs),
      .i_rd        (rd),
      .i_wr        (wr),
      .i_wait      (wt),
      .i_addr      (addr),
      .i_data      (data),
      .i_timeout   (timeout),
      .o_live_run  (live_run),
      .o_desc_valid(desc_valid),
      .o_desc      (desc),
      .o_idle      (dec_idle)
  );

  rt_timing_checker #(
      .DATA_W(DATA_W),
      .TCNT_W(TCNT_W)
  ) u_timing_checker (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_limits    (limits),
      .i_live_run  (live_run),
      .o_timeout   (timeout),
      .i_desc_valid(desc_valid),
      .i_desc      (desc),
      .o_cyc_valid (cyc_valid),
      .o_cyc_rec   (cyc_rec)
  );

  // ------------------------------------------------------------ checking

  typedef dec_model#(DATA_W, ADDR_W, TCNT_W) model_t;
  typedef dec_stim#(DATA_W, ADDR_W, TCNT_W) stim_t;
  // The reference model, and the stimulus with the cycles it is meant to give.
  model_t      model = new();
  stim_t       gen = new();

  // Checked cycles still to come from the descriptors already seen.
  intent_t     cyc_intents         [$];
  int unsigned clock_n = 0;
  int unsigned checks = 0;
  int unsigned errors = 0;
  int unsigned intent_checks = 0;
  int unsigned last_desc_clock = 0;
  bit          desc_seen = 1'b0;
  int unsigned dut_descs = 0;
  int unsigned dut_cycs = 0;
  bit          intents_on = 1'b0;

  function automatic void fail(string text);
    errors++;
    $error("clock %0d: %s", clock_n, text);
  endfunction

  function automatic void check_field(string what, string field, longint actual, longint expected);
    if (expected == ANY) return;
    intent_checks++;
    checks++;
    if (actual != expected)
      fail($sformatf(
           "%s: %s expected %0d (0x%0h), got %0d (0x%0h)",
           what,
           field,
           expected,
           expected,
           actual,
           actual
           ));
  endfunction

  function automatic void check_desc_intent(cycle_desc_t got);
    intent_t want;
    if (gen.desc_intents.size() == 0) begin
      fail($sformatf("descriptor with no cycle intended: %p", got));
      return;
    end
    want = gen.desc_intents.pop_front();
    check_field(want.what, "kind", got.kind, want.kind);
    check_field(want.what, "be", got.be, want.be);
    check_field(want.what, "addr", got.addr, want.addr);
    check_field(want.what, "data", got.data, want.data);
    check_field(want.what, "t_as", got.t_as, want.t_as);
    check_field(want.what, "t_cs", got.t_cs, want.t_cs);
    check_field(want.what, "t_st", got.t_st, want.t_st);
    check_field(want.what, "t_hold", got.t_hold, want.t_hold);
    check_field(want.what, "t_wait", got.t_wait, want.t_wait);
    check_field(want.what, "wait_run", got.wait_run, want.wait_run);
    if (desc_seen) check_field(want.what, "spacing", clock_n - last_desc_clock, want.spacing);
    if (want.want_cyc) cyc_intents.push_back(want);
  endfunction

  function automatic void check_cyc_intent(rec_t got);
    intent_t want;
    if (cyc_intents.size() == 0) begin
      fail($sformatf("checked cycle with no cycle intended: %p", got));
      return;
    end
    want = cyc_intents.pop_front();
    if (want.viol != ANY && got.viol != viol_t'(want.viol))
      fail($sformatf(
           "%s: viol expected %03h (%s), got %03h (%s)",
           want.what,
           want.viol,
           viol_names(
               viol_t'(want.viol)
           ),
           got.viol,
           viol_names(
               got.viol
           )
           ));
    if (want.viol != ANY) begin
      intent_checks++;
      checks++;
    end
    check_field(want.what, "rec kind", got.kind, want.kind);
  endfunction

  // Registered outputs of this clock against the model's prediction.
  function automatic void check_registered();
    if (!model.known) return;
    checks++;
    if (desc_valid !== model.exp_desc_valid)
      fail($sformatf("o_desc_valid expected %0d, got %0d", model.exp_desc_valid, desc_valid));
    else if (desc_valid) begin
      checks++;
      if (desc !== model.exp_desc)
        fail($sformatf("o_desc differs (expected/actual):%s", desc_diff(desc, model.exp_desc)));
      if (intents_on) check_desc_intent(desc);
    end
    if (desc_valid === 1'b1) begin
      dut_descs++;
      last_desc_clock = clock_n;
      desc_seen = 1'b1;
    end
    checks++;
    if (cyc_valid !== model.exp_cyc_valid)
      fail($sformatf("o_cyc_valid expected %0d, got %0d", model.exp_cyc_valid, cyc_valid));
    else if (cyc_valid) begin
      checks++;
      if (cyc_rec !== model.exp_cyc)
        fail($sformatf("o_cyc_rec differs (expected/actual):%s", rec_diff(cyc_rec, model.exp_cyc)));
      if (intents_on) check_cyc_intent(cyc_rec);
    end
    if (cyc_valid === 1'b1) dut_cycs++;
    checks++;
    if (dec_idle !== model.exp_idle)
      fail($sformatf("o_idle expected %0d, got %0d", model.exp_idle, dec_idle));
  endfunction

  // Combinational outputs for the sample of this clock.
  function automatic void check_comb(smp_t smp);
    if (!model.known) return;
    checks++;
    if (timeout !== (smp.lim.l_to != 0 && live_run > smp.lim.l_to))
      fail($sformatf("o_timeout %0d with live run %0d and L_to %0d", timeout, live_run, smp.lim.l_to
           ));
    if (!model.comb_known) return;
    checks += 2;
    if (live_run !== WCNT_W'(model.exp_live_run))
      fail($sformatf("o_live_run expected %0d, got %0d", model.exp_live_run, live_run));
    if (timeout !== model.exp_timeout)
      fail($sformatf(
           "o_timeout expected %0d, got %0d (live run %0d, L_to %0d)",
           model.exp_timeout,
           timeout,
           live_run,
           smp.lim.l_to
           ));
  endfunction

  // Plays the stimulus queue, one sample a clock.
  task automatic play();
    smp_t smp;
    while (gen.stim.size() > 0) begin
      smp = gen.stim.pop_front();
      @(negedge clk);
      clock_n++;
      if (clock_n > WATCHDOG_CLOCKS) $fatal(1, "watchdog: %0d clocks", clock_n);
      check_registered();
      rst_n  = smp.rst_n;
      cs     = smp.cs;
      rd     = smp.rd;
      wr     = smp.wr[LANES-1:0];
      wt     = smp.wt;
      addr   = smp.addr[ADDR_W-1:0];
      data   = smp.data[DATA_W-1:0];
      limits = smp.lim;
      #(SETTLE_T);
      model.predict_comb(smp);
      check_comb(smp);
      model.step(smp);
    end
  endtask

  task automatic case_random();
    int unsigned n_cycles;
    int unsigned next_limits;
    bit          chain = 1'b0;
    if (!$value$plusargs("cycles=%d", n_cycles)) n_cycles = RANDOM_CYCLES_DEFAULT;
    gen.set_limits(gen.reset_limits());
    next_limits = $urandom_range(80, 20);
    for (int unsigned n = 0; n < n_cycles; n++) begin
      host_cyc_t cyc;
      int        first;
      first = gen.stim.size();
      if (n == next_limits && !chain) begin
        gen.set_limits(gen.rand_limits());
        next_limits = n + $urandom_range(80, 20);
      end else if (n == next_limits) begin
        next_limits++;
      end
      cyc   = gen.rand_cycle(chain);
      chain = cyc.kind != KIND_CS_ONLY && cyc.hold_n > 0 && $urandom_range(99, 0) < 12;
      if (chain) cyc.fin_n = 0;
      gen.put_cycle(cyc);
      if ($urandom_range(999, 0) < 4) begin
        // A reset somewhere in this cycle, its samples idle or not.
        int at;
        int len;
        bit top_like;
        at = $urandom_range(gen.stim.size() - 1, first);
        len = $urandom_range(3, 1);
        top_like = 1'($urandom_range(1, 0));
        for (int i = at; i < at + len && i < gen.stim.size(); i++) gen.stim[i].rst_n = 1'b0;
        if (top_like && at + len < gen.stim.size()) begin
          gen.stim[at+len].cs = 1'b0;
          gen.stim[at+len].rd = 1'b0;
          gen.stim[at+len].wr = '0;
        end
      end
      // Play in slices to keep the queue short.
      if (gen.stim.size() > 2000 && !chain) play();
    end
    gen.idle(FLUSH_SAMPLES);
    play();
  endtask

  // ------------------------------------------------------------ control

  task automatic run_case(string name);
    intents_on = name != "random";
    $display("case %s", name);
    gen.desc_intents.delete();
    cyc_intents.delete();
    desc_seen   = 1'b0;
    gen.cur_lim = gen.reset_limits();
    gen.reset_samples(3);
    gen.idle(2);
    case (name)
      "knob_as": gen.case_knob(KNOB_AS);
      "knob_cs": gen.case_knob(KNOB_CS);
      "knob_st": gen.case_knob(KNOB_ST);
      "knob_hold": gen.case_knob(KNOB_HOLD);
      "wait": gen.case_wait();
      "fault_no_cs": gen.case_fault_no_cs();
      "fault_rw_both": gen.case_fault_rw_both();
      "fault_cs_lost": gen.case_fault_cs_lost();
      "fault_lanes": gen.case_fault_lanes();
      "fault_combined": gen.case_fault_combined();
      "timeout_resync": gen.case_timeout_resync();
      "b2b_fastest": gen.case_b2b_fastest();
      "b2b_nominal": gen.case_b2b_nominal();
      "two_strobes": gen.case_two_strobes();
      "cs_only": gen.case_cs_only();
      "saturation": gen.case_saturation();
      "reset_mid": gen.case_reset_mid();
      "random": case_random();
      default: $fatal(1, "unknown case %s", name);
    endcase
    gen.idle(FLUSH_SAMPLES);
    play();
    checks++;
    if (gen.desc_intents.size() != 0 || cyc_intents.size() != 0)
      fail($sformatf(
           "case %s: %0d intended descriptors and %0d checked cycles never came (next: %s)",
           name,
           gen.desc_intents.size(),
           cyc_intents.size(),
           (gen.desc_intents.size() != 0) ? gen.desc_intents[0].what : cyc_intents[0].what
           ));
  endtask

  // Flags raised and not raised over the random stream; each must be seen
  // both ways (LANE_MISMATCH needs two lanes).
  function automatic void flag_summary();
    string names[VIOL_W] = '{
        "SHORT_AS",
        "SHORT_CS",
        "SHORT_ST",
        "SHORT_HOLD",
        "NO_CS",
        "RW_BOTH",
        "CS_LOST",
        "LANE_MISMATCH",
        "TIMEOUT"
    };
    $display("flag summary over %0d checked cycles (raised / not raised):", dut_cycs);
    for (int unsigned i = 0; i < VIOL_W; i++) begin
      $display("  %-14s %7d / %7d", names[i], model.flag_raised[i], model.flag_clear[i]);
      checks++;
      if (i == VB_LANE_MISMATCH && LANES == 1) begin
        if (model.flag_raised[i] != 0) fail("LANE_MISMATCH raised with a single lane");
      end else if (model.flag_raised[i] == 0 || model.flag_clear[i] == 0) begin
        fail($sformatf(
             "flag %s never %s in the random stream",
             names[i],
             (model.flag_raised[i] == 0) ? "raised" : "cleared"
             ));
      end
    end
    $display("  timeouts %0d, chip-select-only %0d, second strobes %0d, resets %0d",
             model.timeouts, model.cs_only, model.after_hold, model.resets);
    // RESYNC ended by chip select with a strobe still on, and the cycle that
    // strobe opens timing out in turn, must both be in the stream.
    $display("  RESYNC ended with a strobe on %0d, timeouts of the cycles it opened %0d",
             model.resync_strobe_exits, model.resync_retimeouts);
    checks += 2;
    if (model.resync_strobe_exits == 0)
      fail("RESYNC never ended with a strobe on in the random stream");
    if (model.resync_retimeouts == 0)
      fail("no cycle opened on a strobe left from RESYNC timed out in the random stream");
  endfunction

  initial begin
    string case_name;
    int seed;
    string all_cases[$] = '{
        "knob_as",
        "knob_cs",
        "knob_st",
        "knob_hold",
        "wait",
        "fault_no_cs",
        "fault_rw_both",
        "fault_cs_lost",
        "fault_lanes",
        "fault_combined",
        "timeout_resync",
        "b2b_fastest",
        "b2b_nominal",
        "two_strobes",
        "cs_only",
        "saturation",
        "reset_mid"
    };
    if (!$value$plusargs("case=%s", case_name)) case_name = "all";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_decoder: DATA_W %0d ADDR_W %0d TCNT_W %0d case %s seed %0d", DATA_W, ADDR_W,
             TCNT_W, case_name, seed);
    if (case_name == "all") foreach (all_cases[i]) run_case(all_cases[i]);
    else run_case(case_name);
    if (case_name == "random") flag_summary();
    $display("clocks %0d, checks %0d (intent checks %0d), descriptors %0d, checked cycles %0d",
             clock_n, checks, intent_checks, dut_descs, dut_cycs);
    $display("model: %0d cycles predicted, errors %0d", model.cycles, errors);
    if (checks == 0 || dut_descs == 0) $fatal(1, "no checks ran");
    if (errors != 0) $fatal(1, "%0d mismatches", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
