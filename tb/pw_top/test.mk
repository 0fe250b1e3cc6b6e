# Top-level bench of pw_pwm: the reference model of pw_top_pkg clock by clock,
# the gate-signal monitor, and the targets, at the default (CNT_W 16, DT_W 10),
# narrowest (CNT_W 8, DT_W 10) and widest (CNT_W 16, DT_W 16) sets.
PW_TOP_SRCS := tb/common/rt_wb_if.sv tb/common/rt_wb_checker.sv tb/pw_top/pw_ctl_if.sv \
               tb/pw_top/pw_mon_pkg.sv tb/pw_top/pw_top_pkg.sv tb/pw_top/tb_pw_top.sv
# The test plan's cover points, bound into every pw_pwm of the bench.
PW_TOP_SRCS += tb/pw_top/pw_top_cover.sv
COV_COVER_SRCS += tb/pw_top/pw_top_cover.sv
COV_INST_pw_top_cover := u_pw_cover
PW_TOP_ARGS := +verilator+error+limit+40
# The bench prints its check count; a run without checks fails here too.
PW_TOP_POST := grep -qE "^TEST PASSED: .* [1-9][0-9]* checks" sim.log

# Build name, parameters. The default set (CNT_W 16, DT_W 10) is the bench's
# own parameter defaults, with no -G, as a test on the netlist (make gls) must be.
PW_B_def :=
PW_B_min := -GCNT_W=8 -GDT_W=10
PW_B_max := -GCNT_W=16 -GDT_W=16

# pw_top_test NAME BUILD TEST SEED [extra plusargs]
define pw_top_test
TESTS += $(1)
$(1)_TOP    := tb_pw_top
$(1)_SRCS   := $(PW_TOP_SRCS)
$(1)_PARAMS := $(PW_B_$(2))
$(1)_BUILD  := pw_top_$(2)
$(1)_ARGS   := +test=$(3) $(PW_TOP_ARGS) $(5)
$(1)_SEED   := $(4)
$(1)_FLIST  := rtl/pw_pwm.f
$(1)_POST   := $(PW_TOP_POST)
endef

# Every test at every set: the directed cases (the specification's timing
# diagrams, kill and enable, registers, loads, forces and updates), the
# steady sweep of periods, prescalers, compares and dead times, 1,000-period
# drift runs in both modes, and random rounds with writes at random clocks.
$(foreach b,def min max,\
  $(eval $(call pw_top_test,pw_top_directed_$(b),$(b),directed,1)) \
  $(eval $(call pw_top_test,pw_top_sweep_$(b),$(b),sweep,2)) \
  $(eval $(call pw_top_test,pw_top_drift_$(b),$(b),drift,3)))
$(eval $(call pw_top_test,pw_top_random_def_s1,def,random,101,+rounds=40))
$(eval $(call pw_top_test,pw_top_random_def_s2,def,random,102,+rounds=40))
$(eval $(call pw_top_test,pw_top_random_min,min,random,103,+rounds=40))
$(eval $(call pw_top_test,pw_top_random_max,max,random,104,+rounds=40))
# The block's mutant table (make mutants).
MUT_TABLES += tests/cases/pw_mutants.tsv
