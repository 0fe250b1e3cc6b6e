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
# make pnr PNR_SET=default|max [PNR_BLOCK=ribbon_trace|hb_bridge]: the stock OpenROAD flow, then flow/pnr_report.tcl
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
# make gls: the flow's synthesis step alone, at the default parameter set, in
# GLS_DIR (or the netlist GLS_NETLIST names), then with the kit's cell models
# (a) the top-level bench built with RT_GATE_LEVEL in Verilator runs
# GLS_TEST (top_nominal) on the netlist, and (b) tb/gls/tb_gls_reset.sv in
# Icarus starts it from unknown values, holds reset and checks that every
# output is known from the last reset clock on.
GLS_DIR  ?= /tmp/ribbon_trace_gls
GLS_TEST ?= top_nominal
GLS_OUT   = $(REL_OUT)/gls
GLS_SYNTH = $(GLS_DIR)/results/sky130hd/ribbon_trace/default/1_2_yosys.v
GLS_NETLIST ?=
gls_netlist = $(if $(GLS_NETLIST),$(GLS_NETLIST),$(GLS_SYNTH))
# The cover points bind to the RTL's internal signals, which a netlist does
# not have; coverage of a netlist is not measured. Verilator 5.052 at -O2
# gives wrong read data on this netlist with the kit's cell models, where -O0
# and the Liberty functions of the same cells agree with the RTL: build at -O0.
GLS_SRCS   = $(filter-out tb/top/rt_top_cover.sv,$(TOP_SRCS))
GLS_VFLAGS = $(filter-out -O2,$(SIM_VFLAGS)) -O0
gls_pass = [ "$$(cat $(1)/exit_code)" = 0 ] && grep -q '^TEST PASSED' $(1)/sim.log \
  && ! grep -qE '%Error|%Fatal|Assertion failed|^TEST FAILED|ERROR' $(1)/sim.log

.PHONY: gls
gls:
	$(call need_tool,$(VERILATOR),gls)
	$(call need_tool,iverilog,gls)
	$(call need_tool,vvp,gls)
	@[ -n "$(TOP_SRCS)" ] && [ -n "$($(GLS_TEST)_ARGS)" ] || { echo "gls: FAILED: no test $(GLS_TEST)" >&2; exit 1; }
	@for f in $(SC_MODELS); do [ -f $$f ] || { echo "gls: FAILED: no $$f" >&2; exit 1; }; done
	@rm -rf $(GLS_OUT) && mkdir -p $(GLS_OUT)/top $(GLS_OUT)/reset
	@$(call rtl_state,$(GLS_OUT)/rtl_state.txt)
ifeq ($(GLS_NETLIST),)
	$(call need_flow,gls)
	@echo "gls: synthesis of the default set in $(GLS_DIR)"
	@rm -rf $(GLS_DIR) && mkdir -p $(GLS_DIR)
	@start=$$(date +%s); \
	( cd $(GLS_DIR) && $(FLOW_MAKE) DESIGN_CONFIG=$(CURDIR)/flow/config.mk WORK_HOME=$(GLS_DIR) \
	    PNR_SET=default synth ) > $(GLS_OUT)/synth.log 2>&1 \
	  || { tail -n 30 $(GLS_OUT)/synth.log; echo "gls: FAILED: synthesis stopped" >&2; exit 1; }; \
	echo "gls: synthesis took $$(( $$(date +%s) - start )) s"
endif
	@[ -s $(gls_netlist) ] || { echo "gls: FAILED: no netlist $(gls_netlist)" >&2; exit 1; }
	@grep -q '^module ribbon_trace' $(gls_netlist) || { echo "gls: FAILED: no module ribbon_trace in $(gls_netlist)" >&2; exit 1; }
	@echo "gls: netlist $(gls_netlist), $$(grep -c 'sky130_fd_sc_hd__' $(gls_netlist)) cell instances"
	@echo "gls: (a) $(GLS_TEST) on the netlist in Verilator"
	@start=$$(date +%s); \
	$(VERILATOR) $(GLS_VFLAGS) --Mdir $(GLS_OUT)/top/obj -o Vtb_top --top-module tb_top \
	  +define+RT_GATE_LEVEL +define+FUNCTIONAL +define+UNIT_DELAY= \
	  $(SC_MODELS) $(gls_netlist) $(GLS_SRCS) > $(GLS_OUT)/top/build.log 2>&1 \
	  || { tail -n 30 $(GLS_OUT)/top/build.log; echo "gls: FAILED: Verilator build" >&2; exit 1; }; \
	echo "gls: build took $$(( $$(date +%s) - start )) s"
	@start=$$(date +%s); cd $(GLS_OUT)/top && { rc=0; timeout 3600 ./obj/Vtb_top \
	  +verilator+seed+$($(GLS_TEST)_SEED) +verilator+rand+reset+2 +seed=$($(GLS_TEST)_SEED) \
	  $($(GLS_TEST)_ARGS) > sim.log 2>&1 || rc=$$?; echo $$rc > exit_code; }; \
	grep -E '^(checks|TEST|TARGET)' sim.log || true; \
	echo "gls: simulation took $$(( $$(date +%s) - start )) s"; \
	if $(call gls_pass,.); then echo "gls: (a) PASSED"; \
	else tail -n 20 sim.log; echo "gls: FAILED: $(GLS_TEST) on the netlist" >&2; exit 1; fi
	@echo "gls: (b) reset from unknown values in Icarus"
	@iverilog -g2012 -o $(GLS_OUT)/reset/tb_gls_reset.vvp -s tb_gls_reset -DFUNCTIONAL '-DUNIT_DELAY=#1' \
	  $(SC_MODELS) $(gls_netlist) tb/gls/tb_gls_reset.sv > $(GLS_OUT)/reset/build.log 2>&1 \
	  || { tail -n 30 $(GLS_OUT)/reset/build.log; echo "gls: FAILED: Icarus build" >&2; exit 1; }
	@start=$$(date +%s); cd $(GLS_OUT)/reset && { rc=0; timeout 1800 vvp -n tb_gls_reset.vvp \
	  > sim.log 2>&1 || rc=$$?; echo $$rc > exit_code; }; \
	grep -E '^(checks|TEST)' sim.log || true; \
	echo "gls: simulation took $$(( $$(date +%s) - start )) s"; \
	if $(call gls_pass,.); then echo "gls: (b) PASSED"; \
	else grep -m 20 ERROR sim.log; tail -n 5 sim.log; echo "gls: FAILED: reset from unknown values" >&2; exit 1; fi
	@echo "gls: PASSED"
