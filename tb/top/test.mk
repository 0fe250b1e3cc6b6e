# Top-level bench of ribbon_trace: directed cases, random rounds on fixed
# seeds and the target measurements, on nine builds (DEPTH 16 / 64 / 128 x
# DATA_W 8 / 16 / 32); the default build is traced for the sigrok check.
TOP_SRCS := tb/top/rt_top_trace.vlt tb/common/rt_wb_if.sv tb/common/rt_wb_checker.sv \
            tb/common/hbus_host_pkg.sv tb/common/hbus_host_if.sv tb/top/rt_top_pkg.sv \
            tb/top/rt_ctl_if.sv tb/top/rt_target_if.sv tb/top/rt_trip_if.sv \
            tb/top/rt_top_env_pkg.sv tb/top/rt_pin_probe.sv tb/top/tb_top.sv
TOP_SRCS += tb/top/rt_top_cover.sv
TOP_ARGS := +verilator+error+limit+50

# Build name, parameters.
TOP_B_d16_w8   := -GDEPTH=16 -GDATA_W=8 -GADDR_W=1 -GTS_W=8 -GTCNT_W=4
TOP_B_d16_w16  := -GDEPTH=16 -GDATA_W=16 -GADDR_W=3 -GTS_W=10 -GTCNT_W=6
TOP_B_d16_w32  := -GDEPTH=16 -GDATA_W=32 -GADDR_W=8 -GTS_W=12 -GTCNT_W=5
TOP_B_d64_w8   := -GDEPTH=64 -GDATA_W=8 -GADDR_W=6 -GTS_W=9 -GTCNT_W=7
TOP_B_d64_w16  :=
TOP_B_d64_w32  := -GDEPTH=64 -GDATA_W=32 -GADDR_W=16 -GTS_W=20 -GTCNT_W=10
TOP_B_d128_w8  := -GDEPTH=128 -GDATA_W=8 -GADDR_W=2 -GTS_W=14 -GTCNT_W=8
TOP_B_d128_w16 := -GDEPTH=128 -GDATA_W=16 -GADDR_W=12 -GTS_W=16 -GTCNT_W=9
TOP_B_d128_w32 := -GDEPTH=128 -GDATA_W=32 -GADDR_W=16 -GTS_W=24 -GTCNT_W=12

# top_test NAME BUILD TEST SEED [extra plusargs]
define top_test
TESTS += $(1)
$(1)_TOP    := tb_top
$(1)_SRCS   := $(TOP_SRCS)
$(1)_PARAMS := $(TOP_B_$(2))
$(1)_BUILD  := top_$(2)
$(1)_ARGS   := +test=$(3) $(TOP_ARGS) $(5)
$(1)_SEED   := $(4)
$(1)_TRACE  := $(if $(filter d64_w8 d64_w16 d64_w32,$(2)),1)
endef

# Directed cases on the default build.
$(eval $(call top_test,top_nominal,d64_w16,nominal,101))
$(eval $(call top_test,top_viol_each,d64_w16,viol_each,102))
$(eval $(call top_test,top_trig_sources,d64_w16,trig_sources,103))
$(eval $(call top_test,top_pretrig,d64_w16,pretrig,104))
$(eval $(call top_test,top_timeout,d64_w16,timeout,105))
# Chip select released under a write strobe held after a ready timeout:
# RESYNC ends there and the strobe opens NO_CS cycles from IDLE.
$(eval $(call top_test,top_resync_cs,d64_w16,resync_cs,120))
$(eval $(call top_test,top_trip_pulse,d64_w16,trip_pulse,106))
$(eval $(call top_test,top_reset_capture,d64_w16,reset_capture,107))
$(eval $(call top_test,top_wb_err,d64_w16,wb_err,108))
$(eval $(call top_test,top_stop_pre,d64_w16,stop_pre,109))
$(eval $(call top_test,top_rearm,d64_w16,rearm,110))
$(eval $(call top_test,top_limits,d64_w16,limits,111))
# Release 2: data compare by byte lane, sequence trigger, post-trigger stop count.
$(eval $(call top_test,top_byte_lane,d64_w16,byte_lane,116))
$(eval $(call top_test,top_seq,d64_w16,seq,117))
$(eval $(call top_test,top_post,d64_w16,post,118))
# The lock rule with back-to-back Wishbone requests: a locked write decided in
# the ARM pulse clock, just before it and while capturing.
$(eval $(call top_test,top_arm_lock_b2b,d64_w16,arm_lock_b2b,119))
# TS_WRAP needs a short timestamp: the TS_W 8 build.
$(eval $(call top_test,top_ts_wrap,d16_w8,ts_wrap,112))
# Every directed case again at the narrowest and the widest parameters.
$(eval $(call top_test,top_directed_d16_w8,d16_w8,directed,113))
$(eval $(call top_test,top_directed_d128_w32,d128_w32,directed,114))

# sigrok second opinion on the traced DEPTH 64 builds, at DATA_W 16 (the
# default set), 8 and 32; the script decodes eight data lines a run, one run
# per byte lane.
$(eval $(call top_test,top_sigrok,d64_w16,sigrok,115))
top_sigrok_POST := bash $(CURDIR)/tb/top/sigrok_cmp.sh bus.vcd rec_writes.txt 16
$(eval $(call top_test,top_sigrok_w8,d64_w8,sigrok,131))
top_sigrok_w8_POST := bash $(CURDIR)/tb/top/sigrok_cmp.sh bus.vcd rec_writes.txt 8
$(eval $(call top_test,top_sigrok_w32,d64_w32,sigrok,132))
top_sigrok_w32_POST := bash $(CURDIR)/tb/top/sigrok_cmp.sh bus.vcd rec_writes.txt 32

# Random rounds on fixed seeds.
$(eval $(call top_test,top_random_d64_w16,d64_w16,random,201,+rounds=200))
$(eval $(call top_test,top_random_d16_w8,d16_w8,random,202,+rounds=200))
$(eval $(call top_test,top_random_d16_w16,d16_w16,random,203,+rounds=150))
$(eval $(call top_test,top_random_d16_w32,d16_w32,random,204,+rounds=150))
$(eval $(call top_test,top_random_d64_w8,d64_w8,random,205,+rounds=150))
$(eval $(call top_test,top_random_d64_w32,d64_w32,random,206,+rounds=150))
$(eval $(call top_test,top_random_d128_w8,d128_w8,random,207,+rounds=100))
$(eval $(call top_test,top_random_d128_w16,d128_w16,random,208,+rounds=100))
$(eval $(call top_test,top_random_d128_w32,d128_w32,random,209,+rounds=100))

# Target measurements at every DEPTH x DATA_W, at the limits 2, 2, 4, 2 and
# timeout 5, at the requirements' defaults and at the largest limits; again
# with sequence mode on and with the post-trigger stop count enabled.
TOP_BUILDS := d16_w8 d16_w16 d16_w32 d64_w8 d64_w16 d64_w32 d128_w8 d128_w16 d128_w32
TOP_TARGET_ARGS := +max_clocks=20000000
$(foreach b,$(TOP_BUILDS),\
  $(eval $(call top_test,top_target_$(b),$(b),target,300,$(TOP_TARGET_ARGS))))
$(foreach b,$(TOP_BUILDS),\
  $(eval $(call top_test,top_target_seq_$(b),$(b),target,301,$(TOP_TARGET_ARGS) +seq)))
$(foreach b,$(TOP_BUILDS),\
  $(eval $(call top_test,top_target_post_$(b),$(b),target,302,$(TOP_TARGET_ARGS) +post)))
