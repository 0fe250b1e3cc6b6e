# hb_wb_master: access FSM, answers and the no-answer timeout against a
# clock-by-clock model of doc/hb_bridge.rst (Wishbone master).
HB_WBM_POST := grep -qE "^TEST PASSED: .* [1-9][0-9]* checks" sim.log

# name, arguments, seed
define hb_wbm_test
TESTS += $(1)
$(1)_TOP   := tb_hb_wb_master
$(1)_SRCS  := tb/unit/hb_wb_master/tb_hb_wb_master.sv
$(1)_BUILD := hb_wb_master
$(1)_FLIST := rtl/hb_bridge.f
$(1)_ARGS  := $(2) +verilator+error+limit+20
$(1)_SEED  := $(3)
$(1)_POST  := $(HB_WBM_POST)
endef

$(eval $(call hb_wbm_test,hb_wb_master_random,+test=random +ops=30000,1))
$(eval $(call hb_wbm_test,hb_wb_master_random_wide,+test=random_wide +ops=60000,2))
$(eval $(call hb_wbm_test,hb_wb_master_timeouts,+test=timeouts,3))
