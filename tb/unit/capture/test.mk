# rt_capture_ctrl with rt_flop_ram: pointer and pre-trigger models, status,
# events and the readout of every held record, at DEPTH 16, 64 and 128 with
# the narrowest, default and widest record fields respectively.
TESTS += capture_d16_min capture_d64 capture_d128_max

capture_d16_min_TOP    := tb_capture
capture_d16_min_SRCS   := tb/unit/capture/tb_capture.sv
capture_d16_min_PARAMS := -GDEPTH=16 -GDATA_W=8 -GADDR_W=1 -GTS_W=8
capture_d16_min_ARGS   := +arms=400 +verilator+error+limit+50
capture_d16_min_SEED   := 31
capture_d16_min_POST   := grep -qE "^TEST PASSED: .* [1-9][0-9]* checks" sim.log

capture_d64_TOP    := tb_capture
capture_d64_SRCS   := tb/unit/capture/tb_capture.sv
capture_d64_ARGS   := +arms=250 +verilator+error+limit+50
capture_d64_SEED   := 33
capture_d64_POST   := grep -qE "^TEST PASSED: .* [1-9][0-9]* checks" sim.log

capture_d128_max_TOP    := tb_capture
capture_d128_max_SRCS   := tb/unit/capture/tb_capture.sv
capture_d128_max_PARAMS := -GDEPTH=128 -GDATA_W=32 -GADDR_W=16 -GTS_W=24
capture_d128_max_ARGS   := +arms=200 +verilator+error+limit+50
capture_d128_max_SEED   := 34
capture_d128_max_POST   := grep -qE "^TEST PASSED: .* [1-9][0-9]* checks" sim.log

# The post-trigger stop count: POST_COUNT drawn for every capture (enabled
# with COUNT 0, 1, below, at and above the room left; disabled with a COUNT
# that must not matter), at the same three builds.
# capture_test NAME PARAMS ARGS SEED BUILD
define capture_test
TESTS += $(1)
$(1)_TOP    := tb_capture
$(1)_SRCS   := tb/unit/capture/tb_capture.sv
$(1)_PARAMS := $(2)
$(1)_ARGS   := $(3) +verilator+error+limit+50
$(1)_SEED   := $(4)
$(1)_BUILD  := $(5)
$(1)_POST   := grep -qE "^TEST PASSED: .* [1-9][0-9]* checks" sim.log
endef

$(eval $(call capture_test,capture_post_d16_min,$(capture_d16_min_PARAMS),+post=1 +arms=600,41,capture_d16_min))
$(eval $(call capture_test,capture_post_d64,,+post=1 +arms=400,42,capture_d64))
$(eval $(call capture_test,capture_post_d128_max,$(capture_d128_max_PARAMS),+post=1 +arms=300,43,capture_d128_max))
