// Reference model of the bus phase model and the timing checker of
// doc/spec.rst (Bus phase model, Timing checker). It keeps the sample history
// since reset, cuts it into cycles at each close and computes every field of a
// cycle by counting over its slice of the history.
package tb_decoder_pkg;
  import rt_pkg::*;

  // One clock of decoder input: the registered pins, the reset level at the
  // edge that ends the clock, and the limits in force during the clock.
  typedef struct {
    bit                  rst_n;
    bit                  cs;
    bit                  rd;
    bit [LANES_MAX-1:0]  wr;
    bit                  wt;
    bit [ADDR_W_MAX-1:0] addr;
    bit [DATA_W_MAX-1:0] data;
    limits_t             lim;
  } smp_t;

  function automatic bit is_strobe(smp_t smp);
    return smp.rd || (smp.wr != '0);
  endfunction

  function automatic bit is_idle(smp_t smp);
    return !smp.cs && !is_strobe(smp);
  endfunction

  function automatic bit is_wait_strobe(smp_t smp);
    return is_strobe(smp) && smp.wt;
  endfunction

  function automatic int unsigned sat(int unsigned value, int unsigned max_value);
    return (value > max_value) ? max_value : value;
  endfunction

  // Checker rules (Timing checker, flags table), one bit at a time.
  function automatic viol_t check_rules(cycle_desc_t desc, limits_t lim, int unsigned lanes);
    viol_t viol = '0;
    viol[VB_SHORT_AS] = desc.t_as < lim.l_as;
    viol[VB_SHORT_CS] = desc.t_cs < lim.l_cs;
    viol[VB_SHORT_ST] = desc.t_st < lim.l_st;
    viol[VB_SHORT_HOLD] = (desc.kind == KIND_WRITE) && !desc.timeout && (desc.t_hold < lim.l_hold);
    viol[VB_NO_CS] = desc.no_cs;
    viol[VB_RW_BOTH] = desc.rw_both;
    viol[VB_CS_LOST] = desc.cs_lost;
    for (int unsigned i = 0; i < lanes; i++) begin
      for (int unsigned j = 0; j < lanes; j++) begin
        if (desc.lane_cnt[i] != 0 && desc.lane_cnt[j] != 0 && desc.lane_cnt[i] != desc.lane_cnt[j])
          viol[VB_LANE_MISMATCH] = 1'b1;
      end
    end
    viol[VB_TIMEOUT] = (lim.l_to != 0) && (desc.wait_run > lim.l_to);
    return viol;
  endfunction

  function automatic string viol_names(viol_t viol);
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
    string text = "";
    for (int unsigned i = 0; i < VIOL_W; i++) begin
      if (viol[i]) text = {text, (text == "") ? "" : "|", names[i]};
    end
    return (text == "") ? "none" : text;
  endfunction

  // Lists the fields in which two descriptors differ.
  function automatic string desc_diff(cycle_desc_t actual, cycle_desc_t expected);
    string text = "";
    if (actual.kind != expected.kind)
      text = {text, $sformatf(" kind %0d/%0d", expected.kind, actual.kind)};
    if (actual.be != expected.be) text = {text, $sformatf(" be %0h/%0h", expected.be, actual.be)};
    if (actual.addr != expected.addr)
      text = {text, $sformatf(" addr %0h/%0h", expected.addr, actual.addr)};
    if (actual.data != expected.data)
      text = {text, $sformatf(" data %0h/%0h", expected.data, actual.data)};
    if (actual.t_as != expected.t_as)
      text = {text, $sformatf(" t_as %0d/%0d", expected.t_as, actual.t_as)};
    if (actual.t_cs != expected.t_cs)
      text = {text, $sformatf(" t_cs %0d/%0d", expected.t_cs, actual.t_cs)};
    if (actual.t_st != expected.t_st)
      text = {text, $sformatf(" t_st %0d/%0d", expected.t_st, actual.t_st)};
    if (actual.t_hold != expected.t_hold)
      text = {text, $sformatf(" t_hold %0d/%0d", expected.t_hold, actual.t_hold)};
    if (actual.t_wait != expected.t_wait)
      text = {text, $sformatf(" t_wait %0d/%0d", expected.t_wait, actual.t_wait)};
    if (actual.wait_run != expected.wait_run)
      text = {text, $sformatf(" wait_run %0d/%0d", expected.wait_run, actual.wait_run)};
    for (int unsigned i = 0; i < LANES_MAX; i++) begin
      if (actual.lane_cnt[i] != expected.lane_cnt[i])
        text = {
          text, $sformatf(" lane_cnt[%0d] %0d/%0d", i, expected.lane_cnt[i], actual.lane_cnt[i])
        };
    end
    if (actual.no_cs != expected.no_cs)
      text = {text, $sformatf(" no_cs %0d/%0d", expected.no_cs, actual.no_cs)};
    if (actual.rw_both != expected.rw_both)
      text = {text, $sformatf(" rw_both %0d/%0d", expected.rw_both, actual.rw_both)};
    if (actual.cs_lost != expected.cs_lost)
      text = {text, $sformatf(" cs_lost %0d/%0d", expected.cs_lost, actual.cs_lost)};
    if (actual.timeout != expected.timeout)
      text = {text, $sformatf(" timeout %0d/%0d", expected.timeout, actual.timeout)};
    return (text == "") ? " (none)" : text;
  endfunction

  function automatic string rec_diff(rec_t actual, rec_t expected);
    string text = "";
    if (actual.kind != expected.kind)
      text = {text, $sformatf(" kind %0d/%0d", expected.kind, actual.kind)};
    if (actual.mark != expected.mark)
      text = {text, $sformatf(" mark %0d/%0d", expected.mark, actual.mark)};
    if (actual.be != expected.be) text = {text, $sformatf(" be %0h/%0h", expected.be, actual.be)};
    if (actual.addr != expected.addr)
      text = {text, $sformatf(" addr %0h/%0h", expected.addr, actual.addr)};
    if (actual.data != expected.data)
      text = {text, $sformatf(" data %0h/%0h", expected.data, actual.data)};
    if (actual.viol != expected.viol)
      text = {
        text,
        $sformatf(
            " viol %03h (%s)/%03h (%s)",
            expected.viol,
            viol_names(
                expected.viol
            ),
            actual.viol,
            viol_names(
                actual.viol
            )
        )
      };
    if (actual.delta != expected.delta)
      text = {text, $sformatf(" delta %0d/%0d", expected.delta, actual.delta)};
    return (text == "") ? " (none)" : text;
  endfunction

  class dec_model #(
      int unsigned DATA_W = 16,
      int unsigned ADDR_W = 4,
      int unsigned TCNT_W = 8
  );
    localparam int unsigned LANES = DATA_W / 8;
    localparam int unsigned WCNT_W = (TCNT_W > WCNT_W_MIN) ? TCNT_W : WCNT_W_MIN;
    localparam int unsigned TCNT_MAX = (1 << TCNT_W) - 1;
    localparam int unsigned WCNT_MAX = (1 << WCNT_W) - 1;
    // History index of the first pin sample after a reset edge.
    localparam int FIRST_SAMPLE = 1;

    // Where the history stands with respect to cycle framing.
    typedef enum {
      BETWEEN_CYCLES,  // no cycle open
      IN_CYCLE,        // a cycle opened at open_at and is still open
      AFTER_TIMEOUT    // closed by the ready timeout; waiting for chip select inactive
    } frame_e;

    smp_t hist[$];  // samples since the last reset edge
    // Wait strobe samples in a row ending at each history sample.
    int unsigned wait_tail[$];
    frame_e frame;
    int unsigned open_at;
    bit open_after_hold;  // second strobe under a held chip select
    int unsigned inherited_cs;  // T_hold of the cycle it follows
    bit known;  // a reset edge has been seen

    // Registered outputs predicted for the current clock.
    bit exp_desc_valid;
    cycle_desc_t exp_desc;
    bit exp_cyc_valid;
    rec_t exp_cyc;
    bit exp_idle;
    // Combinational outputs predicted for the current clock; valid only when
    // comb_known (not defined for a wait strobe sample in RESYNC, which belongs
    // to no cycle, the sample with chip select inactive that ends it included).
    bit comb_known;
    int unsigned exp_live_run;
    bit exp_timeout;

    // Statistics of the predicted cycles, for the random summary.
    int unsigned cycles;
    int unsigned clock_n;
    int unsigned flag_raised[VIOL_W];
    int unsigned flag_clear[VIOL_W];
    int unsigned timeouts;
    int unsigned cs_only;
    int unsigned after_hold;
    int unsigned resets;
    // Resynchronizations ended by chip select with a strobe still active, and
    // timeouts of the cycles that strobe opened.
    int unsigned resync_strobe_exits;
    int unsigned resync_retimeouts;
    bit strobe_left;  // the last sample ended RESYNC with a strobe
    bit opened_on_left;  // the open cycle opened on such a strobe

    function new();
      known = 1'b0;
      frame = BETWEEN_CYCLES;
      hist.delete();
      wait_tail.delete();
      exp_desc_valid = 1'b0;
      exp_cyc_valid = 1'b0;
      exp_idle = 1'b1;
      comb_known = 1'b0;
      cycles = 0;
      clock_n = 0;
      timeouts = 0;
      cs_only = 0;
      after_hold = 0;
      resets = 0;
      resync_strobe_exits = 0;
      resync_retimeouts = 0;
      strobe_left = 1'b0;
      opened_on_left = 1'b0;
      foreach (flag_raised[i]) begin
        flag_raised[i] = 0;
        flag_clear[i]  = 0;
      end
    endfunction

    // The wait run including sample smp: the wait strobe samples of the open
    // cycle that end just before smp, plus smp.
    function int unsigned live_run(smp_t smp);
      int unsigned run;
      int          index;
      if (!is_wait_strobe(smp)) return 0;
      run = 1;
      if (frame == IN_CYCLE) begin
        // The run back from the last sample, but not past the open.
        index = int'(hist.size()) - 1;
        if (index >= int'(open_at)) begin
          run += (wait_tail[index] < index - int'(open_at) + 1) ? wait_tail[index] :
              index - int'(open_at) + 1;
        end
      end
      return sat(run, WCNT_MAX);
    endfunction

    // Sample smp of this clock would continue the strobe of the open cycle.
    function bit continues_strobe(smp_t smp);
      return frame == IN_CYCLE && is_strobe(smp) && hist.size() > open_at &&
          is_strobe(hist[hist.size()-1]);
    endfunction

    function bit times_out(smp_t smp);
      int unsigned run = live_run(smp);
      return continues_strobe(smp) && smp.lim.l_to != 0 && run > smp.lim.l_to;
    endfunction

    // Combinational predictions for the clock that presents sample smp.
    function void predict_comb(smp_t smp);
      comb_known   = known && !(frame == AFTER_TIMEOUT && is_wait_strobe(smp));
      exp_live_run = live_run(smp);
      exp_timeout  = smp.lim.l_to != 0 && exp_live_run > smp.lim.l_to;
    endfunction

    // Samples immediately before index `at` with chip select inactive and the
    // address of sample `at`. The input of the clock after a reset edge is the
    // pin registers' reset value, not a pin sample, and is no setup clock: a
    // cycle in progress at reset release has address setup 0.
    function int unsigned setup_before(int unsigned at);
      int unsigned count = 0;
      int          index = int'(at) - 1;
      while (index >= FIRST_SAMPLE && !hist[index].cs && hist[index].addr == hist[at].addr) begin
        count++;
        index--;
      end
      return count;
    endfunction

    // Everything the descriptor of the cycle in hist[first..last] carries.
    function cycle_desc_t summarize(int unsigned first, int unsigned last, bit by_timeout);
      cycle_desc_t                 desc;
      int                          first_strobe = -1;
      int                          last_strobe = -1;
      int unsigned                 strobes = 0;
      int unsigned                 waits = 0;
      int unsigned                 run = 0;
      int unsigned                 longest = 0;
      int unsigned                 holds = 0;
      int unsigned                 lane_clocks       [LANES_MAX];
      bit          [LANES_MAX-1:0] lanes_seen = '0;
      bit                          read_seen = 1'b0;
      bit                          both_seen = 1'b0;
      bit                          lost_seen = 1'b0;
      desc = '0;
      foreach (lane_clocks[i]) lane_clocks[i] = 0;
      for (int unsigned i = first; i <= last; i++) begin
        smp_t sample;
        sample = hist[i];
        if (is_strobe(sample)) begin
          if (first_strobe < 0) first_strobe = int'(i);
          last_strobe = int'(i);
          strobes++;
          if (sample.wt) begin
            waits++;
            run++;
            if (run > longest) longest = run;
          end else begin
            run = 0;
          end
          for (int unsigned lane = 0; lane < LANES; lane++)
          if (sample.wr[lane]) lane_clocks[lane]++;
          lanes_seen |= sample.wr;
          read_seen |= sample.rd;
          if (sample.rd && sample.wr != '0) both_seen = 1'b1;
          if (int'(i) > first_strobe && hist[first_strobe].cs && !sample.cs) lost_seen = 1'b1;
        end
      end
      desc.t_as = CNT_W_MAX'(sat(setup_before(first), TCNT_MAX));
      if (first_strobe < 0) begin
        desc.kind = KIND_CS_ONLY;
        desc.be   = '0;
        desc.addr = hist[last].addr;
        desc.data = hist[last].data;
        desc.t_cs = CNT_W_MAX'(sat(last - first + 1, TCNT_MAX));
      end else begin
        for (int unsigned i = last_strobe + 1; i <= last; i++) if (!is_strobe(hist[i])) holds++;
        desc.kind = (lanes_seen != '0) ? KIND_WRITE : KIND_READ;
        desc.be = (lanes_seen != '0) ? lanes_seen : LANES_MAX'((1 << LANES) - 1);
        desc.addr = hist[last_strobe].addr;
        desc.data = hist[last_strobe].data;
        desc.t_cs = CNT_W_MAX
            '(open_after_hold ? inherited_cs : sat(int'(first_strobe) - int'(first), TCNT_MAX));
        desc.t_st = CNT_W_MAX'(sat(strobes, TCNT_MAX));
        desc.t_hold = CNT_W_MAX'(sat(holds, TCNT_MAX));
        desc.t_wait = CNT_W_MAX'(sat(waits, WCNT_MAX));
        desc.wait_run = CNT_W_MAX'(sat(longest, WCNT_MAX));
        for (int unsigned lane = 0; lane < LANES; lane++)
        desc.lane_cnt[lane] = CNT_W_MAX'(sat(lane_clocks[lane], TCNT_MAX));
        desc.no_cs   = !hist[first_strobe].cs;
        desc.rw_both = both_seen;
        desc.cs_lost = lost_seen;
        desc.timeout = by_timeout;
      end
      return desc;
    endfunction

    // Advances the model over the edge that ends the clock presenting smp:
    // the checker takes this clock's descriptor, the decoder this sample.
    function void step(smp_t smp);
      bit          next_desc_valid = 1'b0;
      cycle_desc_t next_desc = '0;
      bit          ends_on_strobe = 1'b0;
      int unsigned now;
      // Checker: registers the descriptor of this clock with this clock's limits.
      if (known && smp.rst_n && exp_desc_valid) begin
        exp_cyc_valid = 1'b1;
        exp_cyc = '0;
        exp_cyc.kind = exp_desc.kind;
        exp_cyc.mark = 1'b0;
        exp_cyc.be = exp_desc.be;
        exp_cyc.addr = exp_desc.addr;
        exp_cyc.data = exp_desc.data;
        exp_cyc.viol = check_rules(exp_desc, smp.lim, LANES);
        exp_cyc.delta = '0;
        for (int unsigned i = 0; i < VIOL_W; i++) begin
          if (exp_cyc.viol[i]) flag_raised[i]++;
          else flag_clear[i]++;
        end
      end else begin
        exp_cyc_valid = 1'b0;
      end
      clock_n++;
      if (!smp.rst_n) begin
        if (known) resets++;
        known = 1'b1;
        hist.delete();
        wait_tail.delete();
        frame = BETWEEN_CYCLES;
        strobe_left = 1'b0;
        exp_desc_valid = 1'b0;
        exp_idle = 1'b1;
        return;
      end
      if (!known) return;
      if (frame == IN_CYCLE && is_strobe(smp) && continues_strobe(smp) && times_out(smp)) begin
        remember(smp);
        now = hist.size() - 1;
        next_desc = summarize(open_at, now, 1'b1);
        next_desc_valid = 1'b1;
        frame = AFTER_TIMEOUT;
        timeouts++;
        if (opened_on_left) resync_retimeouts++;
      end else begin
        remember(smp);
        now = hist.size() - 1;
        case (frame)
          BETWEEN_CYCLES: begin
            if (!is_idle(smp)) begin
              frame = IN_CYCLE;
              open_at = now;
              open_after_hold = 1'b0;
              opened_on_left = strobe_left && is_strobe(smp);
            end
          end
          // The host gave the timed-out cycle up once it releases chip select,
          // whatever the strobes do; this sample opens nothing, and a strobe
          // still active opens a cycle from IDLE in the next one.
          AFTER_TIMEOUT: begin
            if (!smp.cs) begin
              frame = BETWEEN_CYCLES;
              ends_on_strobe = is_strobe(smp);
              if (ends_on_strobe) resync_strobe_exits++;
            end
          end
          default: begin
            if (is_idle(smp)) begin
              next_desc = summarize(open_at, now - 1, 1'b0);
              next_desc_valid = 1'b1;
              frame = BETWEEN_CYCLES;
            end else if (starts_new_strobe(smp, now)) begin
              // A new strobe after the hold of a held chip select.
              next_desc = summarize(open_at, now - 1, 1'b0);
              next_desc_valid = 1'b1;
              inherited_cs = next_desc.t_hold;
              open_at = now;
              open_after_hold = 1'b1;
              opened_on_left = 1'b0;
              after_hold++;
            end
          end
        endcase
      end
      if (next_desc_valid) begin
        cycles++;
        if (next_desc.kind == KIND_CS_ONLY) cs_only++;
      end
      strobe_left = ends_on_strobe;
      exp_desc_valid = next_desc_valid;
      exp_desc = next_desc;
      exp_idle = frame == BETWEEN_CYCLES;
    endfunction

    function void remember(smp_t smp);
      int unsigned run_before = (hist.size() > 0) ? wait_tail[hist.size()-1] : 0;
      wait_tail.push_back(is_wait_strobe(smp) ? run_before + 1 : 0);
      hist.push_back(smp);
    endfunction

    // Sample `now` is a strobe after a clock without one, in a cycle that
    // already had a strobe: the hold of a held chip select has ended.
    function bit starts_new_strobe(smp_t smp, int unsigned now);
      if (!is_strobe(smp)) return 1'b0;
      if (is_strobe(hist[now-1])) return 1'b0;
      return strobe_in(open_at, now - 1);
    endfunction

    function bit strobe_in(int unsigned first, int unsigned last);
      for (int unsigned i = first; i <= last; i++) if (is_strobe(hist[i])) return 1'b1;
      return 1'b0;
    endfunction

  endclass

endpackage
