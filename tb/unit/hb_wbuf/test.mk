# hb_wbuf: the request queue against a clock-by-clock model of
# doc/hb_bridge.rst (Request queue), at 1, 2 and 8 entries.
HB_WBUF_POST := grep -qE "^TEST PASSED: .* [1-9][0-9]* checks" sim.log

# name, entries, seed
define hb_wbuf_test
TESTS += $(1)
$(1)_TOP    := tb_hb_wbuf
$(1)_SRCS   := tb/unit/hb_wbuf/tb_hb_wbuf.sv
$(1)_BUILD  := hb_wbuf_e$(2)
$(1)_PARAMS := -GENTRIES=$(2)
$(1)_FLIST  := rtl/hb_bridge.f
$(1)_ARGS   := +test=random +ops=20000 +verilator+error+limit+20
$(1)_SEED   := $(3)
$(1)_POST   := $(HB_WBUF_POST)
endef

$(eval $(call hb_wbuf_test,hb_wbuf_e1,1,1))
$(eval $(call hb_wbuf_test,hb_wbuf_e2,2,2))
$(eval $(call hb_wbuf_test,hb_wbuf_e8,8,3))
