# Trigger unit: rt_trigger with its reference model, and rt_trig_match alone,
# at three data / address widths.
TRIGGER_SRCS := tb/unit/trigger/tb_trigger.sv
# The bench prints its check count; a run without checks fails here too.
TRIGGER_POST := grep -qE "^TEST PASSED: .* [1-9][0-9]* checks" sim.log

TESTS += trigger_match_d8_a1 trigger_match_d16_a4 trigger_match_d32_a16
TESTS += trigger_directed
TESTS += trigger_random trigger_random_d8_a1 trigger_random_d32_a16

trigger_match_d8_a1_TOP    := tb_trigger
trigger_match_d8_a1_SRCS   := $(TRIGGER_SRCS)
trigger_match_d8_a1_PARAMS := -GDATA_W=8 -GADDR_W=1
trigger_match_d8_a1_BUILD  := trigger_d8_a1
trigger_match_d8_a1_ARGS   := +test=match
trigger_match_d8_a1_POST   := $(TRIGGER_POST)
trigger_match_d8_a1_SEED   := 11

trigger_match_d16_a4_TOP    := tb_trigger
trigger_match_d16_a4_SRCS   := $(TRIGGER_SRCS)
trigger_match_d16_a4_PARAMS := -GDATA_W=16 -GADDR_W=4
trigger_match_d16_a4_BUILD  := trigger_d16_a4
trigger_match_d16_a4_ARGS   := +test=match
trigger_match_d16_a4_POST   := $(TRIGGER_POST)
trigger_match_d16_a4_SEED   := 12

trigger_match_d32_a16_TOP    := tb_trigger
trigger_match_d32_a16_SRCS   := $(TRIGGER_SRCS)
trigger_match_d32_a16_PARAMS := -GDATA_W=32 -GADDR_W=16
trigger_match_d32_a16_BUILD  := trigger_d32_a16
trigger_match_d32_a16_ARGS   := +test=match
trigger_match_d32_a16_POST   := $(TRIGGER_POST)
trigger_match_d32_a16_SEED   := 13

trigger_directed_TOP    := tb_trigger
trigger_directed_SRCS   := $(TRIGGER_SRCS)
trigger_directed_PARAMS := -GDATA_W=16 -GADDR_W=4
trigger_directed_BUILD  := trigger_d16_a4
trigger_directed_ARGS   := +test=directed
trigger_directed_POST   := $(TRIGGER_POST)
trigger_directed_SEED   := 1

trigger_random_TOP    := tb_trigger
trigger_random_SRCS   := $(TRIGGER_SRCS)
trigger_random_PARAMS := -GDATA_W=16 -GADDR_W=4
trigger_random_BUILD  := trigger_d16_a4
trigger_random_ARGS   := +test=random +episodes=1500
trigger_random_POST   := $(TRIGGER_POST)
trigger_random_SEED   := 21

trigger_random_d8_a1_TOP    := tb_trigger
trigger_random_d8_a1_SRCS   := $(TRIGGER_SRCS)
trigger_random_d8_a1_PARAMS := -GDATA_W=8 -GADDR_W=1
trigger_random_d8_a1_BUILD  := trigger_d8_a1
trigger_random_d8_a1_ARGS   := +test=random +episodes=800
trigger_random_d8_a1_POST   := $(TRIGGER_POST)
trigger_random_d8_a1_SEED   := 22

trigger_random_d32_a16_TOP    := tb_trigger
trigger_random_d32_a16_SRCS   := $(TRIGGER_SRCS)
trigger_random_d32_a16_PARAMS := -GDATA_W=32 -GADDR_W=16
trigger_random_d32_a16_BUILD  := trigger_d32_a16
trigger_random_d32_a16_ARGS   := +test=random +episodes=800
trigger_random_d32_a16_POST   := $(TRIGGER_POST)
trigger_random_d32_a16_SEED   := 23

# Byte-lane data compare (every lane set and mask class, reads with every
# mask), the sequence trigger (directed cases with hand-computed firing clocks
# and o_seq_armed windows, random episodes) and sequence mode off with random
# stage-A settings, which must behave as release 1.
# trigger_test NAME BUILD PARAMS ARGS SEED
define trigger_test
TESTS += $(1)
$(1)_TOP    := tb_trigger
$(1)_SRCS   := $(TRIGGER_SRCS)
$(1)_BUILD  := $(2)
$(1)_PARAMS := $(3)
$(1)_ARGS   := $(4)
$(1)_SEED   := $(5)
$(1)_POST   := $(TRIGGER_POST)
endef

TRIGGER_P_d8_a1   := -GDATA_W=8 -GADDR_W=1
TRIGGER_P_d16_a4  := -GDATA_W=16 -GADDR_W=4
TRIGGER_P_d32_a16 := -GDATA_W=32 -GADDR_W=16

$(eval $(call trigger_test,trigger_lanes_d8_a1,trigger_d8_a1,$(TRIGGER_P_d8_a1),+test=lanes,41))
$(eval $(call trigger_test,trigger_lanes_d16_a4,trigger_d16_a4,$(TRIGGER_P_d16_a4),+test=lanes,42))
$(eval $(call trigger_test,trigger_lanes_d32_a16,trigger_d32_a16,$(TRIGGER_P_d32_a16),+test=lanes,43))
$(eval $(call trigger_test,trigger_seq_directed,trigger_d16_a4,$(TRIGGER_P_d16_a4),+test=seq,44))
$(eval $(call trigger_test,trigger_seq_random,trigger_d16_a4,$(TRIGGER_P_d16_a4),+test=seq_random +episodes=1500,45))
$(eval $(call trigger_test,trigger_seq_random_d8_a1,trigger_d8_a1,$(TRIGGER_P_d8_a1),+test=seq_random +episodes=800,46))
$(eval $(call trigger_test,trigger_seq_random_d32_a16,trigger_d32_a16,$(TRIGGER_P_d32_a16),+test=seq_random +episodes=800,47))
$(eval $(call trigger_test,trigger_seq_off,trigger_d16_a4,$(TRIGGER_P_d16_a4),+test=seq_off +episodes=1000,48))
