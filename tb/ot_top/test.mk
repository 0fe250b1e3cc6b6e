# Top-level bench of ot_trip: the targets on every channel at F = 0, 1, 2 and
# 255, directed cases, random rounds with resets in operation and the reset
# case, each against the reference model of ot_top_pkg, at the default,
# narrowest and widest parameter sets (a build each).
OT_TOP_SRCS := tb/common/rt_wb_if.sv tb/common/rt_wb_checker.sv tb/ot_top/ot_top_pkg.sv \
               tb/ot_top/ot_cmp_if.sv tb/ot_top/ot_ctl_if.sv tb/ot_top/tb_ot_top.sv
# The test plan's cover points, bound into every ot_trip of the benches.
OT_TOP_SRCS += tb/ot_top/ot_top_cover.sv
COV_COVER_SRCS += tb/ot_top/ot_top_cover.sv
COV_INST_ot_top_cover := u_ot_cover
OT_TOP_ARGS := +verilator+error+limit+40
# The bench prints its check count; a run without checks fails here too.
OT_TOP_POST := grep -qE "^TEST PASSED: .* [1-9][0-9]* checks" sim.log

# Build name, parameters.
OT_B_def :=
OT_B_min := -GN_CH=1 -GBLANK_N=1
OT_B_max := -GN_CH=8 -GBLANK_N=8

# ot_top_test NAME BUILD TEST SEED [extra plusargs]
define ot_top_test
TESTS += $(1)
$(1)_TOP    := tb_ot_top
$(1)_SRCS   := $(OT_TOP_SRCS)
$(1)_PARAMS := $(OT_B_$(2))
$(1)_BUILD  := ot_top_$(2)
$(1)_ARGS   := +test=$(3) $(OT_TOP_ARGS) $(5)
$(1)_SEED   := $(4)
$(1)_FLIST  := rtl/ot_trip.f
$(1)_POST   := $(OT_TOP_POST)
endef

$(foreach b,def min max,\
  $(eval $(call ot_top_test,ot_top_target_$(b),$(b),target,1))\
  $(eval $(call ot_top_test,ot_top_directed_$(b),$(b),directed,2))\
  $(eval $(call ot_top_test,ot_top_reset_$(b),$(b),reset,3)))
$(eval $(call ot_top_test,ot_top_random_def_s1,def,random,101,+rounds=60))
$(eval $(call ot_top_test,ot_top_random_def_s2,def,random,102,+rounds=60))
$(eval $(call ot_top_test,ot_top_random_min,min,random,103,+rounds=60))
$(eval $(call ot_top_test,ot_top_random_max,max,random,104,+rounds=60))
# The block's mutant table (make mutants).
MUT_TABLES += tests/cases/ot_mutants.tsv
