// Stimulus of tb_decoder: a host-bus generator after the BFM's phases with
// fault injection, the directed cases that build sample streams with the
// values each cycle is meant to produce, and the random cycle source.
package tb_decoder_stim_pkg;
  import rt_pkg::*;
  import tb_decoder_pkg::*;

  // Any field of an intent left at ANY is not checked.
  localparam longint ANY = -1;

  // What a directed case built a cycle to produce.
  typedef struct {
    string  what;
    longint kind;
    longint be;
    longint addr;
    longint data;
    longint t_as;
    longint t_cs;
    longint t_st;
    longint t_hold;
    longint t_wait;
    longint wait_run;
    longint viol;
    longint spacing;   // clocks since the previous descriptor
    bit     want_cyc;  // a checked cycle follows (not killed by a reset)
  } intent_t;

  // The four timing knobs of the host.
  typedef enum {
    KNOB_AS,
    KNOB_CS,
    KNOB_ST,
    KNOB_HOLD
  } knob_e;

  // A host cycle as the BFM runs it: idle (old address), address setup,
  // chip-select setup, strobe (ready clocks plus wait runs), hold, finish;
  // with the fault injections of the random tests.
  typedef struct {
    rec_kind_e          kind;
    int                 idle_n;
    int                 as_n;
    int                 cs_n;
    int                 st_n;                   // strobe clocks with ready
    int                 hold_n;
    int                 fin_n;
    int                 wait_at;                // first wait run: strobe clock index and length
    int                 wait_n;
    int                 wait2_at;
    int                 wait2_n;
    bit [LANES_MAX-1:0] lanes;
    int                 lane_start[LANES_MAX];
    int                 lane_len[LANES_MAX];    // -1: to the end of the strobe
    bit                 no_cs;                  // chip select inactive from the first strobe clock
    int                 cs_on_at;               // with no_cs: strobe clock where it comes on
    int                 cs_lost_at;             // strobe clock where chip select drops
    int                 cs_lost_len;            // -1: stays off
    int                 rw_at;                  // strobe clocks with the other strobe active too
    int                 rw_n;
    bit                 same_addr;
    bit                 chained;                // second strobe under the held chip select
    bit                 wander;                 // address changes within the cycle
  } host_cyc_t;

  class dec_stim #(
      int unsigned DATA_W = 16,
      int unsigned ADDR_W = 4,
      int unsigned TCNT_W = 8
  );
    localparam int unsigned LANES = DATA_W / 8;
    localparam int unsigned WCNT_W = (TCNT_W > WCNT_W_MIN) ? TCNT_W : WCNT_W_MIN;
    localparam int unsigned TCNT_MAX = (1 << TCNT_W) - 1;
    localparam int unsigned WCNT_MAX = (1 << WCNT_W) - 1;
    localparam bit [LANES_MAX-1:0] ALL_LANES = LANES_MAX'((1 << LANES) - 1);
    // Longest limit the random stream picks, and the phases around it.
    localparam int unsigned RANDOM_LONG_MAX = 255;

    // Samples to play, one a clock, and the cycles they are meant to produce.
    smp_t                     stim        [$];
    intent_t                  desc_intents[$];
    // The address on the bus and the limits in force, as the stream stands.
    bit      [ADDR_W_MAX-1:0] bus_addr         = '0;
    limits_t                  cur_lim          = '0;
    // Stream indices of the phases of the last cycle built, and the sample
    // whose address and data that cycle should carry.
    int                       at_cs;
    int                       at_strobe;
    int                       at_hold;
    int                       at_fin;
    bit      [ADDR_W_MAX-1:0] key_addr;
    bit      [DATA_W_MAX-1:0] key_data;

    function limits_t mk_limits(int unsigned l_as, int unsigned l_cs, int unsigned l_st,
                                int unsigned l_hold, int unsigned l_to);
      limits_t lim = '0;
      lim.l_as   = CNT_W_MAX'(l_as);
      lim.l_cs   = CNT_W_MAX'(l_cs);
      lim.l_st   = CNT_W_MAX'(l_st);
      lim.l_hold = CNT_W_MAX'(l_hold);
      lim.l_to   = CNT_W_MAX'(l_to);
      return lim;
    endfunction

    function limits_t reset_limits();
      return mk_limits(LIMIT_AS_RST, LIMIT_CS_RST, LIMIT_ST_RST, LIMIT_HOLD_RST, LIMIT_TO_RST);
    endfunction

    function bit [DATA_W_MAX-1:0] rand_data();
      return DATA_W_MAX'({$urandom(), $urandom()} & ((64'd1 << DATA_W) - 1));
    endfunction

    function bit [ADDR_W_MAX-1:0] other_addr(bit [ADDR_W_MAX-1:0] from);
      bit [ADDR_W_MAX-1:0] next;
      do next = ADDR_W_MAX'($urandom() & ((32'd1 << ADDR_W) - 1)); while (next == from);
      return next;
    endfunction

    function smp_t idle_sample();
      smp_t smp;
      smp.rst_n = 1'b1;
      smp.cs = 1'b0;
      smp.rd = 1'b0;
      smp.wr = '0;
      smp.wt = 1'($urandom());
      smp.addr = bus_addr;
      smp.data = rand_data();
      smp.lim = cur_lim;
      return smp;
    endfunction

    function void idle(int count);
      repeat (count) stim.push_back(idle_sample());
    endfunction

    // Limits change only with two idle samples before, so that a close and its
    // check both see the old ones.
    function void set_limits(limits_t lim);
      idle(2);
      cur_lim = lim;
    endfunction

    function void reset_samples(int count);
      repeat (count) begin
        smp_t smp = idle_sample();
        smp.rst_n = 1'b0;
        stim.push_back(smp);
      end
    endfunction

    function host_cyc_t nominal(rec_kind_e kind);
      host_cyc_t cyc;
      cyc.kind = kind;
      cyc.idle_n = 1;
      cyc.as_n = 1;
      cyc.cs_n = 1;
      cyc.st_n = (kind == KIND_CS_ONLY) ? 0 : 3;
      cyc.hold_n = (kind == KIND_WRITE) ? 1 : 0;
      cyc.fin_n = 1;
      cyc.wait_at = 0;
      cyc.wait_n = 0;
      cyc.wait2_at = 0;
      cyc.wait2_n = 0;
      cyc.lanes = (kind == KIND_WRITE) ? ALL_LANES : '0;
      foreach (cyc.lane_start[i]) begin
        cyc.lane_start[i] = 0;
        cyc.lane_len[i]   = -1;
      end
      cyc.no_cs = 1'b0;
      cyc.cs_on_at = -1;
      cyc.cs_lost_at = -1;
      cyc.cs_lost_len = -1;
      cyc.rw_at = 0;
      cyc.rw_n = 0;
      cyc.same_addr = 1'b0;
      cyc.chained = 1'b0;
      cyc.wander = 1'b0;
      return cyc;
    endfunction

    function bit cs_at(host_cyc_t cyc, int i);
      if (cyc.no_cs) return cyc.cs_on_at >= 0 && i >= cyc.cs_on_at;
      if (cyc.cs_lost_at >= 0 && i >= cyc.cs_lost_at && (cyc.cs_lost_len < 0 || i < cyc.cs_lost_at + cyc.cs_lost_len))
        return 1'b0;
      return 1'b1;
    endfunction

    function void put_cycle(host_cyc_t cyc);
      int   total = cyc.st_n + cyc.wait_n + cyc.wait2_n;
      smp_t smp;
      at_cs = -1;
      at_strobe = -1;
      at_hold = -1;
      if (!cyc.chained) begin
        idle(cyc.idle_n);
        if (!cyc.same_addr) bus_addr = other_addr(bus_addr);
        idle(cyc.as_n);
        at_cs = stim.size();
        for (int i = 0; i < cyc.cs_n; i++) begin
          smp = idle_sample();
          smp.cs = 1'b1;
          if (cyc.wander && i > 0 && $urandom_range(3, 0) == 0) bus_addr = other_addr(bus_addr);
          smp.addr = bus_addr;
          stim.push_back(smp);
          key_addr = smp.addr;
          key_data = smp.data;
        end
      end else if (!cyc.same_addr) begin
        bus_addr = other_addr(bus_addr);
      end
      at_strobe = stim.size();
      for (int i = 0; i < total; i++) begin
        smp = idle_sample();
        if (cyc.wander && i > 0 && $urandom_range(3, 0) == 0) bus_addr = other_addr(bus_addr);
        smp.addr = bus_addr;
        smp.cs = cs_at(cyc, i);
        smp.wt = (i >= cyc.wait_at && i < cyc.wait_at + cyc.wait_n) ||
            (i >= cyc.wait2_at && i < cyc.wait2_at + cyc.wait2_n);
        if (cyc.kind == KIND_WRITE) begin
          for (int lane = 0; lane < int'(LANES); lane++) begin
            smp.wr[lane] = cyc.lanes[lane] && i >= cyc.lane_start[lane] &&
                (cyc.lane_len[lane] < 0 || i < cyc.lane_start[lane] + cyc.lane_len[lane]);
          end
          if (i >= cyc.rw_at && i < cyc.rw_at + cyc.rw_n) smp.rd = 1'b1;
        end else if (cyc.kind == KIND_READ) begin
          smp.rd = 1'b1;
          if (i >= cyc.rw_at && i < cyc.rw_at + cyc.rw_n)
            smp.wr = (cyc.lanes != '0) ? cyc.lanes : ALL_LANES;
        end
        stim.push_back(smp);
        key_addr = smp.addr;
        key_data = smp.data;
      end
      at_hold = stim.size();
      repeat (cyc.hold_n) begin
        smp = idle_sample();
        smp.cs = cs_at(cyc, total);
        stim.push_back(smp);
      end
      at_fin = stim.size();
      idle(cyc.fin_n);
    endfunction

    // The fields a cycle built by put_cycle was meant to have, for a cycle
    // without timeout; cases adjust them for faults.
    function intent_t intent_of(string what, host_cyc_t cyc, int prev_hold = 0);
      intent_t want;
      int      waits = cyc.wait_n + cyc.wait2_n;
      want.what = what;
      want.kind = (cyc.kind == KIND_CS_ONLY) ? KIND_CS_ONLY :
          (cyc.kind == KIND_WRITE || cyc.rw_n > 0) ? KIND_WRITE : KIND_READ;
      want.be = (want.kind == KIND_CS_ONLY) ? 0 : (want.kind == KIND_READ) ? ALL_LANES :
          (cyc.kind == KIND_WRITE) ? cyc.lanes : ((cyc.lanes != '0) ? cyc.lanes : ALL_LANES);
      want.addr = key_addr;
      want.data = key_data;
      want.t_as = cyc.chained ? 0 : cyc.same_addr ? ANY : sat(cyc.as_n, TCNT_MAX);
      want.t_cs = (cyc.kind == KIND_CS_ONLY) ? sat(cyc.cs_n, TCNT_MAX) :
          cyc.chained ? sat(prev_hold, TCNT_MAX) : sat(cyc.cs_n, TCNT_MAX);
      want.t_st = sat(cyc.st_n + waits, TCNT_MAX);
      want.t_hold = (cyc.kind == KIND_CS_ONLY) ? 0 : sat(cyc.hold_n, TCNT_MAX);
      want.t_wait = sat(waits, WCNT_MAX);
      want.wait_run = sat((cyc.wait_n > cyc.wait2_n) ? cyc.wait_n : cyc.wait2_n, WCNT_MAX);
      want.viol = 0;
      want.spacing = ANY;
      want.want_cyc = 1'b1;
      return want;
    endfunction

    function intent_t blank_intent(string what);
      intent_t want;
      want.what = what;
      want.kind = ANY;
      want.be = ANY;
      want.addr = ANY;
      want.data = ANY;
      want.t_as = ANY;
      want.t_cs = ANY;
      want.t_st = ANY;
      want.t_hold = ANY;
      want.t_wait = ANY;
      want.wait_run = ANY;
      want.viol = ANY;
      want.spacing = ANY;
      want.want_cyc = 1'b1;
      return want;
    endfunction

    function void expect_cycle(intent_t want);
      desc_intents.push_back(want);
    endfunction

    // One sample of the given pins on the current address; returns its index.
    function int bus_sample(bit cs_on, bit rd_on, bit [LANES_MAX-1:0] wr_on, bit wait_on);
      smp_t smp;
      smp = idle_sample();
      smp.cs = cs_on;
      smp.rd = rd_on;
      smp.wr = wr_on;
      smp.wt = wait_on;
      stim.push_back(smp);
      return stim.size() - 1;
    endfunction

    // A read, or a write on every lane, built sample by sample, with the
    // address and data of sample key_at and violation code viol; set_counts
    // gives it the counts it was built to have.
    function intent_t strobe_intent(string what, rec_kind_e kind, int key_at, longint viol);
      intent_t want;
      want = blank_intent(what);
      want.kind = kind;
      want.be = ALL_LANES;
      want.addr = stim[key_at].addr;
      want.data = stim[key_at].data;
      want.viol = viol;
      return want;
    endfunction

    function void set_counts(ref intent_t want, input int t_as, int t_cs, int t_st, int t_hold,
                             int t_wait, int wait_run);
      want.t_as = sat(t_as, TCNT_MAX);
      want.t_cs = sat(t_cs, TCNT_MAX);
      want.t_st = sat(t_st, TCNT_MAX);
      want.t_hold = sat(t_hold, TCNT_MAX);
      want.t_wait = sat(t_wait, WCNT_MAX);
      want.wait_run = sat(wait_run, WCNT_MAX);
    endfunction

    function longint vb(int unsigned bit_index);
      return longint'(1) << bit_index;
    endfunction

    function string kind_name(rec_kind_e kind);
      return (kind == KIND_WRITE) ? "write" : (kind == KIND_READ) ? "read" : "cs-only";
    endfunction

    // ------------------------------------------------------------ directed cases

    function int unsigned knob_limit(limits_t lim, knob_e knob);
      case (knob)
        KNOB_AS: return lim.l_as;
        KNOB_CS: return lim.l_cs;
        KNOB_ST: return lim.l_st;
        default: return lim.l_hold;
      endcase
    endfunction

    // Each timing knob at limit-1, limit and limit+1, under the reset limits,
    // random limits and a limit of 0 for that knob.
    task case_knob(knob_e knob);
      limits_t     sets  [$];
      limits_t     lim;
      int unsigned limit;
      int          values[$];
      rec_kind_e   kinds [2] = '{KIND_READ, KIND_WRITE};
      sets.push_back(reset_limits());
      repeat (3)
        sets.push_back(mk_limits(
                       $urandom_range(
                           6, 1
                       ),
                       $urandom_range(
                           6, 1
                       ),
                       $urandom_range(
                           8, 2
                       ),
                       $urandom_range(
                           6, 1
                       ),
                       LIMIT_TO_RST
                       ));
      lim = reset_limits();
      case (knob)
        KNOB_AS: lim.l_as = 0;
        KNOB_CS: lim.l_cs = 0;
        KNOB_ST: lim.l_st = 0;
        default: lim.l_hold = 0;
      endcase
      sets.push_back(lim);
      foreach (sets[set_i]) begin
        lim = sets[set_i];
        set_limits(lim);
        limit = knob_limit(lim, knob);
        values.delete();
        if (limit > 0) values.push_back(int'(limit) - 1);
        values.push_back(int'(limit));
        values.push_back(int'(limit) + 1);
        foreach (kinds[kind_i]) begin
          foreach (values[v_i]) begin
            host_cyc_t cyc;
            intent_t   want;
            int        value;
            bit        short_flag;
            cyc = nominal(kinds[kind_i]);
            value = values[v_i];
            cyc.as_n = lim.l_as;
            cyc.cs_n = lim.l_cs;
            cyc.st_n = (lim.l_st > 0) ? lim.l_st : 1;
            cyc.hold_n = (cyc.kind == KIND_WRITE) ? lim.l_hold : 0;
            case (knob)
              KNOB_AS: cyc.as_n = value;
              KNOB_CS: cyc.cs_n = value;
              KNOB_ST: begin
                cyc.st_n = value;
                if (value == 0) begin
                  // No strobe: a cycle of chip select alone.
                  cyc = nominal(KIND_CS_ONLY);
                  cyc.as_n = lim.l_as;
                  cyc.cs_n = (lim.l_cs > 0) ? lim.l_cs : 1;
                end
              end
              default: cyc.hold_n = value;
            endcase
            put_cycle(cyc);
            want = intent_of(
                $sformatf(
                    "%s knob %0d, limit %0d, %s", knob.name(), value, limit, kind_name(cyc.kind)
                ),
                cyc
            );
            short_flag = value < int'(limit);
            case (knob)
              KNOB_AS: want.viol = short_flag ? vb(VB_SHORT_AS) : 0;
              KNOB_CS: want.viol = short_flag ? vb(VB_SHORT_CS) : 0;
              KNOB_ST: want.viol = short_flag ? vb(VB_SHORT_ST) : 0;
              default: want.viol = (short_flag && cyc.kind == KIND_WRITE) ? vb(VB_SHORT_HOLD) : 0;
            endcase
            expect_cycle(want);
          end
        end
      end
    endtask

    // Wait states: none, one, a run at the timeout limit and one over it.
    task case_wait();
      int unsigned to_limits[$];
      rec_kind_e   kinds    [2] = '{KIND_READ, KIND_WRITE};
      to_limits.push_back(LIMIT_TO_RST);
      to_limits.push_back(1);
      to_limits.push_back($urandom_range(40, 2));
      to_limits.push_back($urandom_range(WCNT_MAX - 1, LIMIT_TO_RST + 1));
      foreach (to_limits[set_i]) begin
        int unsigned l_to;
        int unsigned waits[$];
        l_to  = to_limits[set_i];
        waits = '{0, 1, l_to, l_to + 1};
        set_limits(mk_limits(LIMIT_AS_RST, LIMIT_CS_RST, LIMIT_ST_RST, LIMIT_HOLD_RST, l_to));
        foreach (kinds[kind_i]) begin
          foreach (waits[w_i]) begin
            for (int extra = 0; extra <= ((waits[w_i] > l_to) ? 3 : 0); extra += 3) begin
              host_cyc_t cyc;
              intent_t   want;
              cyc = nominal(kinds[kind_i]);
              cyc.wait_at = 1;
              cyc.wait_n = waits[w_i] + extra;
              put_cycle(cyc);
              want = intent_of(
                  $sformatf(
                      "%0d wait states (+%0d), L_to %0d, %s",
                      waits[w_i],
                      extra,
                      l_to,
                      kind_name(
                          cyc.kind
                      )
                  ),
                  cyc
              );
              if (waits[w_i] > l_to) begin
                // Closed in the clock of the wait one over the limit.
                want.t_st = sat(1 + l_to + 1, TCNT_MAX);
                want.t_wait = sat(l_to + 1, WCNT_MAX);
                want.wait_run = sat(l_to + 1, WCNT_MAX);
                want.t_hold = 0;
                want.addr = ANY;
                want.data = ANY;
                want.viol = vb(VB_TIMEOUT);
              end
              expect_cycle(want);
            end
          end
          if (l_to >= 3) begin
            // Two runs: the longest run counts, not the total.
            host_cyc_t cyc;
            cyc = nominal(kinds[kind_i]);
            cyc.wait_at = 0;
            cyc.wait_n = 2;
            cyc.wait2_at = 3;
            cyc.wait2_n = 3;
            put_cycle(cyc);
            expect_cycle(intent_of($sformatf("wait runs 2 and 3, L_to %0d", l_to), cyc));
          end
        end
      end
      // A timeout limit of 0 never flags; at its largest value neither.
      foreach (kinds[kind_i]) begin
        int unsigned l_values[2] = '{0, WCNT_MAX};
        foreach (l_values[l_i]) begin
          host_cyc_t cyc;
          cyc = nominal(kinds[kind_i]);
          set_limits(mk_limits(
                     LIMIT_AS_RST, LIMIT_CS_RST, LIMIT_ST_RST, LIMIT_HOLD_RST, l_values[l_i]));
          cyc.wait_at = 1;
          cyc.wait_n  = (l_values[l_i] == 0) ? 100 : WCNT_MAX + 2;
          put_cycle(cyc);
          expect_cycle(intent_of(
                       $sformatf("%0d wait states, L_to %0d", cyc.wait_n, l_values[l_i]), cyc));
        end
      end
    endtask

    task case_fault_no_cs();
      rec_kind_e kinds[2] = '{KIND_READ, KIND_WRITE};
      foreach (kinds[kind_i]) begin
        host_cyc_t cyc;
        intent_t   want;
        bit        is_write;
        is_write = kinds[kind_i] == KIND_WRITE;
        set_limits(reset_limits());
        cyc = nominal(kinds[kind_i]);
        cyc.no_cs = 1'b1;
        cyc.cs_n = 0;
        cyc.hold_n = 0;
        put_cycle(cyc);
        want = intent_of({"strobe without chip select, ", kind_name(cyc.kind)}, cyc);
        want.viol = vb(VB_NO_CS) | vb(VB_SHORT_CS) | (is_write ? vb(VB_SHORT_HOLD) : 0);
        expect_cycle(want);
        // Chip select active in setup, gone at the first strobe clock.
        cyc = nominal(kinds[kind_i]);
        cyc.no_cs = 1'b1;
        cyc.hold_n = 0;
        put_cycle(cyc);
        want = intent_of({"chip select gone at the strobe, ", kind_name(cyc.kind)}, cyc);
        want.viol = vb(VB_NO_CS) | (is_write ? vb(VB_SHORT_HOLD) : 0);
        expect_cycle(want);
        // Chip select comes on in the middle of the strobe: not CS_LOST.
        cyc = nominal(kinds[kind_i]);
        cyc.no_cs = 1'b1;
        cyc.cs_n = 0;
        cyc.cs_on_at = 1;
        cyc.hold_n = 1;
        put_cycle(cyc);
        want = intent_of({"chip select late in the strobe, ", kind_name(cyc.kind)}, cyc);
        want.viol = vb(VB_NO_CS) | vb(VB_SHORT_CS);
        expect_cycle(want);
        // Alone: the limits that the missing chip select also breaks at 0.
        set_limits(mk_limits(LIMIT_AS_RST, 0, LIMIT_ST_RST, 0, LIMIT_TO_RST));
        cyc = nominal(kinds[kind_i]);
        cyc.no_cs = 1'b1;
        cyc.cs_n = 0;
        cyc.hold_n = 0;
        put_cycle(cyc);
        want = intent_of({"strobe without chip select alone, ", kind_name(cyc.kind)}, cyc);
        want.viol = vb(VB_NO_CS);
        expect_cycle(want);
      end
    endtask

    task case_fault_rw_both();
      host_cyc_t cyc;
      intent_t   want;
      set_limits(reset_limits());
      cyc = nominal(KIND_WRITE);
      cyc.rw_at = 1;
      cyc.rw_n = 1;
      put_cycle(cyc);
      want = intent_of("write with the read strobe in one clock", cyc);
      want.viol = vb(VB_RW_BOTH);
      expect_cycle(want);
      cyc = nominal(KIND_WRITE);
      cyc.rw_at = 0;
      cyc.rw_n = 3;
      put_cycle(cyc);
      want = intent_of("write with the read strobe throughout", cyc);
      want.viol = vb(VB_RW_BOTH);
      expect_cycle(want);
      // A read with every write lane in one clock is a write.
      cyc = nominal(KIND_READ);
      cyc.rw_at = 2;
      cyc.rw_n = 1;
      cyc.hold_n = 1;
      put_cycle(cyc);
      want = intent_of("read with the write strobes in one clock", cyc);
      want.viol = vb(VB_RW_BOTH);
      expect_cycle(want);
      cyc = nominal(KIND_READ);
      cyc.rw_at = 2;
      cyc.rw_n = 1;
      cyc.hold_n = 0;
      put_cycle(cyc);
      want = intent_of("read with the write strobes, no hold", cyc);
      want.viol = vb(VB_RW_BOTH) | vb(VB_SHORT_HOLD);
      expect_cycle(want);
    endtask

    task case_fault_cs_lost();
      rec_kind_e kinds[2] = '{KIND_READ, KIND_WRITE};
      foreach (kinds[kind_i]) begin
        host_cyc_t cyc;
        intent_t   want;
        bit        is_write;
        is_write = kinds[kind_i] == KIND_WRITE;
        set_limits(reset_limits());
        for (int at = 1; at <= 2; at++) begin
          cyc = nominal(kinds[kind_i]);
          cyc.cs_lost_at = at;
          put_cycle(cyc);
          want = intent_of(
              $sformatf("chip select lost at strobe clock %0d, %s", at, kind_name(cyc.kind)), cyc);
          want.t_hold = 0;
          want.viol = vb(VB_CS_LOST) | (is_write ? vb(VB_SHORT_HOLD) : 0);
          expect_cycle(want);
        end
        cyc = nominal(kinds[kind_i]);
        cyc.cs_lost_at = 1;
        cyc.cs_lost_len = 1;
        put_cycle(cyc);
        want = intent_of({"chip select off for one strobe clock, ", kind_name(cyc.kind)}, cyc);
        want.viol = vb(VB_CS_LOST);
        expect_cycle(want);
        set_limits(mk_limits(LIMIT_AS_RST, LIMIT_CS_RST, LIMIT_ST_RST, 0, LIMIT_TO_RST));
        cyc = nominal(kinds[kind_i]);
        cyc.cs_lost_at = 1;
        put_cycle(cyc);
        want = intent_of({"chip select lost alone, ", kind_name(cyc.kind)}, cyc);
        want.t_hold = 0;
        want.viol = vb(VB_CS_LOST);
        expect_cycle(want);
      end
    endtask

    task case_fault_lanes();
      host_cyc_t cyc;
      intent_t   want;
      set_limits(reset_limits());
      cyc = nominal(KIND_WRITE);
      cyc.lanes = LANES_MAX'(1);
      put_cycle(cyc);
      want = intent_of("write on lane 0 only", cyc);
      expect_cycle(want);
      if (LANES < 2) return;
      cyc = nominal(KIND_WRITE);
      cyc.lane_len[1] = 2;
      put_cycle(cyc);
      want = intent_of("lane 1 released a clock early", cyc);
      want.viol = vb(VB_LANE_MISMATCH);
      expect_cycle(want);
      cyc = nominal(KIND_WRITE);
      cyc.lane_start[0] = 1;
      put_cycle(cyc);
      want = intent_of("lane 0 starts a clock late", cyc);
      want.viol = vb(VB_LANE_MISMATCH);
      expect_cycle(want);
      cyc = nominal(KIND_WRITE);
      cyc.lanes = LANES_MAX'(2);
      cyc.st_n = 5;
      put_cycle(cyc);
      want = intent_of("write on lane 1 only", cyc);
      expect_cycle(want);
      if (LANES < 4) return;
      cyc = nominal(KIND_WRITE);
      cyc.lanes = LANES_MAX'(4'b1011);
      put_cycle(cyc);
      want = intent_of("lanes 0, 1 and 3 equal, lane 2 idle", cyc);
      expect_cycle(want);
      cyc = nominal(KIND_WRITE);
      cyc.lane_len[2] = 1;
      put_cycle(cyc);
      want = intent_of("lane 2 one clock of three", cyc);
      want.viol = vb(VB_LANE_MISMATCH);
      expect_cycle(want);
    endtask

    task case_fault_combined();
      host_cyc_t cyc;
      intent_t want;
      int unsigned l_to = 4;
      set_limits(mk_limits(LIMIT_AS_RST, LIMIT_CS_RST, LIMIT_ST_RST, LIMIT_HOLD_RST, l_to));
      cyc = nominal(KIND_WRITE);
      cyc.no_cs = 1'b1;
      cyc.cs_n = 0;
      cyc.hold_n = 0;
      cyc.rw_at = 1;
      cyc.rw_n = 1;
      if (LANES > 1) cyc.lane_len[LANES-1] = 2;
      put_cycle(cyc);
      want = intent_of("no chip select, both strobes, unequal lanes", cyc);
      want.viol = vb(VB_NO_CS) | vb(VB_SHORT_CS) | vb(VB_SHORT_HOLD) | vb(VB_RW_BOTH) |
          ((LANES > 1) ? vb(VB_LANE_MISMATCH) : 0);
      expect_cycle(want);
      cyc = nominal(KIND_WRITE);
      cyc.cs_lost_at = 2;
      cyc.rw_at = 0;
      cyc.rw_n = 1;
      if (LANES > 1) cyc.lane_start[0] = 1;
      put_cycle(cyc);
      want = intent_of("chip select lost, both strobes, unequal lanes", cyc);
      want.t_hold = 0;
      want.viol = vb(VB_CS_LOST) | vb(VB_SHORT_HOLD) | vb(VB_RW_BOTH) |
          ((LANES > 1) ? vb(VB_LANE_MISMATCH) : 0);
      expect_cycle(want);
      // A strobe without chip select that times out: chip select is already
      // inactive, so RESYNC lasts one clock and the rest of the strobe opens a
      // cycle without chip select in the next sample, its address setup every
      // sample since the address changed.
      cyc = nominal(KIND_READ);
      cyc.no_cs = 1'b1;
      cyc.cs_n = 0;
      cyc.wait_at = 1;
      cyc.wait_n = l_to + 3;
      put_cycle(cyc);
      want = blank_intent("no chip select and timeout");
      want.kind = KIND_READ;
      want.t_st = 1 + l_to + 1;
      want.wait_run = l_to + 1;
      want.viol = vb(VB_NO_CS) | vb(VB_SHORT_CS) | vb(VB_TIMEOUT);
      expect_cycle(want);
      want = intent_of("rest of the strobe after a timeout without chip select", cyc);
      want.t_as = sat(cyc.as_n + 1 + l_to + 2, TCNT_MAX);
      want.t_cs = 0;
      want.t_st = cyc.st_n + cyc.wait_n - (1 + l_to + 2);
      want.t_wait = cyc.wait_n - (l_to + 2);
      want.wait_run = want.t_wait;
      want.viol = vb(VB_NO_CS) | vb(VB_SHORT_CS);
      expect_cycle(want);
      cyc = nominal(KIND_READ);
      put_cycle(cyc);
      expect_cycle(intent_of("clean read after a timeout without chip select", cyc));
      cyc = nominal(KIND_WRITE);
      cyc.cs_lost_at = 1;
      cyc.wait_at = 2;
      cyc.wait_n = l_to + 2;
      put_cycle(cyc);
      want = blank_intent("chip select lost and timeout");
      want.kind = KIND_WRITE;
      want.t_hold = 0;
      want.viol = vb(VB_CS_LOST) | vb(VB_TIMEOUT);
      expect_cycle(want);
      // Chip select is inactive at the timeout: the last strobe clock, after
      // the one-clock RESYNC, is a cycle of its own without chip select, its
      // address setup every sample since chip select was lost; the hold with
      // chip select off is its idle sample.
      want = intent_of("strobe left after chip select lost and timeout", cyc);
      want.t_as = sat(cyc.st_n + cyc.wait_n - 2, TCNT_MAX);
      want.t_cs = 0;
      want.t_st = 1;
      want.t_hold = 0;
      want.t_wait = 0;
      want.wait_run = 0;
      want.viol = vb(VB_NO_CS) | vb(VB_SHORT_CS) | vb(VB_SHORT_ST) | vb(VB_SHORT_HOLD);
      expect_cycle(want);
      cyc = nominal(KIND_WRITE);
      cyc.rw_at = 0;
      cyc.rw_n = 1;
      if (LANES > 1) cyc.lane_start[1] = 1;
      cyc.wait_at = 2;
      cyc.wait_n  = l_to + 1;
      put_cycle(cyc);
      want = blank_intent("both strobes, unequal lanes and timeout");
      want.kind = KIND_WRITE;
      want.t_st = 2 + l_to + 1;
      want.viol = vb(VB_RW_BOTH) | vb(VB_TIMEOUT) | ((LANES > 1) ? vb(VB_LANE_MISMATCH) : 0);
      expect_cycle(want);
      cyc = nominal(KIND_WRITE);
      put_cycle(cyc);
      expect_cycle(intent_of("clean write after the faults", cyc));
    endtask

    // Idle, one address setup clock, one chip-select setup clock and a strobe
    // of one ready clock then wait states under chip select up to the wait one
    // over l_to, which closes the cycle in its own clock; expects that cycle
    // and returns the index of its timeout sample.
    function int timeout_under_cs(rec_kind_e kind, int unsigned l_to, string what);
      bit      [LANES_MAX-1:0] lanes = (kind == KIND_WRITE) ? ALL_LANES : '0;
      bit                      is_read = kind == KIND_READ;
      int                      timeout_at = 0;
      intent_t                 want;
      idle(1);
      bus_addr = other_addr(bus_addr);
      idle(1);
      void'(bus_sample(1'b1, 1'b0, '0, 1'b0));
      void'(bus_sample(1'b1, is_read, lanes, 1'b0));
      for (int i = 0; i <= int'(l_to); i++) timeout_at = bus_sample(1'b1, is_read, lanes, 1'b1);
      want = strobe_intent(what, kind, timeout_at, vb(VB_TIMEOUT));
      set_counts(want, 1, 1, l_to + 2, 0, l_to + 1, l_to + 1);
      expect_cycle(want);
      return timeout_at;
    endfunction

    // Chip select held while the strobes come and go, with and without both
    // strobes, gaps and wait states: in RESYNC none of it opens or counts.
    function void resync_toggles(int count);
      bit [LANES_MAX-1:0] top_lane = LANES_MAX'(1) << (LANES - 1);
      for (int k = 0; k < count; k++) begin
        bit rd_on = (k % 6 == 0) || (k % 6 == 3);
        bit [LANES_MAX-1:0] wr_on = (k % 6 == 2) ? ALL_LANES : (k % 6 == 3) ? LANES_MAX'(1) :
            (k % 6 == 5) ? top_lane : '0;
        void'(bus_sample(1'b1, rd_on, wr_on, k % 3 != 0));
      end
    endfunction

    // After a timeout the decoder waits in RESYNC while chip select stays
    // active: no cycle opens on the rest of the strobe, on the hold, nor on a
    // second strobe under the same chip select. The first sample with chip
    // select inactive ends RESYNC whatever the strobes do; a strobe still
    // active opens a cycle from IDLE in the next sample (the specification,
    // Cycle framing).
    task case_timeout_resync();
      host_cyc_t cyc;
      intent_t want;
      int unsigned l_to = 3;
      int unsigned held_n = 24;
      int timeout_at;
      int open_at;
      int key_at;
      int first_at;
      longint viol;
      set_limits(mk_limits(LIMIT_AS_RST, LIMIT_CS_RST, LIMIT_ST_RST, LIMIT_HOLD_RST, l_to));
      cyc = nominal(KIND_WRITE);
      cyc.wait_at = 1;
      cyc.wait_n = l_to + 3;
      cyc.hold_n = 3;
      cyc.fin_n = 0;
      put_cycle(cyc);
      want = blank_intent("timeout");
      want.kind = KIND_WRITE;
      want.t_st = 1 + l_to + 1;
      want.t_wait = l_to + 1;
      want.wait_run = l_to + 1;
      want.t_hold = 0;
      want.viol = vb(VB_TIMEOUT);
      expect_cycle(want);
      cyc = nominal(KIND_READ);
      cyc.chained = 1'b1;
      cyc.hold_n = 2;
      put_cycle(cyc);
      cyc = nominal(KIND_READ);
      put_cycle(cyc);
      expect_cycle(intent_of("clean read after RESYNC", cyc));
      // A timeout whose strobe ends straight into an idle sample, and a cycle
      // that opens in the next sample.
      cyc = nominal(KIND_READ);
      cyc.wait_at = 0;
      cyc.wait_n = l_to + 1;
      cyc.st_n = 0;
      cyc.fin_n = 1;
      put_cycle(cyc);
      want = blank_intent("timeout in the last strobe clock");
      want.kind = KIND_READ;
      want.t_st = l_to + 1;
      want.viol = vb(VB_TIMEOUT);
      expect_cycle(want);
      cyc = nominal(KIND_WRITE);
      cyc.idle_n = 0;
      cyc.as_n = 0;
      put_cycle(cyc);
      want = intent_of("write opening right after the idle sample", cyc);
      want.viol = vb(VB_SHORT_AS);
      expect_cycle(want);
      // RESYNC through a long chip-select-only stretch.
      cyc = nominal(KIND_READ);
      cyc.wait_at = 2;
      cyc.wait_n = l_to + 5;
      cyc.hold_n = 6;
      put_cycle(cyc);
      want = blank_intent("timeout before a long hold");
      want.viol = vb(VB_TIMEOUT);
      expect_cycle(want);
      cyc = nominal(KIND_WRITE);
      put_cycle(cyc);
      expect_cycle(intent_of("clean write after RESYNC", cyc));
      // A write held by wait states under chip select past the timeout, one
      // more sample held, then chip select released for release_n samples with
      // the strobe and the waits on. The first released sample ends RESYNC and
      // opens nothing; the next opens a cycle from IDLE with T_cs 0 and the
      // released sample as its address setup, NO_CS if chip select is still
      // inactive there. Chip select then comes back during the strobe: no
      // CS_LOST for a cycle that began without it, even with chip select
      // inactive at a later strobe sample (release_n 3). With ready still off
      // that cycle times out in turn, L_to + 1 samples after its open, and
      // RESYNC holds through the rest of the strobe and the hold; with ready
      // back it ends with a hold and the idle sample.
      for (int release_n = 1; release_n <= 3; release_n++) begin
        for (int again = 0; again <= 1; again++) begin
          string what;
          string opened;
          what = $sformatf("chip select released %0d clocks after a timeout", release_n);
          if (again == 1) what = {what, ", ready still off"};
          else what = {what, ", ready back"};
          opened = {what, ": the cycle it opens"};
          viol = ((release_n > 1) ? vb(VB_NO_CS) : 0) | vb(VB_SHORT_CS);
          timeout_at = timeout_under_cs(KIND_WRITE, l_to, {"timeout before ", what});
          void'(bus_sample(1'b1, 1'b0, ALL_LANES, 1'b1));
          for (int i = 0; i < release_n; i++) void'(bus_sample(1'b0, 1'b0, ALL_LANES, 1'b1));
          open_at = timeout_at + 3;
          if (again == 1) begin
            // Released samples after the open are wait strobe samples of the
            // new cycle; the rest of its run is under chip select.
            while (stim.size() <= open_at + l_to) void'(bus_sample(1'b1, 1'b0, ALL_LANES, 1'b1));
            want = strobe_intent(opened, KIND_WRITE, open_at + l_to, viol | vb(VB_TIMEOUT));
            set_counts(want, 1, 0, l_to + 1, 0, l_to + 1, l_to + 1);
            want.spacing = l_to + 3;
            expect_cycle(want);
            void'(bus_sample(1'b1, 1'b0, ALL_LANES, 1'b1));
            void'(bus_sample(1'b1, 1'b1, '0, 1'b0));
            void'(bus_sample(1'b1, 1'b0, '0, 1'b0));
            void'(bus_sample(1'b1, 1'b0, '0, 1'b1));
          end else begin
            while (stim.size() <= open_at + 2) void'(bus_sample(1'b1, 1'b0, ALL_LANES, 1'b0));
            void'(bus_sample(1'b1, 1'b0, '0, 1'b0));
            want = strobe_intent(opened, KIND_WRITE, open_at + 2, viol);
            set_counts(want, 1, 0, 3, 1, release_n - 1, release_n - 1);
            want.spacing = 7;
            expect_cycle(want);
          end
          idle(1);
          cyc = nominal(KIND_WRITE);
          put_cycle(cyc);
          expect_cycle(intent_of({"clean write after ", what}, cyc));
        end
      end
      // Chip select released for good while the strobe is still on: the idle
      // sample where the strobe ends closes the short cycle without chip
      // select that the rest of the strobe opened (not a timeout, so a write
      // with no hold is SHORT_HOLD); a strobe that ends at the sample ending
      // RESYNC opens nothing.
      for (int strobe_n = 0; strobe_n <= 2; strobe_n++) begin
        string what;
        what = $sformatf("strobe %0d clocks past the one releasing chip select", strobe_n);
        timeout_at = timeout_under_cs(KIND_WRITE, l_to, {"timeout before a ", what});
        void'(bus_sample(1'b1, 1'b0, ALL_LANES, 1'b1));
        key_at = bus_sample(1'b0, 1'b0, ALL_LANES, 1'b1);
        for (int i = 0; i < strobe_n; i++) key_at = bus_sample(1'b0, 1'b0, ALL_LANES, 1'b1);
        idle(1);
        if (strobe_n > 0) begin
          viol = vb(VB_NO_CS) | vb(VB_SHORT_CS) | vb(VB_SHORT_ST) | vb(VB_SHORT_HOLD);
          want = strobe_intent(what, KIND_WRITE, key_at, viol);
          set_counts(want, 1, 0, strobe_n, 0, strobe_n, strobe_n);
          want.spacing = 3 + strobe_n;
          expect_cycle(want);
        end
        cyc = nominal(KIND_WRITE);
        put_cycle(cyc);
        expect_cycle(intent_of({"clean write after a ", what}, cyc));
      end
      // A write strobe without chip select held with ready off: chip select is
      // already inactive at each timeout, so RESYNC lasts one clock and the
      // next sample opens the next cycle, a TIMEOUT every L_to + 2 clocks. The
      // address-setup run goes on through all of them (chip select inactive,
      // address unchanged), saturating at narrow counters; the strobe ends two
      // clocks into the last cycle, which the idle sample closes.
      idle(1);
      bus_addr = other_addr(bus_addr);
      idle(1);
      first_at = stim.size();
      repeat (3 * (l_to + 2) + 2) void'(bus_sample(1'b0, 1'b0, ALL_LANES, 1'b1));
      idle(1);
      viol = vb(VB_NO_CS) | vb(VB_SHORT_CS);
      for (int k = 0; k < 3; k++) begin
        string what;
        what = $sformatf("strobe without chip select, timeout %0d", k);
        open_at = first_at + k * int'(l_to + 2);
        want = strobe_intent(what, KIND_WRITE, open_at + l_to, viol | vb(VB_TIMEOUT));
        set_counts(want, 1 + k * int'(l_to + 2), 0, l_to + 1, 0, l_to + 1, l_to + 1);
        want.spacing = (k == 0) ? ANY : l_to + 2;
        expect_cycle(want);
      end
      open_at = first_at + 3 * int'(l_to + 2);
      viol = viol | vb(VB_SHORT_ST) | vb(VB_SHORT_HOLD);
      want =
          strobe_intent("strobe without chip select, the end of it", KIND_WRITE, open_at + 1, viol);
      set_counts(want, 1 + 3 * int'(l_to + 2), 0, 2, 0, 2, 2);
      want.spacing = 4;
      expect_cycle(want);
      cyc = nominal(KIND_READ);
      put_cycle(cyc);
      expect_cycle(intent_of("clean read after the timeouts without chip select", cyc));
      // RESYNC with chip select held for a long stretch while the strobes come
      // and go: nothing opens until chip select goes inactive, here with the
      // read strobe and a wait still on; the next sample opens a read without
      // chip select.
      timeout_at = timeout_under_cs(KIND_READ, l_to, "read timeout before a long chip select");
      resync_toggles(held_n);
      void'(bus_sample(1'b0, 1'b1, '0, 1'b1));
      void'(bus_sample(1'b0, 1'b1, '0, 1'b0));
      key_at = bus_sample(1'b0, 1'b1, '0, 1'b0);
      idle(1);
      viol = vb(VB_NO_CS) | vb(VB_SHORT_CS) | vb(VB_SHORT_ST);
      want =
          strobe_intent("read strobe left when the long chip select ends", KIND_READ, key_at, viol);
      set_counts(want, 1, 0, 2, 0, 0, 0);
      want.spacing = held_n + 4;
      expect_cycle(want);
      cyc = nominal(KIND_READ);
      put_cycle(cyc);
      expect_cycle(intent_of("clean read after the long chip select", cyc));
      // A strobe without chip select times out and chip select comes on in the
      // RESYNC clock with the strobe still on: RESYNC now holds for as long as
      // chip select does, and the write strobe left when it ends opens a cycle.
      idle(1);
      bus_addr = other_addr(bus_addr);
      idle(1);
      for (int j = 0; j <= int'(l_to); j++) timeout_at = bus_sample(1'b0, 1'b0, ALL_LANES, 1'b1);
      viol = vb(VB_NO_CS) | vb(VB_SHORT_CS) | vb(VB_TIMEOUT);
      want = strobe_intent("timeout without chip select before chip select comes on", KIND_WRITE,
                           timeout_at, viol);
      set_counts(want, 1, 0, l_to + 1, 0, l_to + 1, l_to + 1);
      expect_cycle(want);
      void'(bus_sample(1'b1, 1'b0, ALL_LANES, 1'b1));
      resync_toggles(held_n - 1);
      void'(bus_sample(1'b0, 1'b0, ALL_LANES, 1'b1));
      key_at = bus_sample(1'b0, 1'b0, ALL_LANES, 1'b1);
      idle(1);
      viol = vb(VB_NO_CS) | vb(VB_SHORT_CS) | vb(VB_SHORT_ST) | vb(VB_SHORT_HOLD);
      want =
          strobe_intent("write strobe left when that chip select ends", KIND_WRITE, key_at, viol);
      set_counts(want, 1, 0, 1, 0, 1, 1);
      want.spacing = held_n + 3;
      expect_cycle(want);
      cyc = nominal(KIND_WRITE);
      put_cycle(cyc);
      expect_cycle(intent_of("clean write after RESYNC under chip select", cyc));
    endtask

    // The fastest legal rates: chip select one clock low, one high; and
    // strobe, gap, strobe under one held chip select.
    task case_b2b_fastest();
      host_cyc_t cyc;
      intent_t   want;
      limits_t   limit_sets[2];
      limit_sets[0] = mk_limits(0, 0, 0, 0, LIMIT_TO_RST);
      limit_sets[1] = reset_limits();
      foreach (limit_sets[set_i]) begin
        bit at_reset = set_i == 1;
        set_limits(limit_sets[set_i]);
        for (int n = 0; n < 20; n++) begin
          cyc = nominal((n % 2 == 0) ? KIND_READ : KIND_WRITE);
          cyc.idle_n = 0;
          cyc.as_n = 0;
          cyc.cs_n = 0;
          cyc.st_n = 1;
          cyc.hold_n = 0;
          cyc.fin_n = 1;
          put_cycle(cyc);
          want = intent_of($sformatf("chip select one clock low, cycle %0d", n), cyc);
          want.spacing = (n == 0) ? ANY : 2;
          want.viol = at_reset ? (vb(VB_SHORT_AS) | vb(VB_SHORT_CS) | vb(VB_SHORT_ST) |
                                  ((cyc.kind == KIND_WRITE) ? vb(VB_SHORT_HOLD) : 0)) : 0;
          expect_cycle(want);
        end
        idle(3);
        for (int n = 0; n < 20; n++) begin
          cyc = nominal((n % 3 == 0) ? KIND_READ : KIND_WRITE);
          cyc.chained = n > 0;
          cyc.st_n = 1;
          cyc.hold_n = 1;
          cyc.fin_n = (n == 19) ? 1 : 0;
          put_cycle(cyc);
          want = intent_of($sformatf("strobe, gap, strobe under one chip select, cycle %0d", n),
                           cyc, 1);
          want.spacing = (n == 0) ? ANY : 2;
          want.viol = at_reset ? (((n > 0) ? vb(VB_SHORT_AS) : 0) | vb(VB_SHORT_ST)) : 0;
          expect_cycle(want);
        end
      end
    endtask

    // Nominal BFM cycles back to back: reads 7 clocks, writes 8.
    task case_b2b_nominal();
      host_cyc_t cyc;
      intent_t   want;
      set_limits(reset_limits());
      for (int n = 0; n < 40; n++) begin
        cyc = nominal(($urandom_range(1, 0) == 0) ? KIND_READ : KIND_WRITE);
        cyc.same_addr = n >= 30;
        put_cycle(cyc);
        want = intent_of($sformatf("nominal %s %0d", kind_name(cyc.kind), n), cyc);
        want.spacing = (n == 0) ? ANY : (cyc.kind == KIND_WRITE) ? 8 : 7;
        // Same address again: finish, idle and setup all count.
        if (cyc.same_addr) want.t_as = 3;
        expect_cycle(want);
      end
    endtask

    // Second (and third) strobes under one chip select: T_as 0 and T_cs the
    // T_hold of the cycle before.
    task case_two_strobes();
      host_cyc_t cyc;
      intent_t   want;
      rec_kind_e firsts [3] = '{KIND_WRITE, KIND_WRITE, KIND_READ};
      rec_kind_e seconds[3] = '{KIND_WRITE, KIND_READ, KIND_WRITE};
      set_limits(reset_limits());
      for (int hold = 1; hold <= 3; hold++) begin
        foreach (firsts[pair_i]) begin
          cyc = nominal(firsts[pair_i]);
          cyc.hold_n = hold;
          cyc.fin_n = 0;
          put_cycle(cyc);
          expect_cycle(intent_of($sformatf("first strobe, hold %0d", hold), cyc));
          cyc = nominal(seconds[pair_i]);
          cyc.chained = 1'b1;
          cyc.same_addr = hold == 2;
          put_cycle(cyc);
          want = intent_of($sformatf("second strobe after hold %0d", hold), cyc, hold);
          want.viol = vb(VB_SHORT_AS) |
              ((cyc.kind == KIND_WRITE && cyc.hold_n < 1) ? vb(VB_SHORT_HOLD) : 0);
          expect_cycle(want);
        end
      end
      cyc = nominal(KIND_WRITE);
      cyc.hold_n = 2;
      cyc.fin_n = 0;
      put_cycle(cyc);
      expect_cycle(intent_of("first of three strobes", cyc));
      cyc = nominal(KIND_WRITE);
      cyc.chained = 1'b1;
      cyc.hold_n = 3;
      cyc.fin_n = 0;
      put_cycle(cyc);
      want = intent_of("second of three strobes", cyc, 2);
      want.viol = vb(VB_SHORT_AS);
      expect_cycle(want);
      cyc = nominal(KIND_READ);
      cyc.chained = 1'b1;
      cyc.st_n = 2;
      put_cycle(cyc);
      want = intent_of("third of three strobes", cyc, 3);
      want.viol = vb(VB_SHORT_AS) | vb(VB_SHORT_ST);
      expect_cycle(want);
    endtask

    task case_cs_only();
      host_cyc_t cyc;
      intent_t   want;
      int        lengths[3] = '{1, 2, 5};
      set_limits(reset_limits());
      foreach (lengths[i]) begin
        cyc = nominal(KIND_CS_ONLY);
        cyc.cs_n = lengths[i];
        cyc.wander = 1'b1;
        put_cycle(cyc);
        want = intent_of($sformatf("chip select alone for %0d clocks", lengths[i]), cyc);
        want.viol = vb(VB_SHORT_ST);
        expect_cycle(want);
      end
      cyc = nominal(KIND_CS_ONLY);
      cyc.as_n = 0;
      cyc.cs_n = 1;
      cyc.fin_n = 1;
      put_cycle(cyc);
      want = intent_of("chip select alone, no address setup", cyc);
      want.viol = vb(VB_SHORT_AS) | vb(VB_SHORT_ST);
      expect_cycle(want);
      cyc = nominal(KIND_READ);
      cyc.idle_n = 0;
      cyc.as_n = 1;
      put_cycle(cyc);
      expect_cycle(intent_of("read after a chip-select-only cycle", cyc));
      set_limits(mk_limits(LIMIT_AS_RST, LIMIT_CS_RST, 0, LIMIT_HOLD_RST, LIMIT_TO_RST));
      cyc = nominal(KIND_CS_ONLY);
      cyc.cs_n = 3;
      put_cycle(cyc);
      expect_cycle(intent_of("chip select alone, strobe limit 0", cyc));
    endtask

    // Every count saturates and never wraps; a limit at its largest value flags
    // any count below it.
    task case_saturation();
      host_cyc_t   cyc;
      intent_t     want;
      int unsigned values[4] = '{TCNT_MAX, TCNT_MAX + 1, TCNT_MAX + 2, 2 * TCNT_MAX + 3};
      set_limits(mk_limits(0, 0, 0, 0, 0));
      foreach (values[i]) begin
        int value;
        value = values[i];
        cyc = nominal(KIND_WRITE);
        cyc.as_n = value;
        put_cycle(cyc);
        expect_cycle(intent_of($sformatf("address setup %0d", value), cyc));
        cyc = nominal(KIND_WRITE);
        cyc.cs_n = value;
        put_cycle(cyc);
        expect_cycle(intent_of($sformatf("chip-select setup %0d", value), cyc));
        cyc = nominal(KIND_CS_ONLY);
        cyc.cs_n = value;
        put_cycle(cyc);
        expect_cycle(intent_of($sformatf("chip select alone %0d", value), cyc));
        cyc = nominal(KIND_WRITE);
        cyc.st_n = value;
        put_cycle(cyc);
        expect_cycle(intent_of($sformatf("strobe %0d", value), cyc));
        cyc = nominal(KIND_WRITE);
        cyc.hold_n = value;
        cyc.fin_n = 0;
        put_cycle(cyc);
        expect_cycle(intent_of($sformatf("hold %0d", value), cyc));
        cyc = nominal(KIND_READ);
        cyc.chained = 1'b1;
        put_cycle(cyc);
        expect_cycle(intent_of($sformatf("strobe after hold %0d", value), cyc, value));
        if (LANES > 1) begin
          // Both lanes saturate: equal saturated counts are no mismatch.
          cyc = nominal(KIND_WRITE);
          cyc.st_n = value;
          cyc.lane_len[1] = TCNT_MAX;
          put_cycle(cyc);
          expect_cycle(intent_of($sformatf("lanes %0d and %0d", value, TCNT_MAX), cyc));
          cyc = nominal(KIND_WRITE);
          cyc.st_n = value;
          cyc.lane_len[1] = TCNT_MAX - 1;
          put_cycle(cyc);
          want = intent_of($sformatf("lanes %0d and %0d", value, TCNT_MAX - 1), cyc);
          want.viol = vb(VB_LANE_MISMATCH);
          expect_cycle(want);
        end
      end
      // Wait counts saturate at the wider wait width.
      cyc = nominal(KIND_READ);
      cyc.wait_at = 1;
      cyc.wait_n = WCNT_MAX + 2;
      put_cycle(cyc);
      expect_cycle(intent_of("wait counts saturated", cyc));
      set_limits(mk_limits(0, 0, 0, 0, WCNT_MAX));
      cyc = nominal(KIND_WRITE);
      cyc.wait_at = 2;
      cyc.wait_n = WCNT_MAX + 3;
      put_cycle(cyc);
      expect_cycle(intent_of("wait run past the largest timeout limit", cyc));
      // Limits at their largest value.
      set_limits(mk_limits(TCNT_MAX, TCNT_MAX, TCNT_MAX, TCNT_MAX, 0));
      foreach (values[i]) begin
        int vals[3];
        vals = '{TCNT_MAX - 1, TCNT_MAX, values[i]};
        foreach (vals[j]) begin
          int value;
          bit short_flag;
          value = vals[j];
          short_flag = value < int'(TCNT_MAX);
          cyc = nominal(KIND_WRITE);
          cyc.as_n = value;
          cyc.cs_n = value;
          cyc.st_n = value;
          cyc.hold_n = value;
          put_cycle(cyc);
          want = intent_of($sformatf("every phase %0d, limits %0d", value, TCNT_MAX), cyc);
          want.viol = short_flag ?
              (vb(VB_SHORT_AS) | vb(VB_SHORT_CS) | vb(VB_SHORT_ST) | vb(VB_SHORT_HOLD)) : 0;
          expect_cycle(want);
        end
      end
    endtask

    // Reset in the middle of a cycle: no descriptor from the reset, decoder
    // idle after it, and a cycle still in progress decoded from the first
    // sample after reset with no address setup.
    task case_reset_mid();
      host_cyc_t cyc;
      intent_t   want;
      set_limits(reset_limits());
      // Reset in the second strobe clock; the third is the first after reset.
      for (int top_like = 0; top_like <= 1; top_like++) begin
        cyc = nominal(KIND_WRITE);
        put_cycle(cyc);
        stim[at_strobe+1].rst_n = 1'b0;
        if (top_like == 1) begin
          // The pin registers reset too: the clock after shows idle pins.
          stim[at_strobe+2].cs = 1'b0;
          stim[at_strobe+2].wr = '0;
          // The hold that follows opens a cycle of chip select alone; the
          // reset value before it is no address setup clock.
          want = intent_of("write reset in the strobe, idle pins after: the hold", cyc);
          want.kind = KIND_CS_ONLY;
          want.be = 0;
          want.addr = ANY;
          want.data = ANY;
          want.t_as = 0;
          want.t_cs = 1;
          want.t_st = 0;
          want.t_hold = 0;
          want.viol = vb(VB_SHORT_AS) | vb(VB_SHORT_ST);
        end else begin
          want = intent_of("write reset in the strobe: rest of it", cyc);
          want.t_as = 0;
          want.t_cs = 0;
          want.t_st = 1;
          want.viol = vb(VB_SHORT_AS) | vb(VB_SHORT_CS) | vb(VB_SHORT_ST);
        end
        expect_cycle(want);
      end
      // A read held by wait states, reset for two clocks; the pin registers
      // show their reset value (idle, address held) in the clock after each
      // reset edge; the rest of the strobe opens from IDLE with no setup.
      cyc = nominal(KIND_READ);
      cyc.wait_at = 0;
      cyc.wait_n = 20;
      put_cycle(cyc);
      for (int i = at_strobe + 10; i <= at_strobe + 11; i++) stim[i].rst_n = 1'b0;
      for (int i = at_strobe + 11; i <= at_strobe + 12; i++) begin
        stim[i].cs = 1'b0;
        stim[i].rd = 1'b0;
      end
      want = blank_intent("read held by waits across a two-clock reset");
      want.kind = KIND_READ;
      want.t_as = 0;
      want.t_cs = 0;
      want.t_st = 20 + 3 - 13;
      want.viol = vb(VB_SHORT_AS) | vb(VB_SHORT_CS);
      expect_cycle(want);
      // Reset in chip-select setup.
      cyc = nominal(KIND_READ);
      cyc.cs_n = 3;
      put_cycle(cyc);
      stim[at_cs+1].rst_n = 1'b0;
      want = intent_of("read reset in chip-select setup", cyc);
      want.t_as = 0;
      want.t_cs = 1;
      want.viol = vb(VB_SHORT_AS);
      expect_cycle(want);
      // Reset in the hold: the rest of the hold opens a chip-select-only cycle.
      cyc = nominal(KIND_WRITE);
      cyc.hold_n = 3;
      put_cycle(cyc);
      stim[at_hold+1].rst_n = 1'b0;
      want = blank_intent("write reset in the hold");
      want.kind = KIND_CS_ONLY;
      want.t_as = 0;
      want.t_cs = 1;
      want.t_st = 0;
      want.viol = vb(VB_SHORT_AS) | vb(VB_SHORT_ST);
      expect_cycle(want);
      // Reset at the edge that would take the close sample: no descriptor.
      cyc = nominal(KIND_READ);
      put_cycle(cyc);
      stim[at_fin].rst_n = 1'b0;
      // Reset one clock after the close: the descriptor is out, its check is not.
      cyc = nominal(KIND_WRITE);
      cyc.fin_n = 2;
      put_cycle(cyc);
      stim[at_fin+1].rst_n = 1'b0;
      want = intent_of("write reset as its descriptor reaches the checker", cyc);
      want.want_cyc = 1'b0;
      expect_cycle(want);
      // A long reset across a whole cycle.
      cyc = nominal(KIND_WRITE);
      cyc.idle_n = 3;
      put_cycle(cyc);
      for (int i = at_cs - 1; i < at_fin; i++) stim[i].rst_n = 1'b0;
      // Reset while resynchronizing after a timeout: the strobe still active
      // after reset opens a cycle.
      set_limits(mk_limits(LIMIT_AS_RST, LIMIT_CS_RST, LIMIT_ST_RST, LIMIT_HOLD_RST, 2));
      cyc = nominal(KIND_READ);
      cyc.wait_at = 0;
      cyc.wait_n = 4;
      cyc.st_n = 3;
      put_cycle(cyc);
      want = blank_intent("timeout before the reset");
      want.viol = vb(VB_TIMEOUT);
      expect_cycle(want);
      stim[at_strobe+4].rst_n = 1'b0;
      want = blank_intent("strobe left after a reset in RESYNC");
      want.kind = KIND_READ;
      want.t_as = 0;
      want.t_cs = 0;
      want.t_st = 2;
      want.viol = vb(VB_SHORT_AS) | vb(VB_SHORT_CS) | vb(VB_SHORT_ST);
      expect_cycle(want);
      cyc = nominal(KIND_WRITE);
      put_cycle(cyc);
      expect_cycle(intent_of("clean write after the resets", cyc));
    endtask

    // ------------------------------------------------------------ random

    // Phases around the limit, and now and then one that saturates its
    // counter (rarer at wide counters, where such a phase is thousands of
    // clocks; the directed saturation case covers those).
    function int pick_knob(int unsigned limit);
      int unsigned roll = $urandom_range(99, 0);
      if (roll < 35) return limit;
      if (roll < 55) return (limit > 0) ? limit - 1 : 0;
      if (roll < 75) return limit + 1;
      if (roll < 97 || (TCNT_MAX > RANDOM_LONG_MAX && $urandom_range(7, 0) != 0))
        return $urandom_range(limit + 3, 0);
      return $urandom_range(TCNT_MAX + 3, TCNT_MAX - 1);
    endfunction

    // Limits: reset values, small ones, 0, and large ones up to the largest
    // value (bounded at wide counters to keep the stream short).
    function int unsigned pick_limit(int unsigned usual);
      int unsigned roll = $urandom_range(99, 0);
      if (roll < 10) return 0;
      if (roll < 45) return usual;
      if (roll < 92) return $urandom_range(5, 1);
      if (roll < 96) return (TCNT_MAX > RANDOM_LONG_MAX) ? RANDOM_LONG_MAX : TCNT_MAX;
      return $urandom_range((TCNT_MAX > RANDOM_LONG_MAX) ? RANDOM_LONG_MAX : TCNT_MAX, 0);
    endfunction

    function limits_t rand_limits();
      int unsigned roll = $urandom_range(99, 0);
      int unsigned l_to;
      if (roll < 10) l_to = 0;
      else if (roll < 35) l_to = LIMIT_TO_RST;
      else if (roll < 85) l_to = $urandom_range(8, 1);
      else if (roll < 93) l_to = $urandom_range(WCNT_MAX - 1, 1);
      else l_to = WCNT_MAX;
      return mk_limits(
          pick_limit(
              LIMIT_AS_RST
          ),
          pick_limit(
              LIMIT_CS_RST
          ),
          pick_limit(
              LIMIT_ST_RST
          ),
          pick_limit(
              LIMIT_HOLD_RST
          ),
          l_to
      );
    endfunction

    function host_cyc_t rand_cycle(bit chained);
      host_cyc_t   cyc;
      int unsigned roll = $urandom_range(99, 0);
      int          total;
      bit          timeout_waits = 1'b0;
      cyc = nominal((roll < 45) ? KIND_READ : (roll < 92) ? KIND_WRITE : KIND_CS_ONLY);
      if (chained && cyc.kind == KIND_CS_ONLY) cyc = nominal(KIND_WRITE);
      cyc.chained = chained;
      cyc.idle_n = $urandom_range(99, 0) < 60 ? $urandom_range(1, 0) : $urandom_range(5, 0);
      cyc.as_n = pick_knob(cur_lim.l_as);
      cyc.cs_n = pick_knob(cur_lim.l_cs);
      if (cyc.kind == KIND_CS_ONLY) begin
        if (cyc.cs_n == 0) cyc.cs_n = 1;
      end else begin
        cyc.st_n = pick_knob(cur_lim.l_st);
        if (cyc.st_n == 0) cyc.st_n = 1;
        cyc.hold_n = pick_knob(cur_lim.l_hold);
      end
      cyc.fin_n = $urandom_range(99, 0) < 15 ? 0 : $urandom_range(2, 1);
      cyc.same_addr = $urandom_range(99, 0) < 12;
      cyc.wander = $urandom_range(99, 0) < 5;
      if (cyc.kind == KIND_CS_ONLY) return cyc;
      roll = $urandom_range(99, 0);
      if (roll < 20) begin
        cyc.wait_n  = $urandom_range(3, 1);
        cyc.wait_at = $urandom_range(cyc.st_n, 0);
      end else if (roll < 30 && cur_lim.l_to != 0 && cur_lim.l_to < 300) begin
        cyc.wait_n = $urandom_range(cur_lim.l_to + 2, (cur_lim.l_to > 1) ? cur_lim.l_to - 1 : 1);
        cyc.wait_at = $urandom_range(cyc.st_n, 0);
        timeout_waits = 1'b1;
      end else if (roll < 34) begin
        cyc.wait_n   = $urandom_range(4, 1);
        cyc.wait_at  = 0;
        cyc.wait2_n  = $urandom_range(4, 1);
        cyc.wait2_at = cyc.wait_n + 1;
        if (cyc.st_n < 2) cyc.st_n = 2;
      end
      total = cyc.st_n + cyc.wait_n + cyc.wait2_n;
      if (cyc.kind == KIND_WRITE) begin
        cyc.lanes = LANES_MAX'($urandom_range(ALL_LANES, 1));
        if ($urandom_range(99, 0) < 60) cyc.lanes = ALL_LANES;
        if (LANES > 1 && $urandom_range(99, 0) < 10) begin
          // Unequal byte strobes: lane 0 keeps the strobe up, another is shorter.
          int lane;
          lane = $urandom_range(LANES - 1, 1);
          cyc.lanes[0] = 1'b1;
          cyc.lanes[lane] = 1'b1;
          cyc.lane_start[lane] = $urandom_range(total - 1, 0);
          cyc.lane_len[lane] = $urandom_range(total, 1);
        end
      end
      roll = $urandom_range(99, 0);
      if (roll < 5) begin
        cyc.no_cs = 1'b1;
        if ($urandom_range(1, 0) == 0) cyc.cs_n = 0;
        if ($urandom_range(3, 0) == 0) cyc.cs_on_at = $urandom_range(total, 0);
      end else if (roll < 10) begin
        cyc.cs_lost_at  = $urandom_range(total - 1, 0);
        cyc.cs_lost_len = ($urandom_range(1, 0) == 0) ? -1 : $urandom_range(3, 1);
      end else if (roll < 13 && timeout_waits) begin
        // The host gives up a timed-out cycle with the strobe still on: chip
        // select released one to three clocks after the timeout, for good or
        // for a few clocks, with ready off short of or past another timeout of
        // the cycle the strobe opens from IDLE; or a strobe without chip
        // select held with ready off through up to three timeouts.
        int timeout_at;
        timeout_at = cyc.wait_at + int'(cur_lim.l_to);
        if ($urandom_range(3, 0) == 0) begin
          cyc.no_cs  = 1'b1;
          cyc.cs_n   = 0;
          cyc.wait_n = $urandom_range(3 * (cur_lim.l_to + 2), cur_lim.l_to + 1);
          if ($urandom_range(1, 0) == 0) cyc.cs_on_at = $urandom_range(cyc.wait_at + cyc.wait_n, 0);
        end else begin
          cyc.cs_lost_at = timeout_at + $urandom_range(3, 1);
          cyc.cs_lost_len = ($urandom_range(2, 0) == 0) ? -1 : $urandom_range(3, 1);
          cyc.wait_n = cyc.cs_lost_at - cyc.wait_at +
              (($urandom_range(1, 0) == 0) ? $urandom_range(cur_lim.l_to + 1, 1) :
               $urandom_range(cur_lim.l_to + 4, cur_lim.l_to + 2));
        end
      end
      if ($urandom_range(99, 0) < 6) begin
        cyc.rw_at = $urandom_range(total - 1, 0);
        cyc.rw_n  = $urandom_range(2, 1);
      end
      return cyc;
    endfunction

  endclass

endpackage
