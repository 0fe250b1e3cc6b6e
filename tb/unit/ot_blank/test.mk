# ot_blank: the blanking windows against the window model of ot_top_pkg
# (ot_trip specification, Leading-edge blanking), at BLANK_N 3, 1 and 8.
OT_BLANK_POST := grep -qE "^TEST PASSED: .* [1-9][0-9]* checks" sim.log

# name, BLANK_N, seed
define ot_blank_test
TESTS += $(1)
$(1)_TOP    := tb_ot_blank
$(1)_SRCS   := tb/ot_top/ot_top_pkg.sv tb/unit/ot_blank/tb_ot_blank.sv
$(1)_BUILD  := ot_blank_b$(2)
$(1)_PARAMS := -GBLANK_N=$(2)
$(1)_FLIST  := rtl/ot_trip.f
$(1)_ARGS   := +verilator+error+limit+20
$(1)_SEED   := $(3)
$(1)_POST   := $(OT_BLANK_POST)
endef

$(eval $(call ot_blank_test,ot_blank_b3,3,1))
$(eval $(call ot_blank_test,ot_blank_b1,1,2))
$(eval $(call ot_blank_test,ot_blank_b8,8,3))
