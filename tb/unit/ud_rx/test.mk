# ud_rx: the receiver's entries clock by clock against the receiver model of
# tb/ud_top/ud_top_pkg.sv (doc/ud_port.rst, Receiver), at CLK_DIV 139, 16,
# 17 and 100, with the sample-clock target.
UD_RX_SRCS := tb/ud_top/ud_line_pkg.sv tb/ud_top/ud_top_pkg.sv tb/ud_top/ud_uart_if.sv \
              tb/unit/ud_rx/tb_ud_rx.sv
UD_RX_POST := grep -qE "^TEST PASSED: .* [1-9][0-9]* checks" sim.log

# name, parameters, seed, rounds
define ud_rx_test
TESTS += $(1)
$(1)_TOP    := tb_ud_rx
$(1)_SRCS   := $(UD_RX_SRCS)
$(1)_BUILD  := $(1)
$(1)_PARAMS := $(2)
$(1)_FLIST  := rtl/ud_port.f
$(1)_ARGS   := +rounds=$(4) +verilator+error+limit+20
$(1)_SEED   := $(3)
$(1)_POST   := $(UD_RX_POST)
endef

$(eval $(call ud_rx_test,ud_rx_d139,,1,300))
$(eval $(call ud_rx_test,ud_rx_d16,-GCLK_DIV=16 -GGAP_BITS=2,2,600))
$(eval $(call ud_rx_test,ud_rx_d17,-GCLK_DIV=17 -GGAP_BITS=5,3,600))
$(eval $(call ud_rx_test,ud_rx_d100,-GCLK_DIV=100 -GGAP_BITS=3,4,400))
