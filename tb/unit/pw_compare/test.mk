# pw_compare: reference, force and registered demand of the specification
# (Compare and reference) clock by clock, at CNT_W 16 and 8.
define pw_cmp_unit_test
TESTS += $(1)
$(1)_TOP    := tb_pw_compare
$(1)_SRCS   := tb/unit/pw_compare/tb_pw_compare.sv
$(1)_BUILD  := $(1)
$(1)_PARAMS := $(2)
$(1)_FLIST  := rtl/pw_pwm.f
$(1)_ARGS   := +clocks=100000 +verilator+error+limit+20
$(1)_SEED   := $(3)
$(1)_POST   := grep -qE "^TEST PASSED: .* [1-9][0-9]* checks" sim.log
endef
$(eval $(call pw_cmp_unit_test,pw_compare_c16,-GCNT_W=16,1))
$(eval $(call pw_cmp_unit_test,pw_compare_c8,-GCNT_W=8,2))
