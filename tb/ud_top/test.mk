# Top-level bench of ud_port: directed cases, error cases, resets, random
# rounds on fixed seeds and the targets against the reference models of
# ud_top_pkg, at CLK_DIV 139 (the default), 16 (the smallest, even), 17 and
# 100 (odd and even), 65535 (the largest), and the narrowest set.
UD_TOP_SRCS := tb/ud_top/ud_line_pkg.sv tb/ud_top/ud_top_pkg.sv tb/ud_top/ud_uart_if.sv \
               tb/ud_top/ud_wb_mem_if.sv tb/ud_top/tb_ud_top.sv
# The test plan's cover points, bound into every ud_port of the benches.
UD_TOP_SRCS += tb/ud_top/ud_top_cover.sv
COV_COVER_SRCS += tb/ud_top/ud_top_cover.sv
COV_INST_ud_top_cover := u_ud_cover
UD_TOP_ARGS := +verilator+error+limit+40
# The bench prints its check count; a run without checks fails here too.
UD_TOP_POST := grep -qE "^TEST PASSED: .* [1-9][0-9]* checks" sim.log

# Build name, parameters. GAP_BITS is kept small where the divisor is large,
# so that the idle time the bench waits for a gap stays short.
UD_B_d139 :=
UD_B_d16  := -GCLK_DIV=16
UD_B_d17  := -GCLK_DIV=17 -GWR_WORDS=8 -GRX_DEPTH=42 -GTX_DEPTH=16 -GWB_TIMEOUT=100 -GGAP_BITS=12
UD_B_d100 := -GCLK_DIV=100 -GWR_WORDS=32 -GRX_DEPTH=138 -GTX_DEPTH=64 -GWB_TIMEOUT=1000 -GGAP_BITS=20
UD_B_dmax := -GCLK_DIV=65535 -GGAP_BITS=2
UD_B_min  := -GCLK_DIV=16 -GWR_WORDS=1 -GRX_DEPTH=14 -GTX_DEPTH=2 -GWB_TIMEOUT=1 -GGAP_BITS=2

# ud_top_test NAME BUILD TEST SEED [extra plusargs]
define ud_top_test
TESTS += $(1)
$(1)_TOP    := tb_ud_top
$(1)_SRCS   := $(UD_TOP_SRCS)
$(1)_PARAMS := $(UD_B_$(2))
$(1)_BUILD  := ud_top_$(2)
$(1)_ARGS   := +test=$(3) $(UD_TOP_ARGS) $(5)
$(1)_SEED   := $(4)
$(1)_FLIST  := rtl/ud_port.f
$(1)_POST   := $(UD_TOP_POST)
endef

# Directed cases on the default build.
$(eval $(call ud_top_test,ud_top_basic,d139,basic,1))
$(eval $(call ud_top_test,ud_top_errors,d139,errors,2))
$(eval $(call ud_top_test,ud_top_pin,d139,pin,3))
$(eval $(call ud_top_test,ud_top_gap,d139,gap,4))
$(eval $(call ud_top_test,ud_top_reset,d139,reset,5))
$(eval $(call ud_top_test,ud_top_overrun,d139,overrun,6))
# Targets at the default divisor.
$(eval $(call ud_top_test,ud_top_skew,d139,skew,7))
$(eval $(call ud_top_test,ud_top_burst,d139,burst,8))
# Random rounds on fixed seeds.
$(eval $(call ud_top_test,ud_top_random_d139,d139,random,101,+rounds=40))
$(eval $(call ud_top_test,ud_top_random_d17,d17,random,102,+rounds=60))
$(eval $(call ud_top_test,ud_top_random_min,min,random,103,+rounds=60))
# The same rounds with resets in operation (reset for 1 to 3 clocks in two
# rounds of three, the models reset in step), at the default divisor and
# at an odd one.
$(eval $(call ud_top_test,ud_top_random_rst_d139,d139,random_rst,104,+rounds=40))
$(eval $(call ud_top_test,ud_top_random_rst_d17,d17,random_rst,105,+rounds=60))

# Every directed case and the targets at the other divisors and the
# narrowest set; the largest divisor runs one short write frame.
$(foreach b,d16 d17 d100 min,\
  $(eval $(call ud_top_test,ud_top_directed_$(b),$(b),directed,20)))
$(eval $(call ud_top_test,ud_top_overrun_min,min,overrun,21))
$(eval $(call ud_top_test,ud_top_short_dmax,dmax,short,22))
# About 10 million clocks at 65535 clocks a bit: more wall-clock room than the
# other runs on a loaded machine; the bench's cycle watchdog still bounds it.
ud_top_short_dmax_TIMEOUT := 1800

# System test: the port drives ribbon_trace's Wishbone slave; a capture of
# host-bus cycles from the host model is armed and read back over the UART.
TESTS += ud_sys
ud_sys_TOP   := tb_ud_sys
ud_sys_SRCS  := tb/common/hbus_host_pkg.sv tb/common/hbus_host_if.sv tb/ud_top/ud_line_pkg.sv \
                tb/ud_top/ud_top_pkg.sv tb/ud_top/ud_uart_if.sv tb/ud_top/tb_ud_sys.sv \
                tb/ud_top/ud_top_cover.sv
ud_sys_BUILD := ud_sys
ud_sys_ARGS  := $(UD_TOP_ARGS)
ud_sys_SEED  := 30
ud_sys_FLIST := rtl/ud_port.f rtl/ribbon_trace.f
ud_sys_POST  := $(UD_TOP_POST)

# The block's mutant table (make mutants).
MUT_TABLES += tests/cases/ud_mutants.tsv
