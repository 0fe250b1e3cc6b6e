// Gate-signal monitor of the pw_pwm benches: measures every pulse and gap of
// the six gate outputs at their active levels (polarity taken off), counts
// overlaps and short gaps, and times each turn-on against the reference
// edge that asks for it: exactly its dead time later, or absent for a shorter pulse.
package pw_mon_pkg;

  localparam int unsigned PHASES = 3;
  localparam int unsigned SIDES = 2;
  localparam int unsigned SIDE_H = 0;
  localparam int unsigned SIDE_L = 1;

  // What one clock shows to the monitor, per phase and side: the pin at its
  // active level, the level the side's reference asks for (already aligned to
  // the pins: with no dead time the pin would follow it in the same clock),
  // the dead time of that side for an edge in this clock, and whether the
  // clock is in normal operation (enabled, no kill), where turn-ons are timed.
  typedef struct {
    bit          pin[PHASES][SIDES];
    bit          want[PHASES][SIDES];
    int unsigned dt[PHASES][SIDES];
    bit          judged[PHASES];
  } mon_in_t;

  class pw_gate_mon;
    string name;
    longint unsigned clk;
    bit started;
    // Pin state and its history.
    bit pin_r[PHASES][SIDES];
    longint unsigned on_clk[PHASES][SIDES];  // first active clock of the pulse
    longint unsigned off_clk[PHASES][SIDES];  // first inactive clock after the last pulse
    bit off_valid[PHASES][SIDES];  // off_clk is known
    // Reference run of each side: the clock it asked for the side to be on.
    bit want_r[PHASES][SIDES];
    longint unsigned want_clk[PHASES][SIDES];
    int unsigned want_dt[PHASES][SIDES];
    bit run_judged[PHASES][SIDES];  // every clock of the run so far was judged
    bit run_turned_on[PHASES][SIDES];

    // Figures.
    longint unsigned n_clocks;
    longint unsigned n_overlap;
    longint unsigned n_gaps;
    longint unsigned n_gap_short;
    longint unsigned min_gap_margin;  // smallest (gap - dead time) seen
    longint unsigned n_pulses[SIDES];
    longint unsigned min_width[SIDES];
    longint unsigned max_width[SIDES];
    longint unsigned n_timed_on;  // judged turn-ons, each timed against its reference edge
    longint unsigned n_exact_on;
    longint unsigned n_wrong_on;  // early, late, or with no reference asking for it
    longint unsigned n_missing;  // a judged reference run longer than its dead time gave no pulse
    longint unsigned n_suppressed;  // a judged reference run no longer than its dead time, no pulse
    longint unsigned n_wrong_off;  // the side stayed on after its reference left its level
    longint unsigned n_width_ok;  // pulses of width = reference width - dead time
    longint unsigned n_width_bad;
    int unsigned errors_shown;

    function new(string name);
      this.name = name;
      reset_history();
      n_clocks = 0;
      n_overlap = 0;
      n_gaps = 0;
      n_gap_short = 0;
      min_gap_margin = 64'hFFFF_FFFF_FFFF_FFFF;
      n_timed_on = 0;
      n_exact_on = 0;
      n_wrong_on = 0;
      n_missing = 0;
      n_suppressed = 0;
      n_wrong_off = 0;
      n_width_ok = 0;
      n_width_bad = 0;
      errors_shown = 0;
      for (int side = 0; side < SIDES; side++) begin
        n_pulses[side]  = 0;
        min_width[side] = 64'hFFFF_FFFF_FFFF_FFFF;
        max_width[side] = 0;
      end
    endfunction

    // Forget the pin and reference history (a reset): the next clock starts
    // fresh, and a side that is on then is not counted as a pulse or timed.
    function void reset_history();
      started = 1'b0;
      for (int ph = 0; ph < PHASES; ph++) begin
        for (int side = 0; side < SIDES; side++) begin
          pin_r[ph][side] = 1'b0;
          on_clk[ph][side] = 0;
          off_clk[ph][side] = 0;
          off_valid[ph][side] = 1'b0;
          want_r[ph][side] = 1'b0;
          want_clk[ph][side] = 0;
          want_dt[ph][side] = 0;
          run_judged[ph][side] = 1'b0;
          run_turned_on[ph][side] = 1'b0;
        end
      end
    endfunction

    function void report_error(string what);
      if (errors_shown < 10) $display("%s: clock %0d: %s", name, clk, what);
      errors_shown++;
    endfunction

    // Number of problems found so far (each also printed, the first ten).
    function longint unsigned problems();
      return n_overlap + n_gap_short + n_wrong_on + n_missing + n_wrong_off + n_width_bad;
    endfunction

    // One clock, numbered clk_now.
    function void sample (longint unsigned clk_now, mon_in_t in);
      clk = clk_now;
      n_clocks++;
      for (int ph = 0; ph < PHASES; ph++) begin
        if (in.pin[ph][SIDE_H] && in.pin[ph][SIDE_L]) begin
          n_overlap++;
          report_error($sformatf("phase %0d: high and low side active together", ph));
        end
        for (int side = 0; side < SIDES; side++) sample_side(ph, side, in);
      end
      started = 1'b1;
    endfunction

    function void sample_side(int ph, int side, mon_in_t in);
      int other = (side == SIDE_H) ? SIDE_L : SIDE_H;
      bit pin = in.pin[ph][side];
      bit want = in.want[ph][side];
      bit rose = started && pin && !pin_r[ph][side];
      bit fell = started && !pin && pin_r[ph][side];
      longint unsigned gap;
      longint unsigned width;
      longint unsigned ref_width;
      // Reference run bookkeeping: a new run starts in the clock the side's
      // reference asks for it; the dead time is the one of that edge.
      if (want && (!want_r[ph][side] || !started)) begin
        want_clk[ph][side] = clk;
        want_dt[ph][side] = in.dt[ph][side];
        // A run seen from its first clock only is timed.
        run_judged[ph][side] = started && in.judged[ph];
        run_turned_on[ph][side] = 1'b0;
      end else if (want && !in.judged[ph]) begin
        run_judged[ph][side] = 1'b0;
      end
      // Gap before a turn-on: from the other side's last turn-off.
      if (rose) begin
        if (off_valid[ph][other] && !pin_r[ph][other] && !in.pin[ph][other]) begin
          gap = clk - off_clk[ph][other];
          n_gaps++;
          if (gap < longint'(in.dt[ph][side])) begin
            n_gap_short++;
            report_error($sformatf(
                         "phase %0d %s side on %0d clock(s) after the other turned off, dead time %0d",
                         ph,
                         side_name(
                             side
                         ),
                         gap,
                         in.dt[ph][side]
                         ));
          end else if (gap - in.dt[ph][side] < min_gap_margin) begin
            min_gap_margin = gap - in.dt[ph][side];
          end
        end
        on_clk[ph][side] = clk;
        // Timing against the reference edge.
        if (run_judged[ph][side] && want && in.judged[ph]) begin
          n_timed_on++;
          run_turned_on[ph][side] = 1'b1;
          if (clk - want_clk[ph][side] == longint'(want_dt[ph][side])) begin
            n_exact_on++;
          end else begin
            n_wrong_on++;
            report_error($sformatf(
                         "phase %0d %s side on %0d clock(s) after its reference edge, dead time %0d",
                         ph,
                         side_name(
                             side
                         ),
                         clk - want_clk[ph][side],
                         want_dt[ph][side]
                         ));
          end
        end else if (!want && in.judged[ph]) begin
          n_wrong_on++;
          report_error($sformatf("phase %0d %s side on with its reference off", ph, side_name(side)
                       ));
        end
      end
      // Turned on earlier and still on while the reference is off.
      if (pin && !want && in.judged[ph] && pin_r[ph][side] && want_r[ph][side] == 1'b0) begin
        n_wrong_off++;
        report_error($sformatf("phase %0d %s side still on, its reference off", ph, side_name(side)
                     ));
      end
      if (fell) begin
        off_clk[ph][side] = clk;
        off_valid[ph][side] = 1'b1;
        width = clk - on_clk[ph][side];
        n_pulses[side]++;
        if (width < min_width[side]) min_width[side] = width;
        if (width > max_width[side]) max_width[side] = width;
      end
      // The end of a reference run: judged, it must have given a pulse that
      // ends in this clock exactly when it was longer than its dead time.
      if (started && !want && want_r[ph][side]) begin
        ref_width = clk - want_clk[ph][side];
        if (run_judged[ph][side] && in.judged[ph]) begin
          if (ref_width > longint'(want_dt[ph][side])) begin
            if (!run_turned_on[ph][side]) begin
              n_missing++;
              report_error($sformatf(
                           "phase %0d %s side: reference run of %0d clocks, dead time %0d, no pulse",
                           ph,
                           side_name(
                               side
                           ),
                           ref_width,
                           want_dt[ph][side]
                           ));
            end else if (pin) begin
              n_wrong_off++;
              report_error(
                  $sformatf(
                  "phase %0d %s side not off when its reference left its level", ph, side_name(side)
                  ));
            end else if (clk - on_clk[ph][side] == ref_width - want_dt[ph][side]) begin
              n_width_ok++;
            end else begin
              n_width_bad++;
              report_error($sformatf(
                           "phase %0d %s side: pulse of %0d clocks from a run of %0d",
                           ph,
                           side_name(
                               side
                           ),
                           clk - on_clk[ph][side],
                           ref_width
                           ));
            end
          end else begin
            n_suppressed++;
          end
        end
      end
      pin_r[ph][side]  = pin;
      want_r[ph][side] = want;
    endfunction

    static function string side_name(int side);
      return (side == SIDE_H) ? "high" : "low";
    endfunction

    function void print_figures();
      $display(
          "%s: %0d clocks; %0d overlap(s); %0d gaps, %0d short, smallest margin over the dead time %0d",
          name, n_clocks, n_overlap, n_gaps, n_gap_short,
          (n_gaps == n_gap_short) ? 0 : min_gap_margin);
      $display("%s: high pulses %0d (widths %0d..%0d), low pulses %0d (widths %0d..%0d)", name,
               n_pulses[SIDE_H], (n_pulses[SIDE_H] == 0) ? 0 : min_width[SIDE_H],
               max_width[SIDE_H], n_pulses[SIDE_L],
               (n_pulses[SIDE_L] == 0) ? 0 : min_width[SIDE_L], max_width[SIDE_L]);
      $display(
          "%s: turn-ons timed %0d, exact %0d, wrong %0d; runs suppressed %0d, pulses missing %0d, late turn-offs %0d, widths exact %0d, wrong %0d",
          name, n_timed_on, n_exact_on, n_wrong_on, n_suppressed, n_missing, n_wrong_off,
          n_width_ok, n_width_bad);
    endfunction
  endclass

endpackage
