# hb_host: pin registers, cycle decode, the host-unit FSM, rdy_n, read data,
# the output enable and the request against a clock-by-clock model of the
# hb_bridge specification (Host side, Address and lane steering, Unit
# interfaces), at five parameter sets, each a build of its own.
HB_HOST_POST := grep -qE "^TEST PASSED: .* [1-9][0-9]* checks" sim.log

# name, build, parameters, arguments, seed
define hb_host_test
TESTS += $(1)
$(1)_TOP    := tb_hb_host
$(1)_SRCS   := tb/unit/hb_host/tb_hb_host.sv
$(1)_BUILD  := $(2)
$(1)_PARAMS := $(3)
$(1)_FLIST  := rtl/hb_bridge.f
$(1)_ARGS   := $(4) +verilator+error+limit+20
$(1)_SEED   := $(5)
$(1)_POST   := $(HB_HOST_POST)
endef

# WB_BASE and ERR_VALUE are decimal: the build's options pass through the
# shell, where a Verilog radix (32'h...) would need quoting.
# d16:  the default (DATA_W 16, ADDR_W 4, posted, WB_BASE 0, ERR_VALUE DEAD_BEEF)
# d8n:  the narrowest, writes not posted; WB_BASE 0000_1000, ERR_VALUE 5A5A_5A5A
# d8p:  DATA_W 8, ADDR_W 2, posted; WB_BASE 1234_5678, ERR_VALUE 0BAD_F00D
# d32:  the widest, posted; WB_BASE FFFE_0000 (the byte address wraps at 2^32),
#       ERR_VALUE 0BAD_F00D
# d16n: DATA_W 16, ADDR_W 16, not posted; WB_BASE 8000_0004
HB_HOST_P_D16  := -GDATA_W=16 -GADDR_W=4 -GPOSTED=1
HB_HOST_P_D8N  := -GDATA_W=8 -GADDR_W=1 -GPOSTED=0 -GWB_BASE=4096 -GERR_VALUE=1515870810
HB_HOST_P_D8P  := -GDATA_W=8 -GADDR_W=2 -GPOSTED=1 -GWB_BASE=305419896 -GERR_VALUE=195948557
HB_HOST_P_D32  := -GDATA_W=32 -GADDR_W=16 -GPOSTED=1 -GWB_BASE=4294836224 -GERR_VALUE=195948557
HB_HOST_P_D16N := -GDATA_W=16 -GADDR_W=16 -GPOSTED=0 -GWB_BASE=2147483652

HB_HOST_RANDOM := +test=random +cycles=80000

$(eval $(call hb_host_test,hb_host_d16_directed,hb_host_d16,$(HB_HOST_P_D16),+test=directed,1))
$(eval $(call hb_host_test,hb_host_d16_random,hb_host_d16,$(HB_HOST_P_D16),$(HB_HOST_RANDOM),2))
$(eval $(call hb_host_test,hb_host_d8n_directed,hb_host_d8n,$(HB_HOST_P_D8N),+test=directed,3))
$(eval $(call hb_host_test,hb_host_d8n_random,hb_host_d8n,$(HB_HOST_P_D8N),$(HB_HOST_RANDOM),4))
$(eval $(call hb_host_test,hb_host_d8p_directed,hb_host_d8p,$(HB_HOST_P_D8P),+test=directed,5))
$(eval $(call hb_host_test,hb_host_d8p_random,hb_host_d8p,$(HB_HOST_P_D8P),$(HB_HOST_RANDOM),6))
$(eval $(call hb_host_test,hb_host_d32_directed,hb_host_d32,$(HB_HOST_P_D32),+test=directed,7))
$(eval $(call hb_host_test,hb_host_d32_random,hb_host_d32,$(HB_HOST_P_D32),$(HB_HOST_RANDOM),8))
$(eval $(call hb_host_test,hb_host_d16n_directed,hb_host_d16n,$(HB_HOST_P_D16N),+test=directed,9))
$(eval $(call hb_host_test,hb_host_d16n_random,hb_host_d16n,$(HB_HOST_P_D16N),$(HB_HOST_RANDOM),10))
