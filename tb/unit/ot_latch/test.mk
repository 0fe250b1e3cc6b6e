# ot_latch: trip flags, clear and its refusal, sticky causes, first cause,
# trip count and o_irq against the trip model of ot_top_pkg (ot_trip
# specification, Trip), at N_CH 4, 1 and 8.
OT_LATCH_POST := grep -qE "^TEST PASSED: .* [1-9][0-9]* checks" sim.log

# name, N_CH, seed
define ot_latch_test
TESTS += $(1)
$(1)_TOP    := tb_ot_latch
$(1)_SRCS   := tb/ot_top/ot_top_pkg.sv tb/unit/ot_latch/tb_ot_latch.sv
$(1)_BUILD  := ot_latch_n$(2)
$(1)_PARAMS := -GN_CH=$(2)
$(1)_FLIST  := rtl/ot_trip.f
$(1)_ARGS   := +verilator+error+limit+20
$(1)_SEED   := $(3)
$(1)_POST   := $(OT_LATCH_POST)
endef

$(eval $(call ot_latch_test,ot_latch_n4,4,1))
$(eval $(call ot_latch_test,ot_latch_n1,1,2))
$(eval $(call ot_latch_test,ot_latch_n8,8,3))
