# rt_stamper unit tests: deltas, same-clock order and TS_WRAP markers against
# an absolute-time model, at TS_W 8 (many wraps) and 16 (a few).
TESTS += stamper_ts8 stamper_ts16

stamper_ts8_TOP    := tb_stamper
stamper_ts8_SRCS   := tb/unit/stamper/tb_stamper.sv
stamper_ts8_PARAMS := -GTS_W=8
stamper_ts8_ARGS   := +arms=300 +verilator+error+limit+50
stamper_ts8_SEED   := 11
stamper_ts8_POST   := grep -qE "^TEST PASSED: .* [1-9][0-9]* checks" sim.log

stamper_ts16_TOP    := tb_stamper
stamper_ts16_SRCS   := tb/unit/stamper/tb_stamper.sv
stamper_ts16_PARAMS := -GTS_W=16
stamper_ts16_ARGS   := +arms=30 +long_gaps=3 +verilator+error+limit+50
stamper_ts16_SEED   := 12
stamper_ts16_POST   := grep -qE "^TEST PASSED: .* [1-9][0-9]* checks" sim.log
