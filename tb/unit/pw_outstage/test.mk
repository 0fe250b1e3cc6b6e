# pw_outstage: the main enable, refusal, polarity, output flops and o_edge of
# the specification (Output stage) clock by clock.
TESTS += pw_outstage_random
pw_outstage_random_TOP   := tb_pw_outstage
pw_outstage_random_SRCS  := tb/unit/pw_outstage/tb_pw_outstage.sv
pw_outstage_random_FLIST := rtl/pw_pwm.f
pw_outstage_random_ARGS  := +clocks=300000 +verilator+error+limit+20
pw_outstage_random_SEED  := 1
pw_outstage_random_POST  := grep -qE "^TEST PASSED: .* [1-9][0-9]* checks" sim.log
