# pw_deadtime: the dead-time rule of the specification (Dead-time generator)
# clock by clock, with the gate-signal monitor, at DT_W 10 and 16.
PW_DT_POST := grep -qE "^TEST PASSED: .* [1-9][0-9]* checks" sim.log

# name, build, parameters, seed
define pw_dt_test
TESTS += $(1)
$(1)_TOP    := tb_pw_deadtime
$(1)_SRCS   := tb/pw_top/pw_mon_pkg.sv tb/unit/pw_deadtime/tb_pw_deadtime.sv
$(1)_BUILD  := $(2)
$(1)_PARAMS := $(3)
$(1)_FLIST  := rtl/pw_pwm.f
$(1)_ARGS   := +clocks=300000 +verilator+error+limit+20
$(1)_SEED   := $(4)
$(1)_POST   := $(PW_DT_POST)
endef

$(eval $(call pw_dt_test,pw_deadtime_dt10,pw_deadtime_dt10,-GDT_W=10,1))
$(eval $(call pw_dt_test,pw_deadtime_dt16,pw_deadtime_dt16,-GDT_W=16,2))
