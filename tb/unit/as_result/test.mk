# as_result: bit selection of every SHIFT and WIDTH over frames of 8 to 32
# bits, the result path, the window compare with the window of clock F+1, the
# limit flags with their clears and o_limit, the double buffer at sequence
# ends, resets in operation and random traffic, clock by clock against a model
# of the as_adc_seq specification (Results and limits, Latencies); at SEQ_N 8,
# 1 and 16.
AS_RESULT_POST := grep -qE "^TEST PASSED: .* [1-9][0-9]* checks" sim.log

# name, build, parameters, arguments, seed
define as_result_test
TESTS += $(1)
$(1)_TOP    := tb_as_result
$(1)_SRCS   := tb/unit/as_result/tb_as_result.sv
$(1)_BUILD  := $(2)
$(1)_PARAMS := $(3)
$(1)_FLIST  := rtl/as_adc_seq.f
$(1)_ARGS   := $(4) +verilator+error+limit+20
$(1)_SEED   := $(5)
$(1)_POST   := $(AS_RESULT_POST)
endef

$(eval $(call as_result_test,as_result_all,as_result_s8,-GSEQ_N=8,+test=all +rounds=400,1))
$(eval $(call as_result_test,as_result_all_s1,as_result_s1,-GSEQ_N=1,+test=all +rounds=600,2))
$(eval $(call as_result_test,as_result_all_s16,as_result_s16,-GSEQ_N=16,+test=all +rounds=300,3))
$(eval $(call as_result_test,as_result_random,as_result_s8,-GSEQ_N=8,+test=random +rounds=5000,4))
