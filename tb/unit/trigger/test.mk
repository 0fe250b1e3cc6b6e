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
