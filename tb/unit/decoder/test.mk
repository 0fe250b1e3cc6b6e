# Cycle decoder and timing checker: tb_decoder against its reference model,
# directed cases on the default build, random streams on fixed seeds, and
# the directed suite at DATA_W 8 and 32 and at TCNT_W 4 and 12.
DECODER_SRCS := tb/unit/decoder/tb_decoder_pkg.sv tb/unit/decoder/tb_decoder_stim_pkg.sv \
                tb/unit/decoder/tb_decoder.sv

TESTS += decoder_knob_as decoder_knob_cs decoder_knob_st
TESTS += decoder_knob_hold decoder_wait decoder_fault_no_cs
TESTS += decoder_fault_rw_both decoder_fault_cs_lost decoder_fault_lanes
TESTS += decoder_fault_combined decoder_timeout_resync decoder_b2b_fastest
TESTS += decoder_b2b_nominal decoder_two_strobes decoder_cs_only
TESTS += decoder_saturation decoder_reset_mid decoder_random_s1
TESTS += decoder_random_s2 decoder_random_s3 decoder_saturation_tcnt4
TESTS += decoder_wait_tcnt4 decoder_directed_tcnt4 decoder_random_tcnt4
TESTS += decoder_directed_tcnt12 decoder_random_tcnt12 decoder_directed_dw8
TESTS += decoder_random_dw8 decoder_directed_dw32 decoder_random_dw32

decoder_knob_as_TOP    := tb_decoder
decoder_knob_as_SRCS   := $(DECODER_SRCS)
decoder_knob_as_PARAMS := -GDATA_W=16 -GADDR_W=4 -GTCNT_W=8
decoder_knob_as_BUILD  := decoder_d16_t8
decoder_knob_as_ARGS   := +case=knob_as +verilator+error+limit+20
decoder_knob_as_SEED   := 1

decoder_knob_cs_TOP    := tb_decoder
decoder_knob_cs_SRCS   := $(DECODER_SRCS)
decoder_knob_cs_PARAMS := -GDATA_W=16 -GADDR_W=4 -GTCNT_W=8
decoder_knob_cs_BUILD  := decoder_d16_t8
decoder_knob_cs_ARGS   := +case=knob_cs +verilator+error+limit+20
decoder_knob_cs_SEED   := 2

decoder_knob_st_TOP    := tb_decoder
decoder_knob_st_SRCS   := $(DECODER_SRCS)
decoder_knob_st_PARAMS := -GDATA_W=16 -GADDR_W=4 -GTCNT_W=8
decoder_knob_st_BUILD  := decoder_d16_t8
decoder_knob_st_ARGS   := +case=knob_st +verilator+error+limit+20
decoder_knob_st_SEED   := 3

decoder_knob_hold_TOP    := tb_decoder
decoder_knob_hold_SRCS   := $(DECODER_SRCS)
decoder_knob_hold_PARAMS := -GDATA_W=16 -GADDR_W=4 -GTCNT_W=8
decoder_knob_hold_BUILD  := decoder_d16_t8
decoder_knob_hold_ARGS   := +case=knob_hold +verilator+error+limit+20
decoder_knob_hold_SEED   := 4

decoder_wait_TOP    := tb_decoder
decoder_wait_SRCS   := $(DECODER_SRCS)
decoder_wait_PARAMS := -GDATA_W=16 -GADDR_W=4 -GTCNT_W=8
decoder_wait_BUILD  := decoder_d16_t8
decoder_wait_ARGS   := +case=wait +verilator+error+limit+20
decoder_wait_SEED   := 5

decoder_fault_no_cs_TOP    := tb_decoder
decoder_fault_no_cs_SRCS   := $(DECODER_SRCS)
decoder_fault_no_cs_PARAMS := -GDATA_W=16 -GADDR_W=4 -GTCNT_W=8
decoder_fault_no_cs_BUILD  := decoder_d16_t8
decoder_fault_no_cs_ARGS   := +case=fault_no_cs +verilator+error+limit+20
decoder_fault_no_cs_SEED   := 6

decoder_fault_rw_both_TOP    := tb_decoder
decoder_fault_rw_both_SRCS   := $(DECODER_SRCS)
decoder_fault_rw_both_PARAMS := -GDATA_W=16 -GADDR_W=4 -GTCNT_W=8
decoder_fault_rw_both_BUILD  := decoder_d16_t8
decoder_fault_rw_both_ARGS   := +case=fault_rw_both +verilator+error+limit+20
decoder_fault_rw_both_SEED   := 7

decoder_fault_cs_lost_TOP    := tb_decoder
decoder_fault_cs_lost_SRCS   := $(DECODER_SRCS)
decoder_fault_cs_lost_PARAMS := -GDATA_W=16 -GADDR_W=4 -GTCNT_W=8
decoder_fault_cs_lost_BUILD  := decoder_d16_t8
decoder_fault_cs_lost_ARGS   := +case=fault_cs_lost +verilator+error+limit+20
decoder_fault_cs_lost_SEED   := 8

decoder_fault_lanes_TOP    := tb_decoder
decoder_fault_lanes_SRCS   := $(DECODER_SRCS)
decoder_fault_lanes_PARAMS := -GDATA_W=16 -GADDR_W=4 -GTCNT_W=8
decoder_fault_lanes_BUILD  := decoder_d16_t8
decoder_fault_lanes_ARGS   := +case=fault_lanes +verilator+error+limit+20
decoder_fault_lanes_SEED   := 9

decoder_fault_combined_TOP    := tb_decoder
decoder_fault_combined_SRCS   := $(DECODER_SRCS)
decoder_fault_combined_PARAMS := -GDATA_W=16 -GADDR_W=4 -GTCNT_W=8
decoder_fault_combined_BUILD  := decoder_d16_t8
decoder_fault_combined_ARGS   := +case=fault_combined +verilator+error+limit+20
decoder_fault_combined_SEED   := 10

decoder_timeout_resync_TOP    := tb_decoder
decoder_timeout_resync_SRCS   := $(DECODER_SRCS)
decoder_timeout_resync_PARAMS := -GDATA_W=16 -GADDR_W=4 -GTCNT_W=8
decoder_timeout_resync_BUILD  := decoder_d16_t8
decoder_timeout_resync_ARGS   := +case=timeout_resync +verilator+error+limit+20
decoder_timeout_resync_SEED   := 11

decoder_b2b_fastest_TOP    := tb_decoder
decoder_b2b_fastest_SRCS   := $(DECODER_SRCS)
decoder_b2b_fastest_PARAMS := -GDATA_W=16 -GADDR_W=4 -GTCNT_W=8
decoder_b2b_fastest_BUILD  := decoder_d16_t8
decoder_b2b_fastest_ARGS   := +case=b2b_fastest +verilator+error+limit+20
decoder_b2b_fastest_SEED   := 12

decoder_b2b_nominal_TOP    := tb_decoder
decoder_b2b_nominal_SRCS   := $(DECODER_SRCS)
decoder_b2b_nominal_PARAMS := -GDATA_W=16 -GADDR_W=4 -GTCNT_W=8
decoder_b2b_nominal_BUILD  := decoder_d16_t8
decoder_b2b_nominal_ARGS   := +case=b2b_nominal +verilator+error+limit+20
decoder_b2b_nominal_SEED   := 13

decoder_two_strobes_TOP    := tb_decoder
decoder_two_strobes_SRCS   := $(DECODER_SRCS)
decoder_two_strobes_PARAMS := -GDATA_W=16 -GADDR_W=4 -GTCNT_W=8
decoder_two_strobes_BUILD  := decoder_d16_t8
decoder_two_strobes_ARGS   := +case=two_strobes +verilator+error+limit+20
decoder_two_strobes_SEED   := 14

decoder_cs_only_TOP    := tb_decoder
decoder_cs_only_SRCS   := $(DECODER_SRCS)
decoder_cs_only_PARAMS := -GDATA_W=16 -GADDR_W=4 -GTCNT_W=8
decoder_cs_only_BUILD  := decoder_d16_t8
decoder_cs_only_ARGS   := +case=cs_only +verilator+error+limit+20
decoder_cs_only_SEED   := 15

decoder_saturation_TOP    := tb_decoder
decoder_saturation_SRCS   := $(DECODER_SRCS)
decoder_saturation_PARAMS := -GDATA_W=16 -GADDR_W=4 -GTCNT_W=8
decoder_saturation_BUILD  := decoder_d16_t8
decoder_saturation_ARGS   := +case=saturation +verilator+error+limit+20
decoder_saturation_SEED   := 16

decoder_reset_mid_TOP    := tb_decoder
decoder_reset_mid_SRCS   := $(DECODER_SRCS)
decoder_reset_mid_PARAMS := -GDATA_W=16 -GADDR_W=4 -GTCNT_W=8
decoder_reset_mid_BUILD  := decoder_d16_t8
decoder_reset_mid_ARGS   := +case=reset_mid +verilator+error+limit+20
decoder_reset_mid_SEED   := 17

decoder_random_s1_TOP    := tb_decoder
decoder_random_s1_SRCS   := $(DECODER_SRCS)
decoder_random_s1_PARAMS := -GDATA_W=16 -GADDR_W=4 -GTCNT_W=8
decoder_random_s1_BUILD  := decoder_d16_t8
decoder_random_s1_ARGS   := +case=random +cycles=6000 +verilator+error+limit+20
decoder_random_s1_SEED   := 101

decoder_random_s2_TOP    := tb_decoder
decoder_random_s2_SRCS   := $(DECODER_SRCS)
decoder_random_s2_PARAMS := -GDATA_W=16 -GADDR_W=4 -GTCNT_W=8
decoder_random_s2_BUILD  := decoder_d16_t8
decoder_random_s2_ARGS   := +case=random +cycles=6000 +verilator+error+limit+20
decoder_random_s2_SEED   := 102

decoder_random_s3_TOP    := tb_decoder
decoder_random_s3_SRCS   := $(DECODER_SRCS)
decoder_random_s3_PARAMS := -GDATA_W=16 -GADDR_W=4 -GTCNT_W=8
decoder_random_s3_BUILD  := decoder_d16_t8
decoder_random_s3_ARGS   := +case=random +cycles=6000 +verilator+error+limit+20
decoder_random_s3_SEED   := 103

decoder_saturation_tcnt4_TOP    := tb_decoder
decoder_saturation_tcnt4_SRCS   := $(DECODER_SRCS)
decoder_saturation_tcnt4_PARAMS := -GDATA_W=16 -GADDR_W=4 -GTCNT_W=4
decoder_saturation_tcnt4_BUILD  := decoder_d16_t4
decoder_saturation_tcnt4_ARGS   := +case=saturation +verilator+error+limit+20
decoder_saturation_tcnt4_SEED   := 31

decoder_wait_tcnt4_TOP    := tb_decoder
decoder_wait_tcnt4_SRCS   := $(DECODER_SRCS)
decoder_wait_tcnt4_PARAMS := -GDATA_W=16 -GADDR_W=4 -GTCNT_W=4
decoder_wait_tcnt4_BUILD  := decoder_d16_t4
decoder_wait_tcnt4_ARGS   := +case=wait +verilator+error+limit+20
decoder_wait_tcnt4_SEED   := 32

decoder_directed_tcnt4_TOP    := tb_decoder
decoder_directed_tcnt4_SRCS   := $(DECODER_SRCS)
decoder_directed_tcnt4_PARAMS := -GDATA_W=16 -GADDR_W=4 -GTCNT_W=4
decoder_directed_tcnt4_BUILD  := decoder_d16_t4
decoder_directed_tcnt4_ARGS   := +case=all +verilator+error+limit+20
decoder_directed_tcnt4_SEED   := 33

decoder_random_tcnt4_TOP    := tb_decoder
decoder_random_tcnt4_SRCS   := $(DECODER_SRCS)
decoder_random_tcnt4_PARAMS := -GDATA_W=16 -GADDR_W=4 -GTCNT_W=4
decoder_random_tcnt4_BUILD  := decoder_d16_t4
decoder_random_tcnt4_ARGS   := +case=random +cycles=6000 +verilator+error+limit+20
decoder_random_tcnt4_SEED   := 104

decoder_directed_tcnt12_TOP    := tb_decoder
decoder_directed_tcnt12_SRCS   := $(DECODER_SRCS)
decoder_directed_tcnt12_PARAMS := -GDATA_W=16 -GADDR_W=4 -GTCNT_W=12
decoder_directed_tcnt12_BUILD  := decoder_d16_t12
decoder_directed_tcnt12_ARGS   := +case=all +verilator+error+limit+20
decoder_directed_tcnt12_SEED   := 34

decoder_random_tcnt12_TOP    := tb_decoder
decoder_random_tcnt12_SRCS   := $(DECODER_SRCS)
decoder_random_tcnt12_PARAMS := -GDATA_W=16 -GADDR_W=4 -GTCNT_W=12
decoder_random_tcnt12_BUILD  := decoder_d16_t12
decoder_random_tcnt12_ARGS   := +case=random +cycles=4000 +verilator+error+limit+20
decoder_random_tcnt12_SEED   := 105

decoder_directed_dw8_TOP    := tb_decoder
decoder_directed_dw8_SRCS   := $(DECODER_SRCS)
decoder_directed_dw8_PARAMS := -GDATA_W=8 -GADDR_W=1 -GTCNT_W=8
decoder_directed_dw8_BUILD  := decoder_d8_t8
decoder_directed_dw8_ARGS   := +case=all +verilator+error+limit+20
decoder_directed_dw8_SEED   := 35

decoder_random_dw8_TOP    := tb_decoder
decoder_random_dw8_SRCS   := $(DECODER_SRCS)
decoder_random_dw8_PARAMS := -GDATA_W=8 -GADDR_W=1 -GTCNT_W=8
decoder_random_dw8_BUILD  := decoder_d8_t8
decoder_random_dw8_ARGS   := +case=random +cycles=6000 +verilator+error+limit+20
decoder_random_dw8_SEED   := 106

decoder_directed_dw32_TOP    := tb_decoder
decoder_directed_dw32_SRCS   := $(DECODER_SRCS)
decoder_directed_dw32_PARAMS := -GDATA_W=32 -GADDR_W=16 -GTCNT_W=8
decoder_directed_dw32_BUILD  := decoder_d32_t8
decoder_directed_dw32_ARGS   := +case=all +verilator+error+limit+20
decoder_directed_dw32_SEED   := 36

decoder_random_dw32_TOP    := tb_decoder
decoder_random_dw32_SRCS   := $(DECODER_SRCS)
decoder_random_dw32_PARAMS := -GDATA_W=32 -GADDR_W=16 -GTCNT_W=8
decoder_random_dw32_BUILD  := decoder_d32_t8
decoder_random_dw32_ARGS   := +case=random +cycles=6000 +verilator+error+limit+20
decoder_random_dw32_SEED   := 107
