# ribbon-trace build: lint, test and elab. Tests register themselves in
# tb/**/test.mk fragments (see README.md, Tests).
SHELL := /bin/bash
.SHELLFLAGS := -eo pipefail -c
.DEFAULT_GOAL := all

RTL_F     := rtl/ribbon_trace.f
RTL_SRCS  := $(shell cat $(RTL_F))
TB_SRCS   := $(shell find tb -name '*.sv' -o -name '*.svh' | sort)
BUILD     := build
VERILATOR ?= verilator
YOSYS     ?= yosys
SLANG     ?= slang
VERIBLE_FORMAT ?= verible-verilog-format
JOBS      ?= $(shell nproc)

# Parameter sets for lint and elab: default, narrowest, widest.
PARAMSETS := default min max
default_G :=
min_G     := DATA_W=8 ADDR_W=1 DEPTH=16 TS_W=8 TCNT_W=4
max_G     := DATA_W=32 ADDR_W=16 DEPTH=128 TS_W=24 TCNT_W=12

.PHONY: all lint test elab tools-lint tools-test tools-elab clean

all: lint elab formal test

define need_tool
	@command -v $(1) >/dev/null || { echo "error: $(1) not found; $(2) cannot run" >&2; exit 1; }
endef

# ---------------------------------------------------------------- lint
tools-lint:
	$(call need_tool,$(VERILATOR),lint)
	$(call need_tool,$(SLANG),lint)
	$(call need_tool,$(VERIBLE_FORMAT),lint)

lint: tools-lint
	@for p in $(PARAMSETS); do \
	  g=""; case $$p in min) g="$(foreach x,$(min_G),-G$(x))";; max) g="$(foreach x,$(max_G),-G$(x))";; esac; \
	  echo "lint: verilator -Wall ($$p)"; \
	  $(VERILATOR) --lint-only -Wall rtl/lint_waivers.vlt -f $(RTL_F) --top-module ribbon_trace $$g; \
	  echo "lint: slang ($$p)"; \
	  $(SLANG) -q --error-limit=0 -Wextra -f $(RTL_F) --top ribbon_trace $$g; \
	done
	@echo "lint: verible format check"
	@$(VERIBLE_FORMAT) --verify --inplace $(RTL_SRCS) $(TB_SRCS) $(wildcard formal/*.sv) >/dev/null
	@echo "lint: passed"

# ---------------------------------------------------------------- elab
tools-elab:
	$(call need_tool,$(YOSYS),elab)

elab: tools-elab
	@mkdir -p $(BUILD)/elab
	@for p in $(PARAMSETS); do \
	  g=""; case $$p in min) g="$(foreach x,$(min_G),-G $(x))";; max) g="$(foreach x,$(max_G),-G $(x))";; esac; \
	  echo "elab: yosys ($$p)"; \
	  TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/$$p.log -p "read_slang -DSYNTHESIS -f $(RTL_F) --top ribbon_trace $$g; tcl flow/elab.tcl" \
	    || { echo "elab: FAILED ($$p), see $(BUILD)/elab/$$p.log" >&2; exit 1; }; \
	done
	@echo "elab: passed"

# ---------------------------------------------------------------- test
# Each fragment appends NAME to TESTS and sets NAME_TOP, NAME_SRCS (testbench
# files; the RTL file list is always added), and optionally NAME_PARAMS
# (-Gname=value), NAME_DEFS (+define+...), NAME_ARGS (plusargs), NAME_SEED,
# NAME_BUILD (share a build with other tests of the same top and parameters),
# NAME_TRACE (1: build with --trace for a VCD), NAME_POST (a command run after
# a passing simulation, in the test's run folder; it must exit 0) and
# NAME_XFAIL (a known failure, with its reason; it runs, is reported and does
# not fail the target).
TESTS :=
include $(sort $(shell find tb -name test.mk))

VFLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
          --x-initial unique --x-assign unique -O2 -CFLAGS -O1 --build-jobs 2

# One build rule per build folder, however many tests share it.
DEFINED_BUILDS :=
define test_rules
$(1)_BUILD ?= $(1)
$(1)_SEED  ?= 1
ifeq ($$(filter $$($(1)_BUILD),$$(DEFINED_BUILDS)),)
DEFINED_BUILDS += $$($(1)_BUILD)
$(BUILD)/test/bin/$$($(1)_BUILD)/V$$($(1)_TOP): $$($(1)_SRCS) $(RTL_SRCS)
	@mkdir -p $$(@D)
	@echo "build: $$($(1)_BUILD)"
	@$(VERILATOR) $(VFLAGS) $$(if $$($(1)_TRACE),--trace) --Mdir $$(@D) -o V$$($(1)_TOP) \
	  --top-module $$($(1)_TOP) $$($(1)_PARAMS) $$($(1)_DEFS) \
	  -f $(RTL_F) $$($(1)_SRCS) > $$(@D)/build.log 2>&1 || { cat $$(@D)/build.log; exit 1; }
endif
$(BUILD)/test/run/$(1)/result: $(BUILD)/test/bin/$$($(1)_BUILD)/V$$($(1)_TOP)
	@mkdir -p $$(@D)
	@cd $$(@D) && { rc=0; timeout 600 $(CURDIR)/$$< +verilator+seed+$$($(1)_SEED) +verilator+rand+reset+2 \
	    +seed=$$($(1)_SEED) $$($(1)_ARGS) > sim.log 2>&1 || rc=$$$$?; echo $$$$rc > exit_code; }
	@cd $$(@D) && if [ "$$$$(cat exit_code)" = 0 ] && grep -q '^TEST PASSED' sim.log \
	    && ! grep -qE '%Error|%Fatal|Assertion failed|^TEST FAILED' sim.log \
	    $$(if $$($(1)_POST),&& { ( $$($(1)_POST) ) > post.log 2>&1; }); \
	  then echo PASS > result; else echo FAIL > result; fi
	@if [ "$$$$(cat $$@)" = PASS ]; then echo "PASS  $(1)"; \
	 elif [ -n '$$($(1)_XFAIL)' ]; then echo "XFAIL $(1): $$($(1)_XFAIL)"; \
	 else echo "FAIL  $(1) (see $$(@D))"; tail -n 20 $$(@D)/sim.log; fi
endef
$(foreach t,$(TESTS),$(eval $(call test_rules,$(t))))

RESULTS := $(foreach t,$(TESTS),$(BUILD)/test/run/$(t)/result)
XFAIL_TESTS := $(foreach t,$(TESTS),$(if $($(t)_XFAIL),$(t)))

tools-test:
	$(call need_tool,$(VERILATOR),test)
	$(call need_tool,sigrok-cli,test)

# Results are always rerun: remove stale ones first.
test: tools-test
	@rm -rf $(BUILD)/test/run
	@[ -n "$(TESTS)" ] || { echo "test: no tests registered" >&2; exit 1; }
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(RESULTS) || true
	@pass=0; fail=0; xfail=0; \
	for t in $(TESTS); do \
	  r=$$(cat $(BUILD)/test/run/$$t/result 2>/dev/null || echo FAIL); \
	  if [ "$$r" = PASS ]; then pass=$$((pass+1)); \
	  else case " $(XFAIL_TESTS) " in *" $$t "*) xfail=$$((xfail+1));; *) fail=$$((fail+1));; esac; fi; \
	done; \
	echo "test: $$xfail known failure(s), listed in README.md"; \
	echo "test: $$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]

# Run one test: make run-NAME
run-%:
	@rm -f $(BUILD)/test/run/$*/result
	@$(MAKE) --no-print-directory $(BUILD)/test/run/$*/result
	@grep -q PASS $(BUILD)/test/run/$*/result

clean:
	rm -rf $(BUILD)

# ---------------------------------------------------------------- formal
include formal/formal.mk

# ---------------------------------------------------------------- pnr
# Layout with the stock OpenROAD flow, outside the per-landing CI. The work
# folder is outside the repository; the recipe then reads the flow's metrics
# and fails on an unrouted net, a DRC or antenna violation or negative slack.
PNR_DIR ?= /tmp/ribbon_trace_pnr
.PHONY: pnr
pnr:
	$(call need_tool,openroad,pnr)
	@[ -n "$$FLOW_HOME" ] || { echo "pnr: FLOW_HOME is not set" >&2; exit 1; }
	@mkdir -p $(PNR_DIR)
	cd $(PNR_DIR) && TMPDIR=/tmp $(MAKE) -f $$FLOW_HOME/Makefile DESIGN_CONFIG=$(CURDIR)/flow/config.mk \
	  WORK_HOME=$(PNR_DIR) NUM_CORES=$(JOBS)
	@logs=$(PNR_DIR)/logs/sky130hd/ribbon_trace/base; \
	get() { sed -n "s/.*\"$$1\": *\([-0-9.e+]*\).*/\1/p" $$logs/$$2 | tail -n 1; }; \
	nets=$$(get globalroute__route__net 5_1_grt.json); \
	routed=$$(get detailedroute__route__net 5_2_route.json); \
	drc=$$(get detailedroute__route__drc_errors 5_2_route.json); \
	ant=$$(get detailedroute__antenna__violating__nets 5_2_route.json); \
	setup=$$(get finish__timing__setup__ws 6_report.json); \
	hold=$$(get finish__timing__hold__ws 6_report.json); \
	echo "pnr: nets routed $$routed of $$nets, router DRC $$drc, antenna nets $$ant, worst setup slack $$setup ns, worst hold slack $$hold ns (slow and fast corners)"; \
	[ -n "$$nets" ] && [ "$$routed" = "$$nets" ] \
	  && [ -n "$$drc" ] && [ -n "$$ant" ] && [ -n "$$setup" ] && [ -n "$$hold" ] && [ "$$drc" = 0 ] && [ "$$ant" = 0 ] \
	  && awk "BEGIN { exit !($$setup >= 0 && $$hold >= 0) }" || { echo "pnr: FAILED" >&2; exit 1; }
