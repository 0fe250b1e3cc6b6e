# Release checks, outside the per-landing CI: layout at a parameter set and
# the checks of the synthesized netlist. Work folders are under /tmp, outside
# the repository; what the checks print and keep goes under $(BUILD) (e.g.
# BUILD=build/release).

FLOW_MAKE    = MAKEFLAGS= TMPDIR=/tmp $(MAKE) --no-print-directory -f $$FLOW_HOME/Makefile
REL_OUT      = $(BUILD)
SC_VERILOG   = $(PDK_ROOT)/sky130A/libs.ref/sky130_fd_sc_hd/verilog
SC_MODELS    = $(SC_VERILOG)/primitives.v $(SC_VERILOG)/sky130_fd_sc_hd.v

define need_flow
	$(call need_tool,openroad,$(1))
	$(call need_tool,yosys,$(1))
	@[ -n "$$FLOW_HOME" ] && [ -f "$$FLOW_HOME/Makefile" ] || { echo "$(1): FLOW_HOME is not set" >&2; exit 1; }
endef

# The RTL a run is made on: the commit and any uncommitted change to rtl/.
define rtl_state
	{ echo "commit $$(git rev-parse HEAD)"; git status --porcelain -- rtl flow | sed 's/^/changed /'; \
	  md5sum $(ALL_RTL_SRCS); } > $(1)
endef

# ---------------------------------------------------------------- pnr
# make pnr PNR_SET=default|max [PNR_BLOCK=<block>]: the stock OpenROAD flow, then flow/pnr_report.tcl
# reads the results and fails on an unrouted net, a router DRC or antenna
# violation, negative setup or hold slack at either corner, or constraints
# other than a 20 ns clock with a delay on every port. make pnr-report reads
# a finished run again (PNR_DIR, and PNR_CONFIG for a run on a source copy).
PNR_SET    ?= default
PNR_BLOCK  ?= ribbon_trace
PNR_DIR    ?= /tmp/$(PNR_BLOCK)_pnr
PNR_CONFIG ?= $(CURDIR)/flow/config.mk
PNR_CORES  ?= 4
PNR_OUT     = $(REL_OUT)/pnr_$(PNR_BLOCK)_$(PNR_SET)

.PHONY: pnr pnr-report
pnr:
	$(call need_flow,pnr)
	@mkdir -p $(PNR_DIR) $(PNR_OUT)
	@$(call rtl_state,$(PNR_OUT)/rtl_state.txt)
	@echo "pnr: $(PNR_SET) set, flow in $(PNR_DIR), log $(PNR_OUT)/flow.log"
	@start=$$(date +%s); \
	( cd $(PNR_DIR) && $(FLOW_MAKE) DESIGN_CONFIG=$(PNR_CONFIG) WORK_HOME=$(PNR_DIR) \
	    PNR_SET=$(PNR_SET) PNR_BLOCK=$(PNR_BLOCK) NUM_CORES=$(PNR_CORES) ) > $(PNR_OUT)/flow.log 2>&1 \
	  || { tail -n 30 $(PNR_OUT)/flow.log; echo "pnr: FAILED: the flow stopped, see $(PNR_OUT)/flow.log" >&2; exit 1; }; \
	echo "pnr: flow took $$(( ($$(date +%s) - start + 30) / 60 )) min on $(PNR_CORES) cores"
	@$(MAKE) --no-print-directory pnr-report

pnr-report:
	$(call need_flow,pnr)
	@mkdir -p $(PNR_OUT)
	@logs=$(PNR_DIR)/logs/sky130hd/$(PNR_BLOCK)/$(PNR_SET); \
	[ -d $$logs ] || { echo "pnr: FAILED: no run of the $(PNR_SET) set in $(PNR_DIR)" >&2; exit 1; }; \
	rc=0; ( cd $(PNR_OUT) && RT_PNR_LOGS=$$logs RT_PNR_REPORTS=$(PNR_DIR)/reports/sky130hd/$(PNR_BLOCK)/$(PNR_SET) $(FLOW_MAKE) DESIGN_CONFIG=$(PNR_CONFIG) WORK_HOME=$(PNR_DIR) \
	    PNR_SET=$(PNR_SET) PNR_BLOCK=$(PNR_BLOCK) NUM_CORES=$(PNR_CORES) LOG_DIR=$(abspath $(PNR_OUT)) REPORTS_DIR=$(abspath $(PNR_OUT)) \
	    OBJECTS_DIR=$(abspath $(PNR_OUT)) RUN_SCRIPT=$(CURDIR)/flow/pnr_report.tcl \
	    RUN_LOG_NAME_STEM=report run ) > $(PNR_OUT)/report_run.log 2>&1 || rc=$$?; \
	grep '^pnr: ' $(PNR_OUT)/report_run.log || true; \
	if [ $$rc -ne 0 ] || ! grep -q '^pnr: PASSED$$' $(PNR_OUT)/report_run.log \
	   || grep -q '^pnr: FAILED' $(PNR_OUT)/report_run.log; then \
	  tail -n 20 $(PNR_OUT)/report_run.log; echo "pnr: FAILED ($(PNR_SET) set)" >&2; exit 1; fi

# ---------------------------------------------------------------- gls
# make gls [GLS_BLOCK=<block>]: the flow's synthesis step
# alone, at the default parameter set, in GLS_DIR (or the netlist GLS_NETLIST
# names), then with the kit's cell models (a) the block's top-level bench,
# built with its gate-level define in Verilator, runs GLS_TEST on the netlist,
# and (b) the block's reset bench in Icarus starts it from unknown values (every
# flop and the data pins), holds reset, checks that every reset or control
# output is known from the last reset clock on and runs bus traffic on it.
# A synthesized netlist has no parameters and none of the RTL's internal
# signals: the define swaps the bench's parameterised DUT for the netlist's
# module, only a test at the default set can run on it, and the cover points
# (bound to internal signals) are left out; a netlist's coverage is not
# measured.
#   ribbon_trace  RT_GATE_LEVEL, top_nominal, tb/gls/tb_gls_reset.sv,
#                 results in $(BUILD)/gls
#   hb_bridge     HB_GATE_LEVEL, hb_top_random_d16_b2_s1 (200 random rounds
#                 with resets in operation), tb/gls/tb_gls_hb_reset.sv,
#                 results in $(BUILD)/gls_hb_bridge
# Verilator 5.052 at -O2 gives wrong read data on the ribbon_trace netlist
# with the kit's cell models, where -O0 and the Liberty functions of the same
# cells agree with the RTL: both netlists are built at -O0.
GLS_BLOCK ?= ribbon_trace
GLS_DIR   ?= /tmp/$(GLS_BLOCK)_gls
GLS_NETLIST ?=

# Per block: the test, the define that selects the netlist, the bench
# sources, the reset bench (file tb/gls/NAME.sv, top NAME) and the results
# folder under $(BUILD).
gls_ribbon_trace_TEST  = top_nominal
gls_ribbon_trace_DEF   = RT_GATE_LEVEL
gls_ribbon_trace_SRCS  = $(filter-out tb/top/rt_top_cover.sv,$(TOP_SRCS))
gls_ribbon_trace_RESET = tb_gls_reset
gls_ribbon_trace_OUT   = gls
gls_hb_bridge_TEST     = hb_top_random_d16_b2_s1
gls_hb_bridge_DEF      = HB_GATE_LEVEL
gls_hb_bridge_SRCS     = $(filter-out tb/hb_top/hb_top_cover.sv,$(HB_TOP_SRCS))
gls_hb_bridge_RESET    = tb_gls_hb_reset
gls_hb_bridge_OUT      = gls_hb_bridge
gls_ot_trip_TEST       = ot_top_random_def_s1
gls_ot_trip_DEF        = OT_GATE_LEVEL
gls_ot_trip_SRCS       = $(filter-out tb/ot_top/ot_top_cover.sv,$(OT_TOP_SRCS))
gls_ot_trip_RESET      = tb_gls_ot_reset
gls_ot_trip_OUT        = gls_ot_trip
gls_pw_pwm_TEST        = pw_top_random_def_s1
gls_pw_pwm_DEF         = PW_GATE_LEVEL
gls_pw_pwm_SRCS        = $(filter-out tb/pw_top/pw_top_cover.sv,$(PW_TOP_SRCS))
gls_pw_pwm_RESET       = tb_gls_pw_reset
gls_pw_pwm_OUT         = gls_pw_pwm
gls_as_adc_seq_TEST    = as_top_random_d
gls_as_adc_seq_DEF     = AS_GATE_LEVEL
gls_as_adc_seq_SRCS    = $(filter-out tb/as_top/as_top_cover.sv,$(AS_TOP_SRCS))
gls_as_adc_seq_RESET   = tb_gls_as_reset
gls_as_adc_seq_OUT     = gls_as_adc_seq
# ud_port: the burst target (a 256-word read and a WR_WORDS write back to
# back, 1.5 million clocks); the random rounds' 4.9 million clocks ran past
# the 3600 s guard on the netlist.
gls_ud_port_TEST       = ud_top_burst
gls_ud_port_DEF        = UD_GATE_LEVEL
gls_ud_port_SRCS       = $(filter-out tb/ud_top/ud_top_cover.sv,$(UD_TOP_SRCS))
gls_ud_port_RESET      = tb_gls_ud_reset
gls_ud_port_OUT        = gls_ud_port

GLS_TEST  ?= $(gls_$(GLS_BLOCK)_TEST)
GLS_TB     = $($(GLS_TEST)_TOP)
GLS_SRCS   = $(gls_$(GLS_BLOCK)_SRCS)
GLS_RESET  = $(gls_$(GLS_BLOCK)_RESET)
GLS_OUT    = $(REL_OUT)/$(gls_$(GLS_BLOCK)_OUT)
GLS_SYNTH  = $(GLS_DIR)/results/sky130hd/$(GLS_BLOCK)/default/1_2_yosys.v
gls_netlist = $(if $(GLS_NETLIST),$(GLS_NETLIST),$(GLS_SYNTH))
GLS_VFLAGS = $(filter-out -O2,$(SIM_VFLAGS)) -O0
# A run passes on exit code 0 and a TEST PASSED line with no error, assertion
# or TEST FAILED line; a missing log or exit code is a failure.
gls_pass = [ "$$(cat $(1)/exit_code)" = 0 ] && grep -q '^TEST PASSED' $(1)/sim.log \
  && ! grep -qE '%Error|%Fatal|Assertion failed|^TEST FAILED|ERROR' $(1)/sim.log
# The test's own pass check (its NAME_POST), in its run folder.
gls_post = $(if $($(GLS_TEST)_POST),&& { ( $($(GLS_TEST)_POST) ) > post.log 2>&1; })

.PHONY: gls
gls:
	$(call need_tool,$(VERILATOR),gls)
	$(call need_tool,iverilog,gls)
	$(call need_tool,vvp,gls)
	@[ -n "$(GLS_RESET)" ] || { echo "gls: FAILED: no gate-level checks for block $(GLS_BLOCK)" >&2; exit 1; }
	@[ -n "$(GLS_SRCS)" ] && [ -n "$(GLS_TB)" ] && [ -n "$($(GLS_TEST)_ARGS)" ] || { echo "gls: FAILED: no test $(GLS_TEST)" >&2; exit 1; }
	@[ -z "$(strip $($(GLS_TEST)_PARAMS))" ] || { echo "gls: FAILED: $(GLS_TEST) is not at the default set the netlist is" >&2; exit 1; }
	@[ -f tb/gls/$(GLS_RESET).sv ] || { echo "gls: FAILED: no tb/gls/$(GLS_RESET).sv" >&2; exit 1; }
	@for f in $(SC_MODELS); do [ -f $$f ] || { echo "gls: FAILED: no $$f" >&2; exit 1; }; done
	@rm -rf $(GLS_OUT) && mkdir -p $(GLS_OUT)/top $(GLS_OUT)/reset
	@$(call rtl_state,$(GLS_OUT)/rtl_state.txt)
ifeq ($(GLS_NETLIST),)
	$(call need_flow,gls)
	@echo "gls: synthesis of $(GLS_BLOCK), default set, in $(GLS_DIR)"
	@rm -rf $(GLS_DIR) && mkdir -p $(GLS_DIR)
	@start=$$(date +%s); \
	( cd $(GLS_DIR) && $(FLOW_MAKE) DESIGN_CONFIG=$(CURDIR)/flow/config.mk WORK_HOME=$(GLS_DIR) \
	    PNR_SET=default PNR_BLOCK=$(GLS_BLOCK) synth ) > $(GLS_OUT)/synth.log 2>&1 \
	  || { tail -n 30 $(GLS_OUT)/synth.log; echo "gls: FAILED: synthesis stopped" >&2; exit 1; }; \
	echo "gls: synthesis took $$(( $$(date +%s) - start )) s"
endif
	@[ -s $(gls_netlist) ] || { echo "gls: FAILED: no netlist $(gls_netlist)" >&2; exit 1; }
	@grep -qE '^module $(GLS_BLOCK) ?\(' $(gls_netlist) || { echo "gls: FAILED: no module $(GLS_BLOCK) in $(gls_netlist)" >&2; exit 1; }
	@echo "gls: netlist $(gls_netlist), $$(grep -c 'sky130_fd_sc_hd__' $(gls_netlist)) cell instances"
	@echo "gls: (a) $(GLS_TEST) on the netlist in Verilator"
	@start=$$(date +%s); \
	$(VERILATOR) $(GLS_VFLAGS) --Mdir $(GLS_OUT)/top/obj -o V$(GLS_TB) --top-module $(GLS_TB) \
	  +define+$(gls_$(GLS_BLOCK)_DEF) +define+FUNCTIONAL +define+UNIT_DELAY= \
	  $(SC_MODELS) $(gls_netlist) $(GLS_SRCS) > $(GLS_OUT)/top/build.log 2>&1 \
	  || { tail -n 30 $(GLS_OUT)/top/build.log; echo "gls: FAILED: Verilator build" >&2; exit 1; }; \
	echo "gls: build took $$(( $$(date +%s) - start )) s"
	@start=$$(date +%s); cd $(GLS_OUT)/top && { rc=0; timeout 3600 ./obj/V$(GLS_TB) \
	  +verilator+seed+$($(GLS_TEST)_SEED) +verilator+rand+reset+2 +seed=$($(GLS_TEST)_SEED) \
	  $($(GLS_TEST)_ARGS) > sim.log 2>&1 || rc=$$?; echo $$rc > exit_code; }; \
	grep -E '^(checks|TEST|TARGET)' sim.log || true; \
	echo "gls: simulation took $$(( $$(date +%s) - start )) s"; \
	if $(call gls_pass,.) $(gls_post); then echo "gls: (a) PASSED"; \
	else tail -n 20 sim.log; echo "gls: FAILED: $(GLS_TEST) on the netlist" >&2; exit 1; fi
	@echo "gls: (b) reset from unknown values in Icarus"
	@iverilog -g2012 -o $(GLS_OUT)/reset/$(GLS_RESET).vvp -s $(GLS_RESET) -DFUNCTIONAL '-DUNIT_DELAY=#1' \
	  $(SC_MODELS) $(gls_netlist) tb/gls/$(GLS_RESET).sv > $(GLS_OUT)/reset/build.log 2>&1 \
	  || { tail -n 30 $(GLS_OUT)/reset/build.log; echo "gls: FAILED: Icarus build" >&2; exit 1; }
	@start=$$(date +%s); cd $(GLS_OUT)/reset && { rc=0; timeout 1800 vvp -n $(GLS_RESET).vvp \
	  > sim.log 2>&1 || rc=$$?; echo $$rc > exit_code; }; \
	grep -E '^(checks|TEST)' sim.log || true; \
	echo "gls: simulation took $$(( $$(date +%s) - start )) s"; \
	if $(call gls_pass,.); then echo "gls: (b) PASSED"; \
	else grep -m 20 ERROR sim.log || true; tail -n 5 sim.log; echo "gls: FAILED: reset from unknown values" >&2; exit 1; fi
	@echo "gls: PASSED"
