// Trigger driver for the as_adc_seq benches: the PWM's one-clock pulses at
// counter zero and at the peak of a centre-aligned period, random pulses, or
// single pulses on call; every pulse is logged with its clock.
module as_trig_drv (
    input  logic            i_clk,
    input  longint unsigned i_now,
    output logic            o_trig_zero,
    output logic            o_trig_peak
);
  typedef enum int {
    TRIG_OFF,
    TRIG_PWM,
    TRIG_RANDOM
  } trig_mode_e;

  typedef struct {
    longint unsigned clk;
    bit              peak;
  } pulse_t;

  trig_mode_e      mode;
  // PWM mode: clocks per period (zero at count 0, peak at half of it).
  int unsigned     period;
  bit              zero_en;
  bit              peak_en;
  // Random mode: a pulse of each enabled source in one clock of `spacing` on
  // average, never two clocks in a row of the same source.
  int unsigned     spacing;
  int unsigned     count;
  pulse_t          pulse_q     [$];
  longint unsigned zero_pulses;
  longint unsigned peak_pulses;
  // Single pulses asked for by the bench, for the next clock.
  bit              force_zero;
  bit              force_peak;

  initial begin
    mode = TRIG_OFF;
    period = 200;
    zero_en = 1'b1;
    peak_en = 1'b0;
    spacing = 50;
    count = 0;
    zero_pulses = 0;
    peak_pulses = 0;
    force_zero = 1'b0;
    force_peak = 1'b0;
    o_trig_zero = 1'b0;
    o_trig_peak = 1'b0;
  end

  // Pulses change just after the rising edge, like the PWM's flops; the
  // pulse's clock is the one in which it is high (the clock that the
  // sequencer's next edge samples).
  always @(posedge i_clk) begin
    bit zero;
    bit peak;
    // Block variables of an always are static: assigned, not initialized.
    zero = 1'b0;
    peak = 1'b0;
    case (mode)
      TRIG_PWM: begin
        zero  = zero_en && (count == 0);
        peak  = peak_en && (count == period / 2);
        count = (count + 1 >= period) ? 0 : count + 1;
      end
      TRIG_RANDOM: begin
        zero = zero_en && !o_trig_zero && ($urandom_range(spacing - 1) == 0);
        peak = peak_en && !o_trig_peak && ($urandom_range(spacing - 1) == 0);
      end
      default: ;
    endcase
    zero = zero || force_zero;
    peak = peak || force_peak;
    force_zero = 1'b0;
    force_peak = 1'b0;
    o_trig_zero <= zero;
    o_trig_peak <= peak;
    // i_now still reads the clock that this edge ends.
    if (zero) begin
      pulse_q.push_back('{i_now + 1, 1'b0});
      zero_pulses++;
    end
    if (peak) begin
      pulse_q.push_back('{i_now + 1, 1'b1});
      peak_pulses++;
    end
  end

  // Start the PWM mode with its counter at zero in the next clock.
  function automatic void start_pwm(input int unsigned clocks, input bit zero_on,
                                    input bit peak_on);
    period = clocks;
    zero_en = zero_on;
    peak_en = peak_on;
    count = 0;
    mode = TRIG_PWM;
  endfunction

  function automatic void stop();
    mode = TRIG_OFF;
  endfunction

endmodule
