// The pw_pwm benches' drivers of i_kill and i_sync_in: kill levels of any
// length and sync pulses, each starting at the next rising edge (driven just
// after it), and a random kill source that raises i_kill at random clocks.
interface pw_ctl_if (
    input logic clk
);
  logic        kill;
  logic        sync_in;
  // Random kills: on when set, a kill of 1 to kill_len_max clocks after a
  // gap of kill_gap_min to kill_gap_max clocks.
  bit          random_kill;
  int unsigned kill_len_max;
  int unsigned kill_gap_min;
  int unsigned kill_gap_max;
  int unsigned n_kills;

  initial begin
    kill = 1'b0;
    sync_in = 1'b0;
    random_kill = 1'b0;
    kill_len_max = 4;
    kill_gap_min = 200;
    kill_gap_max = 5000;
    n_kills = 0;
  end

  // i_kill high for len clocks (a level from the trip latch). Plain drives
  // one time unit after the edge: a one-clock level is exactly one clock.
  task automatic kill_level(input int unsigned len);
    @(posedge clk);
    #1 kill = 1'b1;
    n_kills++;
    repeat (len) @(posedge clk);
    #1 kill = 1'b0;
  endtask

  task automatic sync_pulse();
    @(posedge clk);
    #1 sync_in = 1'b1;
    @(posedge clk);
    #1 sync_in = 1'b0;
  endtask

  // The random kill source; runs while random_kill is set.
  initial begin
    forever begin
      @(posedge clk);
      if (random_kill) begin
        repeat ($urandom_range(kill_gap_max, kill_gap_min)) @(posedge clk);
        if (random_kill) kill_level($urandom_range(kill_len_max, 1));
      end
    end
  end

endinterface
