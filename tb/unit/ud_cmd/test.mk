# ud_cmd: the command engine alone, clock by clock against a model of the
# ud_port specification (Command frames, CRC-8, Response frames, Command
# engine, Latencies): an RX entry source, a TX FIFO sink with random room and
# a Wishbone master stub with random ACK, ERR and timeout; directed cases,
# random frames and resets in operation, at WR_WORDS 16, 1 and 5.
UD_CMD_POST := grep -qE "^TEST PASSED: .* [1-9][0-9]* checks" sim.log

# name, build, parameters, arguments, seed
define ud_cmd_test
TESTS += $(1)
$(1)_TOP    := tb_ud_cmd
$(1)_SRCS   := tb/unit/ud_cmd/tb_ud_cmd.sv
$(1)_BUILD  := $(2)
$(1)_PARAMS := $(3)
$(1)_FLIST  := rtl/ud_port.f
$(1)_ARGS   := $(4) +verilator+error+limit+20
$(1)_SEED   := $(5)
$(1)_POST   := $(UD_CMD_POST)
$(1)_TIMEOUT := 300
endef

$(eval $(call ud_cmd_test,ud_cmd_directed_w16,ud_cmd_w16,-GWR_WORDS=16,+test=directed,1))
$(eval $(call ud_cmd_test,ud_cmd_random_w16,ud_cmd_w16,-GWR_WORDS=16,+test=random +rounds=600,2))
$(eval $(call ud_cmd_test,ud_cmd_reset_w16,ud_cmd_w16,-GWR_WORDS=16,+test=reset +rounds=400,3))
$(eval $(call ud_cmd_test,ud_cmd_directed_w1,ud_cmd_w1,-GWR_WORDS=1,+test=directed,4))
$(eval $(call ud_cmd_test,ud_cmd_random_w1,ud_cmd_w1,-GWR_WORDS=1,+test=random +rounds=600,5))
$(eval $(call ud_cmd_test,ud_cmd_reset_w1,ud_cmd_w1,-GWR_WORDS=1,+test=reset +rounds=400,6))
$(eval $(call ud_cmd_test,ud_cmd_directed_w5,ud_cmd_w5,-GWR_WORDS=5,+test=directed,7))
$(eval $(call ud_cmd_test,ud_cmd_random_w5,ud_cmd_w5,-GWR_WORDS=5,+test=random +rounds=600,8))
$(eval $(call ud_cmd_test,ud_cmd_reset_w5,ud_cmd_w5,-GWR_WORDS=5,+test=reset +rounds=400,9))
