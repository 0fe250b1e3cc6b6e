# as_seq: triggers, select, prescale, software start, accept and overrun, the
# delay count, frame issue, result tagging and the sequence end, clock by
# clock against a model of the specification, with a master stub of random
# timing and resets in operation; at SEQ_N 8, 1 and 16.
AS_SEQ_POST := grep -qE "^TEST PASSED: .* [1-9][0-9]* checks" sim.log

# name, build, parameters, arguments, seed
define as_seq_test
TESTS += $(1)
$(1)_TOP    := tb_as_seq
$(1)_SRCS   := tb/unit/as_seq/tb_as_seq.sv
$(1)_BUILD  := $(2)
$(1)_PARAMS := $(3)
$(1)_FLIST  := rtl/as_adc_seq.f
$(1)_ARGS   := $(4) +verilator+error+limit+20
$(1)_SEED   := $(5)
$(1)_POST   := $(AS_SEQ_POST)
endef

$(eval $(call as_seq_test,as_seq_random,as_seq_s8,-GSEQ_N=8,+test=random +rounds=60,1))
$(eval $(call as_seq_test,as_seq_random_s1,as_seq_s1,-GSEQ_N=1,+test=random +rounds=60,2))
$(eval $(call as_seq_test,as_seq_random_s16,as_seq_s16,-GSEQ_N=16,+test=random +rounds=40,3))
