# Pin front end and two-flop synchronizer: tb_frontend, one case a test on the
# default build, every case at DATA_W 8 / ADDR_W 1 and DATA_W 32 / ADDR_W 16.
FRONTEND_SRCS := tb/unit/frontend/tb_frontend.sv

TESTS += frontend_trip_pulse frontend_trip_b2b frontend_trip_held
TESTS += frontend_trip_reset frontend_trip_random frontend_pins
TESTS += frontend_pins_reset_wait frontend_sync_2ff frontend_all_dw8
TESTS += frontend_all_dw32

frontend_trip_pulse_TOP    := tb_frontend
frontend_trip_pulse_SRCS   := $(FRONTEND_SRCS)
frontend_trip_pulse_PARAMS := -GDATA_W=16 -GADDR_W=4
frontend_trip_pulse_BUILD  := frontend_d16_a4
frontend_trip_pulse_ARGS   := +case=trip_pulse
frontend_trip_pulse_SEED   := 1

frontend_trip_b2b_TOP    := tb_frontend
frontend_trip_b2b_SRCS   := $(FRONTEND_SRCS)
frontend_trip_b2b_PARAMS := -GDATA_W=16 -GADDR_W=4
frontend_trip_b2b_BUILD  := frontend_d16_a4
frontend_trip_b2b_ARGS   := +case=trip_b2b
frontend_trip_b2b_SEED   := 2

frontend_trip_held_TOP    := tb_frontend
frontend_trip_held_SRCS   := $(FRONTEND_SRCS)
frontend_trip_held_PARAMS := -GDATA_W=16 -GADDR_W=4
frontend_trip_held_BUILD  := frontend_d16_a4
frontend_trip_held_ARGS   := +case=trip_held
frontend_trip_held_SEED   := 3

frontend_trip_reset_TOP    := tb_frontend
frontend_trip_reset_SRCS   := $(FRONTEND_SRCS)
frontend_trip_reset_PARAMS := -GDATA_W=16 -GADDR_W=4
frontend_trip_reset_BUILD  := frontend_d16_a4
frontend_trip_reset_ARGS   := +case=trip_reset
frontend_trip_reset_SEED   := 4

frontend_trip_random_TOP    := tb_frontend
frontend_trip_random_SRCS   := $(FRONTEND_SRCS)
frontend_trip_random_PARAMS := -GDATA_W=16 -GADDR_W=4
frontend_trip_random_BUILD  := frontend_d16_a4
frontend_trip_random_ARGS   := +case=trip_random
frontend_trip_random_SEED   := 5

frontend_pins_TOP    := tb_frontend
frontend_pins_SRCS   := $(FRONTEND_SRCS)
frontend_pins_PARAMS := -GDATA_W=16 -GADDR_W=4
frontend_pins_BUILD  := frontend_d16_a4
frontend_pins_ARGS   := +case=pins
frontend_pins_SEED   := 6

frontend_pins_reset_wait_TOP    := tb_frontend
frontend_pins_reset_wait_SRCS   := $(FRONTEND_SRCS)
frontend_pins_reset_wait_PARAMS := -GDATA_W=16 -GADDR_W=4
frontend_pins_reset_wait_BUILD  := frontend_d16_a4
frontend_pins_reset_wait_ARGS   := +case=pins_reset_wait
frontend_pins_reset_wait_SEED   := 7

frontend_sync_2ff_TOP    := tb_frontend
frontend_sync_2ff_SRCS   := $(FRONTEND_SRCS)
frontend_sync_2ff_PARAMS := -GDATA_W=16 -GADDR_W=4
frontend_sync_2ff_BUILD  := frontend_d16_a4
frontend_sync_2ff_ARGS   := +case=sync
frontend_sync_2ff_SEED   := 8

frontend_all_dw8_TOP    := tb_frontend
frontend_all_dw8_SRCS   := $(FRONTEND_SRCS)
frontend_all_dw8_PARAMS := -GDATA_W=8 -GADDR_W=1
frontend_all_dw8_BUILD  := frontend_d8_a1
frontend_all_dw8_ARGS   := +case=all
frontend_all_dw8_SEED   := 21

frontend_all_dw32_TOP    := tb_frontend
frontend_all_dw32_SRCS   := $(FRONTEND_SRCS)
frontend_all_dw32_PARAMS := -GDATA_W=32 -GADDR_W=16
frontend_all_dw32_BUILD  := frontend_d32_a16
frontend_all_dw32_ARGS   := +case=all
frontend_all_dw32_SEED   := 22
