# Wishbone slave and register file: rt_wb_slave with rt_regs, the Wishbone
# master and protocol checker of tb/common, a clock-by-clock model of both.
REGS_SRCS := tb/common/rt_wb_if.sv tb/common/rt_wb_checker.sv tb/unit/regs/tb_regs.sv
# The bench prints its check count; a run without checks fails here too.
REGS_POST := grep -qE "^TEST PASSED: .* [1-9][0-9]* checks" sim.log
REGS_MIN_PARAMS := -GDATA_W=8 -GADDR_W=1 -GDEPTH=16 -GTS_W=8 -GTCNT_W=4
REGS_MAX_PARAMS := -GDATA_W=32 -GADDR_W=16 -GDEPTH=128 -GTS_W=24 -GTCNT_W=12

# name, build, parameters, arguments, seed
define regs_test
TESTS += $(1)
$(1)_TOP    := tb_regs
$(1)_SRCS   := $(REGS_SRCS)
$(1)_BUILD  := $(2)
$(1)_PARAMS := $(3)
$(1)_ARGS   := $(4)
$(1)_SEED   := $(5)
$(1)_POST   := $(REGS_POST)
endef

$(eval $(call regs_test,regs_reset_access,regs_default,,+test=reset_access,1))
$(eval $(call regs_test,regs_err_map,regs_default,,+test=err_map,2))
$(eval $(call regs_test,regs_window,regs_default,,+test=window,3))
$(eval $(call regs_test,regs_ctrl,regs_default,,+test=ctrl,4))
$(eval $(call regs_test,regs_irq,regs_default,,+test=irq,5))
$(eval $(call regs_test,regs_stats,regs_default,,+test=stats,6))
$(eval $(call regs_test,regs_config,regs_default,,+test=config,7))
$(eval $(call regs_test,regs_abort_b2b,regs_default,,+test=abort_b2b,8))
$(eval $(call regs_test,regs_guard_timing,regs_default,,+test=guard_timing,9))
$(eval $(call regs_test,regs_arm_lock,regs_default,,+test=arm_lock,19))
$(eval $(call regs_test,regs_random,regs_default,,+test=random +ops=4000,10))
$(eval $(call regs_test,regs_config_min,regs_min,$(REGS_MIN_PARAMS),+test=config,11))
$(eval $(call regs_test,regs_reset_access_min,regs_min,$(REGS_MIN_PARAMS),+test=reset_access,12))
$(eval $(call regs_test,regs_window_min,regs_min,$(REGS_MIN_PARAMS),+test=window,13))
$(eval $(call regs_test,regs_random_min,regs_min,$(REGS_MIN_PARAMS),+test=random +ops=3000,14))
$(eval $(call regs_test,regs_config_max,regs_max,$(REGS_MAX_PARAMS),+test=config,15))
$(eval $(call regs_test,regs_reset_access_max,regs_max,$(REGS_MAX_PARAMS),+test=reset_access,16))
$(eval $(call regs_test,regs_window_max,regs_max,$(REGS_MAX_PARAMS),+test=window,17))
$(eval $(call regs_test,regs_random_max,regs_max,$(REGS_MAX_PARAMS),+test=random +ops=3000,18))

# The sequence-trigger and post-count registers, STATUS.SEQ_ARMED, ID and the
# map around them, at the three parameter sets.
$(eval $(call regs_test,regs_new_regs,regs_default,,+test=new_regs,20))
$(eval $(call regs_test,regs_new_regs_min,regs_min,$(REGS_MIN_PARAMS),+test=new_regs,21))
$(eval $(call regs_test,regs_new_regs_max,regs_max,$(REGS_MAX_PARAMS),+test=new_regs,22))

# The statistics counters through their bits 9 to 17: 2^17 + 1000 records
# back to back, then ARM.
$(eval $(call regs_test,regs_stats_long,regs_default,,+test=stats_long,23))
