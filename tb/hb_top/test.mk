# Top-level bench of hb_bridge: directed cases and random rounds on fixed
# seeds against the reference model of hb_top_pkg, at DATA_W 8, 16 and 32,
# posted (WBUF_DEPTH 2 and 8) and not posted (0); and the system test, where
# ribbon_trace watches the bridge's pins.
HB_TOP_SRCS := tb/common/hbus_host_pkg.sv tb/common/hbus_host_if.sv tb/hb_top/hb_top_pkg.sv \
               tb/hb_top/hb_wb_mem_if.sv tb/hb_top/tb_hb_top.sv
# The test plan's cover points, bound into every hb_bridge of the bench (the
# system test's too, through HB_SYS_SRCS).
HB_TOP_SRCS += tb/hb_top/hb_top_cover.sv
HB_TOP_ARGS := +verilator+error+limit+40
# The bench prints its check count; a run without checks fails here too.
HB_TOP_POST := grep -qE "^TEST PASSED: .* [1-9][0-9]* checks" sim.log

# Build name, parameters (WB_BASE and ERR_VALUE in decimal).
HB_B_d16_b2 :=
HB_B_d8_b0  := -GDATA_W=8 -GADDR_W=1 -GWBUF_DEPTH=0
HB_B_d8_b8  := -GDATA_W=8 -GADDR_W=6 -GWBUF_DEPTH=8 -GWB_BASE=2147483904 -GERR_VALUE=305419896
HB_B_d16_b0 := -GDATA_W=16 -GADDR_W=5 -GWBUF_DEPTH=0 -GWB_BASE=4096
HB_B_d16_b8 := -GDATA_W=16 -GADDR_W=16 -GWBUF_DEPTH=8 -GWB_BASE=4294967040
HB_B_d32_b0 := -GDATA_W=32 -GADDR_W=3 -GWBUF_DEPTH=0 -GERR_VALUE=0
HB_B_d32_b2 := -GDATA_W=32 -GADDR_W=16 -GWBUF_DEPTH=2 -GWB_BASE=1073741824
HB_B_d32_b8 := -GDATA_W=32 -GADDR_W=8 -GWBUF_DEPTH=8

# hb_top_test NAME BUILD TEST SEED [extra plusargs]
define hb_top_test
TESTS += $(1)
$(1)_TOP    := tb_hb_top
$(1)_SRCS   := $(HB_TOP_SRCS)
$(1)_PARAMS := $(HB_B_$(2))
$(1)_BUILD  := hb_top_$(2)
$(1)_ARGS   := +test=$(3) $(HB_TOP_ARGS) $(5)
$(1)_SEED   := $(4)
$(1)_FLIST  := rtl/hb_bridge.f
$(1)_POST   := $(HB_TOP_POST)
endef

# Directed cases on the default build.
$(eval $(call hb_top_test,hb_top_basic,d16_b2,basic,1))
$(eval $(call hb_top_test,hb_top_waits,d16_b2,waits,2))
$(eval $(call hb_top_test,hb_top_errors,d16_b2,errors,3))
$(eval $(call hb_top_test,hb_top_timeout,d16_b2,timeout,4))
$(eval $(call hb_top_test,hb_top_bad,d16_b2,bad,5))
$(eval $(call hb_top_test,hb_top_bad_sat,d16_b2,bad_sat,6))
$(eval $(call hb_top_test,hb_top_queue,d16_b2,queue,7))
$(eval $(call hb_top_test,hb_top_full_end,d16_b2,full_end,8))
$(eval $(call hb_top_test,hb_top_chained,d16_b2,chained,9))
$(eval $(call hb_top_test,hb_top_abandon,d16_b2,abandon,10))
$(eval $(call hb_top_test,hb_top_reset,d16_b2,reset,11))
$(eval $(call hb_top_test,hb_top_issue_abandon,d16_b2,issue_abandon,12))

# Every directed case at the other parameter sets.
$(foreach b,d8_b0 d8_b8 d16_b0 d16_b8 d32_b0 d32_b2 d32_b8,\
  $(eval $(call hb_top_test,hb_top_directed_$(b),$(b),directed,20)))

# Random rounds on fixed seeds at every parameter set.
$(eval $(call hb_top_test,hb_top_random_d16_b2_s1,d16_b2,random,101,+rounds=200))
$(eval $(call hb_top_test,hb_top_random_d16_b2_s2,d16_b2,random,102,+rounds=200))
$(eval $(call hb_top_test,hb_top_random_d8_b0,d8_b0,random,103,+rounds=150))
$(eval $(call hb_top_test,hb_top_random_d8_b8,d8_b8,random,104,+rounds=150))
$(eval $(call hb_top_test,hb_top_random_d16_b0,d16_b0,random,105,+rounds=150))
$(eval $(call hb_top_test,hb_top_random_d16_b8,d16_b8,random,106,+rounds=150))
$(eval $(call hb_top_test,hb_top_random_d32_b0,d32_b0,random,107,+rounds=150))
$(eval $(call hb_top_test,hb_top_random_d32_b2,d32_b2,random,108,+rounds=150))
$(eval $(call hb_top_test,hb_top_random_d32_b8,d32_b8,random,109,+rounds=150))

# System test: the host model drives the bridge and ribbon_trace watches the
# same pins (the bridge's rdy_n included); every record is read back over
# ribbon_trace's Wishbone slave (the master of tb/common).
HB_SYS_SRCS := tb/common/rt_wb_if.sv $(HB_TOP_SRCS)
TESTS += hb_sys
hb_sys_TOP    := tb_hb_top
hb_sys_SRCS   := $(HB_SYS_SRCS)
hb_sys_DEFS   := +define+HB_SYS
hb_sys_BUILD  := hb_sys_d16
hb_sys_ARGS   := +test=sys $(HB_TOP_ARGS)
hb_sys_SEED   := 30
hb_sys_FLIST  := rtl/hb_bridge.f rtl/ribbon_trace.f
hb_sys_POST   := $(HB_TOP_POST)
