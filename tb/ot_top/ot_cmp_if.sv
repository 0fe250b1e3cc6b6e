// Comparator pins of ot_trip for the benches: each pin follows a plan of
// levels by pin clock (clock n begins at edge n; its value is sampled at edge
// n + 1), changing at a random time inside the clock, never on an edge, so a
// pulse lasts a whole number of clocks; a glitch inside a clock is seen by no
// edge.
interface ot_cmp_if #(
    parameter int unsigned N_CH = 4,
    parameter int unsigned HALF = 10
) (
    input logic clk
);
  /* verilator lint_off BLKSEQ */
  localparam int unsigned PERIOD = 2 * HALF;

  logic [N_CH-1:0] pins;
  // Rising edges since time zero: during clock k (from one time unit after
  // edge k) this reads k.
  longint unsigned edge_count;
  // Pin level that the channel counts as active (from its polarity setting).
  logic [N_CH-1:0] active_level;
  // Level planned for the pin in each clock, from that clock on.
  logic level_plan[N_CH][longint unsigned];
  // Planned glitches: a short pulse to the other level and back inside the
  // clock.
  bit glitch_plan[N_CH][longint unsigned];
  // Glitches driven so far (the benches check that none trips).
  int unsigned glitch_count;

  initial begin
    pins = '0;
    active_level = '1;
    edge_count = 0;
    glitch_count = 0;
  end

  // Change times are drawn per channel and clock; the order of the channels
  // follows them.
  initial begin
    int unsigned offset[N_CH];
    bit done[N_CH];
    int unsigned now_offset;
    forever begin
      @(posedge clk);
      edge_count = edge_count + 1;
      for (int ch = 0; ch < N_CH; ch++) begin
        // Glitches need three time units before the next edge.
        offset[ch] = 1 + ($urandom % (PERIOD - 4));
        done[ch]   = 1'b0;
      end
      now_offset = 0;
      for (int n = 0; n < N_CH; n++) begin
        int next_ch;
        next_ch = -1;
        for (int ch = 0; ch < N_CH; ch++)
        if (!done[ch] && (next_ch < 0 || offset[ch] < offset[next_ch])) next_ch = ch;
        done[next_ch] = 1'b1;
        if (offset[next_ch] > now_offset) begin
          #(offset[next_ch] - now_offset);
          now_offset = offset[next_ch];
        end
        apply(next_ch, edge_count);
      end
    end
  end

  task automatic apply(input int ch, input longint unsigned clock);
    if (level_plan[ch].exists(clock)) begin
      pins[ch] = level_plan[ch][clock];
      level_plan[ch].delete(clock);
    end
    if (glitch_plan[ch].exists(clock)) begin
      glitch_plan[ch].delete(clock);
      glitch_count++;
      fork
        begin
          pins[ch] = !pins[ch];
          #1;
          pins[ch] = !pins[ch];
        end
      join_none
    end
  endtask

  // A plan for clock c is made in clock c - 1 or earlier, or in the time
  // step of edge c itself (a process woken by the edge may read edge_count
  // before or after the count; either way the driver has not yet changed the
  // pin in clock c).
  function automatic void check_future(input longint unsigned clock);
    if (clock < edge_count + 1)
      $fatal(1, "ot_cmp_if: a pin change for clock %0d planned in clock %0d", clock, edge_count);
  endfunction

  // The pin is at level from clock on.
  function automatic void set_at(input int ch, input longint unsigned clock, input logic level);
    check_future(clock);
    level_plan[ch][clock] = level;
  endfunction

  // A pulse at the active level in pin clocks first .. first + n_clocks - 1;
  // with n_clocks 0 a glitch inside clock first.
  function automatic void pulse(input int ch, input longint unsigned first,
                                input int unsigned n_clocks);
    check_future(first);
    if (n_clocks == 0) begin
      glitch_plan[ch][first] = 1'b1;
    end else begin
      level_plan[ch][first] = active_level[ch];
      level_plan[ch][first+n_clocks] = !active_level[ch];
    end
  endfunction

  // A glitch to the level opposite to the pin's and back inside a clock.
  function automatic void glitch(input int ch, input longint unsigned clock);
    check_future(clock);
    glitch_plan[ch][clock] = 1'b1;
  endfunction

  // All plans dropped, every pin inactive from the next clock on.
  function automatic void idle();
    for (int ch = 0; ch < N_CH; ch++) begin
      level_plan[ch].delete();
      glitch_plan[ch].delete();
      level_plan[ch][edge_count+1] = !active_level[ch];
    end
  endfunction

  // Nothing left to drive on any channel.
  function automatic bit plan_empty();
    for (int ch = 0; ch < N_CH; ch++)
    if (level_plan[ch].num() != 0 || glitch_plan[ch].num() != 0) return 1'b0;
    return 1'b1;
  endfunction

endinterface
