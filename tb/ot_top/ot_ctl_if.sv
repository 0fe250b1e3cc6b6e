// The synchronous inputs of ot_trip for the benches: i_blank and i_cycle as
// one-clock pulses and i_ext as a level, each planned by clock (clock n
// begins at edge n) and driven one time unit after the edge, as a flop of the
// PWM would.
interface ot_ctl_if #(
    parameter int unsigned BLANK_N = 3
) (
    input logic clk
);
  /* verilator lint_off BLKSEQ */
  logic            [BLANK_N-1:0] blank;
  logic                          cycle;
  logic                          ext;
  // Rising edges since time zero (as ot_cmp_if counts them).
  longint unsigned               edge_count;
  // Pulses by clock; i_ext from a clock on.
  logic            [BLANK_N-1:0] blank_plan [longint unsigned];
  bit                            cycle_plan [longint unsigned];
  logic                          ext_plan   [longint unsigned];

  initial begin
    blank = '0;
    cycle = 1'b0;
    ext = 1'b0;
    edge_count = 0;
  end

  initial begin
    forever begin
      @(posedge clk);
      edge_count = edge_count + 1;
      #1;
      blank = '0;
      cycle = 1'b0;
      if (blank_plan.exists(edge_count)) begin
        blank = blank_plan[edge_count];
        blank_plan.delete(edge_count);
      end
      if (cycle_plan.exists(edge_count)) begin
        cycle = 1'b1;
        cycle_plan.delete(edge_count);
      end
      if (ext_plan.exists(edge_count)) begin
        ext = ext_plan[edge_count];
        ext_plan.delete(edge_count);
      end
    end
  end

  // A plan for clock c is made in clock c - 1 or earlier, or in the time
  // step of edge c (see ot_cmp_if).
  function automatic void check_future(input longint unsigned clock);
    if (clock < edge_count + 1)
      $fatal(1, "ot_ctl_if: an input for clock %0d planned in clock %0d", clock, edge_count);
  endfunction

  // i_blank pulses (a bit per input) in clock clock; pulses planned for the
  // same clock add up.
  function automatic void blank_at(input longint unsigned clock, input logic [BLANK_N-1:0] mask);
    check_future(clock);
    if (blank_plan.exists(clock)) blank_plan[clock] |= mask;
    else blank_plan[clock] = mask;
  endfunction

  function automatic void cycle_at(input longint unsigned clock);
    check_future(clock);
    cycle_plan[clock] = 1'b1;
  endfunction

  function automatic void ext_at(input longint unsigned clock, input logic level);
    check_future(clock);
    ext_plan[clock] = level;
  endfunction

  function automatic void idle();
    blank_plan.delete();
    cycle_plan.delete();
    ext_plan.delete();
    ext_plan[edge_count+1] = 1'b0;
  endfunction

  function automatic bit plan_empty();
    return blank_plan.num() == 0 && cycle_plan.num() == 0 && ext_plan.num() == 0;
  endfunction

endinterface
