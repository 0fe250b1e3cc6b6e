# Top-level bench of as_adc_seq: SPI ADC slave models, the SPI timing
# monitor, the trigger driver and the clock-by-clock reference model of
# as_top_pkg; directed cases, the three targets and random rounds on fixed
# seeds, at the default (SEQ_N 8, CS_N 4), narrowest (1, 1), widest (16, 4)
# and a middle set (3, 2).
AS_TOP_SRCS := tb/common/rt_wb_if.sv tb/common/rt_wb_checker.sv tb/as_top/as_top_pkg.sv \
               tb/as_top/as_adc_model.sv tb/as_top/as_spi_mon.sv tb/as_top/as_trig_drv.sv \
               tb/as_top/tb_as_top.sv
# The test plan's cover points, bound into every as_adc_seq of the bench.
AS_TOP_SRCS += tb/as_top/as_top_cover.sv
COV_COVER_SRCS += tb/as_top/as_top_cover.sv
COV_INST_as_top_cover := u_as_cover
AS_TOP_ARGS := +verilator+error+limit+40
# The bench prints its check count; a run without checks fails here too.
AS_TOP_POST := grep -qE "^TEST PASSED: .* [1-9][0-9]* checks" sim.log

# Build name, parameters. The default set (SEQ_N 8, CS_N 4) is the bench's
# own parameter defaults, with no -G, as a test on the netlist (make gls) must be.
AS_B_d  :=
AS_B_n  := -GSEQ_N=1 -GCS_N=1
AS_B_w  := -GSEQ_N=16 -GCS_N=4
AS_B_m  := -GSEQ_N=3 -GCS_N=2

# as_top_test NAME BUILD TEST SEED [extra plusargs]
define as_top_test
TESTS += $(1)
$(1)_TOP    := tb_as_top
$(1)_SRCS   := $(AS_TOP_SRCS)
$(1)_PARAMS := $(AS_B_$(2))
$(1)_BUILD  := as_top_$(2)
$(1)_ARGS   := +test=$(3) $(AS_TOP_ARGS) $(5)
$(1)_SEED   := $(4)
$(1)_FLIST  := rtl/as_adc_seq.f
$(1)_POST   := $(AS_TOP_POST)
endef

# Directed cases at every set.
$(eval $(call as_top_test,as_top_directed,d,directed,1))
$(eval $(call as_top_test,as_top_directed_n,n,directed,2))
$(eval $(call as_top_test,as_top_directed_w,w,directed,3))
$(eval $(call as_top_test,as_top_directed_m,m,directed,4))

# The targets: lock from each source, SPI timing and results, overrun.
$(eval $(call as_top_test,as_top_lock_zero,d,lock_zero,11))
$(eval $(call as_top_test,as_top_lock_peak,d,lock_peak,12))
$(eval $(call as_top_test,as_top_lock_start,d,lock_start,13))
$(eval $(call as_top_test,as_top_spi,d,spi,14))
$(eval $(call as_top_test,as_top_spi_n,n,spi,15))
$(eval $(call as_top_test,as_top_overrun,d,overrun,16))
$(eval $(call as_top_test,as_top_overrun_w,w,overrun,17))
# OVR_COUNT saturating at 65535.
$(eval $(call as_top_test,as_top_ovr_sat,d,ovr_sat,18))

# Random rounds with reset in operation, one seed per set.
$(eval $(call as_top_test,as_top_random_d,d,random,101,+rounds=40))
$(eval $(call as_top_test,as_top_random_n,n,random,102,+rounds=40))
$(eval $(call as_top_test,as_top_random_w,w,random,103,+rounds=30))
$(eval $(call as_top_test,as_top_random_m,m,random,104,+rounds=40))

# The block's mutant table (make mutants).
MUT_TABLES += tests/cases/as_mutants.tsv
