# ot_regs: register map, byte lanes, ERR rules, configuration outputs and
# command pulses against a register model typed from the ot_trip
# specification (Register map, Unit ports), at the default, narrowest and
# widest sets.
OT_REGS_SRCS := tb/common/rt_wb_if.sv tb/common/rt_wb_checker.sv tb/ot_top/ot_top_pkg.sv \
                tb/unit/ot_regs/tb_ot_regs.sv
OT_REGS_POST := grep -qE "^TEST PASSED: .* [1-9][0-9]* checks" sim.log

# name, N_CH, BLANK_N, seed
define ot_regs_test
TESTS += $(1)
$(1)_TOP    := tb_ot_regs
$(1)_SRCS   := $(OT_REGS_SRCS)
$(1)_BUILD  := ot_regs_n$(2)_b$(3)
$(1)_PARAMS := -GN_CH=$(2) -GBLANK_N=$(3)
$(1)_FLIST  := rtl/ot_trip.f
$(1)_ARGS   := +verilator+error+limit+20
$(1)_SEED   := $(4)
$(1)_POST   := $(OT_REGS_POST)
endef

$(eval $(call ot_regs_test,ot_regs_n4_b3,4,3,1))
$(eval $(call ot_regs_test,ot_regs_n1_b1,1,1,2))
$(eval $(call ot_regs_test,ot_regs_n8_b8,8,8,3))
