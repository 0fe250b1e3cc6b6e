# pw_timebase: counter, prescaler, loads, repetition counter and update event
# of the specification (Time base) clock by clock, at CNT_W 16 and 8.
define pw_tb_unit_test
TESTS += $(1)
$(1)_TOP    := tb_pw_timebase
$(1)_SRCS   := tb/unit/pw_timebase/tb_pw_timebase.sv
$(1)_BUILD  := $(1)
$(1)_PARAMS := $(2)
$(1)_FLIST  := rtl/pw_pwm.f
$(1)_ARGS   := +clocks=400000 +verilator+error+limit+20
$(1)_SEED   := $(3)
$(1)_POST   := grep -qE "^TEST PASSED: .* [1-9][0-9]* checks" sim.log
endef
$(eval $(call pw_tb_unit_test,pw_timebase_c16,-GCNT_W=16,1))
$(eval $(call pw_tb_unit_test,pw_timebase_c8,-GCNT_W=8,2))
