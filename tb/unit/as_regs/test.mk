# as_regs behind cm_wb_regif: every register's reset value, RW fields by byte
# lane, read-only registers and fields, every unmapped offset, the value
# checks after the lane merge, the lock (busy and accept clocks), the sticky
# flags and their W1C rules, SEQ_COUNT wrapping, OVR_COUNT saturating, the
# command pulses, the interrupt, random traffic with resets in operation;
# every output and answer compared in every clock against a register model
# typed from the as_adc_seq specification (Registers, Interrupt, Latencies).
# At the default set (SEQ_N 8, CS_N 4), the narrowest (1, 1), the widest
# (16, 4) and SEQ_N 5, CS_N 3 (value checks below a power of two).
AS_REGS_SRCS := tb/common/rt_wb_if.sv tb/common/rt_wb_checker.sv tb/unit/as_regs/tb_as_regs.sv
AS_REGS_POST := grep -qE "^TEST PASSED: .* [1-9][0-9]* checks" sim.log

# name, SEQ_N, CS_N, arguments, seed
define as_regs_test
TESTS += $(1)
$(1)_TOP    := tb_as_regs
$(1)_SRCS   := $(AS_REGS_SRCS)
$(1)_BUILD  := as_regs_s$(2)_c$(3)
$(1)_PARAMS := -GSEQ_N=$(2) -GCS_N=$(3)
$(1)_FLIST  := rtl/as_adc_seq.f
$(1)_ARGS   := $(4) +verilator+error+limit+20
$(1)_SEED   := $(5)
$(1)_POST   := $(AS_REGS_POST)
endef

$(eval $(call as_regs_test,as_regs_all,8,4,+test=all +ops=20000,1))
$(eval $(call as_regs_test,as_regs_all_s1_c1,1,1,+test=all +ops=20000,2))
$(eval $(call as_regs_test,as_regs_all_s16_c4,16,4,+test=all +ops=20000,3))
$(eval $(call as_regs_test,as_regs_all_s5_c3,5,3,+test=all +ops=20000,4))
$(eval $(call as_regs_test,as_regs_random,8,4,+test=random +ops=60000,5))
