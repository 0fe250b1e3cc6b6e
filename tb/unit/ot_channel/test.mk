# ot_channel: synchronizer, enable, polarity, blanking hold and the filter
# against the channel model of ot_top_pkg (ot_trip specification, Comparator
# channel), at BLANK_N 3 (default), 1 and 8.
OT_CH_POST := grep -qE "^TEST PASSED: .* [1-9][0-9]* checks" sim.log

# name, BLANK_N, seed
define ot_ch_test
TESTS += $(1)
$(1)_TOP    := tb_ot_channel
$(1)_SRCS   := tb/ot_top/ot_top_pkg.sv tb/unit/ot_channel/tb_ot_channel.sv
$(1)_BUILD  := ot_channel_b$(2)
$(1)_PARAMS := -GBLANK_N=$(2)
$(1)_FLIST  := rtl/ot_trip.f
$(1)_ARGS   := +verilator+error+limit+20
$(1)_SEED   := $(3)
$(1)_POST   := $(OT_CH_POST)
endef

$(eval $(call ot_ch_test,ot_channel_b3,3,1))
$(eval $(call ot_ch_test,ot_channel_b1,1,2))
$(eval $(call ot_ch_test,ot_channel_b8,8,3))
