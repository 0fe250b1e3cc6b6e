# ud_tx, ud_fifo and ud_wb_master clock by clock against models of
# doc/ud_port.rst (Transmitter; FIFOs; Wishbone master), random on fixed
# seeds with resets: a small set (CLK_DIV 16, a 5-entry FIFO, WB_TIMEOUT 4),
# an odd divisor with a FIFO of the narrowest RX depth and WB_TIMEOUT 1, and
# the default divisor with an 80-entry FIFO and WB_TIMEOUT 256.
UD_UNITS_POST := grep -qE "^TEST PASSED: .* [1-9][0-9]* checks" sim.log

# name, parameters, seed, clocks
define ud_units_test
TESTS += $(1)
$(1)_TOP    := tb_ud_units
$(1)_SRCS   := tb/unit/ud_units/tb_ud_units.sv
$(1)_BUILD  := $(1)
$(1)_PARAMS := $(2)
$(1)_FLIST  := rtl/ud_port.f
$(1)_ARGS   := +clocks=$(4) +verilator+error+limit+20
$(1)_SEED   := $(3)
$(1)_POST   := $(UD_UNITS_POST)
endef

$(eval $(call ud_units_test,ud_units_small,-GCLK_DIV=16 -GDEPTH=5 -GWB_TIMEOUT=4,1,200000))
$(eval $(call ud_units_test,ud_units_odd,-GCLK_DIV=17 -GDEPTH=14 -GWB_TIMEOUT=1,2,200000))
$(eval $(call ud_units_test,ud_units_default,-GCLK_DIV=139 -GDEPTH=80 -GWB_TIMEOUT=256,3,600000))
