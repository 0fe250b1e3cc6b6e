# hb_err: sticky causes, first address, bad-cycle count and clear against a
# clock-by-clock model of doc/hb_bridge.rst (Errors and interrupt).
HB_ERR_POST := grep -qE "^TEST PASSED: .* [1-9][0-9]* checks" sim.log

# name, arguments, seed
define hb_err_test
TESTS += $(1)
$(1)_TOP   := tb_hb_err
$(1)_SRCS  := tb/unit/hb_err/tb_hb_err.sv
$(1)_BUILD := hb_err
$(1)_FLIST := rtl/hb_bridge.f
$(1)_ARGS  := $(2) +verilator+error+limit+20
$(1)_SEED  := $(3)
$(1)_POST  := $(HB_ERR_POST)
endef

$(eval $(call hb_err_test,hb_err_directed,+test=directed,1))
$(eval $(call hb_err_test,hb_err_random,+test=random +ops=40000,2))
$(eval $(call hb_err_test,hb_err_sat,+test=sat,3))
