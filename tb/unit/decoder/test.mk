# Cycle decoder and timing checker: tb_decoder against its reference model,
# directed cases on the default build, random streams on fixed seeds, and
# the directed suite at DATA_W 8 and 32 and at TCNT_W 4 and 12.
DECODER_SRCS := tb/unit/decoder/tb_decoder_pkg.sv tb/unit/decoder/tb_decoder_stim_pkg.sv \
                tb/unit/decoder/tb_decoder.sv

# Parameters of each build.
DECODER_B_decoder_d16_t8 := -GDATA_W=16 -GADDR_W=4 -GTCNT_W=8
DECODER_B_decoder_d16_t4 := -GDATA_W=16 -GADDR_W=4 -GTCNT_W=4
DECODER_B_decoder_d16_t12 := -GDATA_W=16 -GADDR_W=4 -GTCNT_W=12
DECODER_B_decoder_d8_t8 := -GDATA_W=8 -GADDR_W=1 -GTCNT_W=8
DECODER_B_decoder_d32_t8 := -GDATA_W=32 -GADDR_W=16 -GTCNT_W=8

# decoder_test NAME BUILD SEED PLUSARGS
define decoder_test
TESTS += $(1)
$(1)_TOP    := tb_decoder
$(1)_SRCS   := $(DECODER_SRCS)
$(1)_PARAMS := $(DECODER_B_$(2))
$(1)_BUILD  := $(2)
$(1)_SEED   := $(3)
$(1)_ARGS   := $(4)
endef

$(eval $(call decoder_test,decoder_knob_as,decoder_d16_t8,1,+case=knob_as +verilator+error+limit+20))
$(eval $(call decoder_test,decoder_knob_cs,decoder_d16_t8,2,+case=knob_cs +verilator+error+limit+20))
$(eval $(call decoder_test,decoder_knob_st,decoder_d16_t8,3,+case=knob_st +verilator+error+limit+20))
$(eval $(call decoder_test,decoder_knob_hold,decoder_d16_t8,4,+case=knob_hold +verilator+error+limit+20))
$(eval $(call decoder_test,decoder_wait,decoder_d16_t8,5,+case=wait +verilator+error+limit+20))
$(eval $(call decoder_test,decoder_fault_no_cs,decoder_d16_t8,6,+case=fault_no_cs +verilator+error+limit+20))
$(eval $(call decoder_test,decoder_fault_rw_both,decoder_d16_t8,7,+case=fault_rw_both +verilator+error+limit+20))
$(eval $(call decoder_test,decoder_fault_cs_lost,decoder_d16_t8,8,+case=fault_cs_lost +verilator+error+limit+20))
$(eval $(call decoder_test,decoder_fault_lanes,decoder_d16_t8,9,+case=fault_lanes +verilator+error+limit+20))
$(eval $(call decoder_test,decoder_fault_combined,decoder_d16_t8,10,+case=fault_combined +verilator+error+limit+20))
$(eval $(call decoder_test,decoder_timeout_resync,decoder_d16_t8,11,+case=timeout_resync +verilator+error+limit+20))
$(eval $(call decoder_test,decoder_b2b_fastest,decoder_d16_t8,12,+case=b2b_fastest +verilator+error+limit+20))
$(eval $(call decoder_test,decoder_b2b_nominal,decoder_d16_t8,13,+case=b2b_nominal +verilator+error+limit+20))
$(eval $(call decoder_test,decoder_two_strobes,decoder_d16_t8,14,+case=two_strobes +verilator+error+limit+20))
$(eval $(call decoder_test,decoder_cs_only,decoder_d16_t8,15,+case=cs_only +verilator+error+limit+20))
$(eval $(call decoder_test,decoder_saturation,decoder_d16_t8,16,+case=saturation +verilator+error+limit+20))
$(eval $(call decoder_test,decoder_reset_mid,decoder_d16_t8,17,+case=reset_mid +verilator+error+limit+20))
$(eval $(call decoder_test,decoder_random_s1,decoder_d16_t8,101,+case=random +cycles=6000 +verilator+error+limit+20))
$(eval $(call decoder_test,decoder_random_s2,decoder_d16_t8,102,+case=random +cycles=6000 +verilator+error+limit+20))
$(eval $(call decoder_test,decoder_random_s3,decoder_d16_t8,103,+case=random +cycles=6000 +verilator+error+limit+20))
$(eval $(call decoder_test,decoder_saturation_tcnt4,decoder_d16_t4,31,+case=saturation +verilator+error+limit+20))
$(eval $(call decoder_test,decoder_wait_tcnt4,decoder_d16_t4,32,+case=wait +verilator+error+limit+20))
$(eval $(call decoder_test,decoder_directed_tcnt4,decoder_d16_t4,33,+case=all +verilator+error+limit+20))
$(eval $(call decoder_test,decoder_random_tcnt4,decoder_d16_t4,104,+case=random +cycles=6000 +verilator+error+limit+20))
$(eval $(call decoder_test,decoder_directed_tcnt12,decoder_d16_t12,34,+case=all +verilator+error+limit+20))
$(eval $(call decoder_test,decoder_random_tcnt12,decoder_d16_t12,105,+case=random +cycles=4000 +verilator+error+limit+20))
$(eval $(call decoder_test,decoder_directed_dw8,decoder_d8_t8,35,+case=all +verilator+error+limit+20))
$(eval $(call decoder_test,decoder_random_dw8,decoder_d8_t8,106,+case=random +cycles=6000 +verilator+error+limit+20))
$(eval $(call decoder_test,decoder_directed_dw32,decoder_d32_t8,36,+case=all +verilator+error+limit+20))
$(eval $(call decoder_test,decoder_random_dw32,decoder_d32_t8,107,+case=random +cycles=6000 +verilator+error+limit+20))
