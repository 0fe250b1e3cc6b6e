# ribbon-trace build: lint, elab, formal, test, coverage, mutants, and the
# release checks. Tests register themselves in tb/**/test.mk fragments (see
# README.md, Tests).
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

# Blocks: each has a top module NAME, a file list rtl/NAME.f and parameter
# sets NAME_SETS for lint and elab; set S overrides NAME_S_G (name=value).
BLOCKS := ribbon_trace
ribbon_trace_SETS  := default min max
ribbon_trace_min_G := DATA_W=8 ADDR_W=1 DEPTH=16 TS_W=8 TCNT_W=4
ribbon_trace_max_G := DATA_W=32 ADDR_W=16 DEPTH=128 TS_W=24 TCNT_W=12
BLOCKS += hb_bridge
hb_bridge_SETS  := default min max
hb_bridge_min_G := DATA_W=8 ADDR_W=1 WBUF_DEPTH=0
hb_bridge_max_G := DATA_W=32 ADDR_W=16 WBUF_DEPTH=8
# The drive blocks (doc/pw_pwm.rst, doc/ot_trip.rst, doc/ud_port.rst,
# doc/as_adc_seq.rst); each set names its parameters in its specification.
BLOCKS += pw_pwm
pw_pwm_SETS  := default min max
pw_pwm_min_G := CNT_W=8 DT_W=10
pw_pwm_max_G := CNT_W=16 DT_W=16
BLOCKS += ot_trip
ot_trip_SETS  := default min max
ot_trip_min_G := N_CH=1 BLANK_N=1
ot_trip_max_G := N_CH=8 BLANK_N=8
BLOCKS += ud_port
ud_port_SETS  := default min max
ud_port_min_G := CLK_DIV=16 WR_WORDS=1 RX_DEPTH=14 TX_DEPTH=2 WB_TIMEOUT=1 GAP_BITS=2
ud_port_max_G := CLK_DIV=65535 WR_WORDS=32 RX_DEPTH=256 TX_DEPTH=64 WB_TIMEOUT=65535 GAP_BITS=65535
BLOCKS += as_adc_seq
as_adc_seq_SETS  := default min max
as_adc_seq_min_G := SEQ_N=1 CS_N=1
as_adc_seq_max_G := SEQ_N=16 CS_N=4

ALL_RTL_SRCS := $(sort $(foreach b,$(BLOCKS),$(shell cat rtl/$(b).f)))

.PHONY: all lint test elab tools-lint tools-test tools-elab clean

all: lint elab formal test

define need_tool
	@command -v $(1) >/dev/null || { echo "error: $(1) not found; $(2) cannot run" >&2; exit 1; }
endef

# -G options of block $(1), set $(2); $(3) is the option spelling.
block_g = $(foreach x,$($(1)_$(2)_G),$(3)$(x))

# ---------------------------------------------------------------- lint
tools-lint:
	$(call need_tool,$(VERILATOR),lint)
	$(call need_tool,$(SLANG),lint)
	$(call need_tool,$(VERIBLE_FORMAT),lint)

lint: tools-lint
	@$(foreach b,$(BLOCKS),$(foreach p,$($(b)_SETS),\
	  echo "lint: verilator -Wall ($(b), $(p))"; \
	  $(VERILATOR) --lint-only -Wall rtl/lint_waivers.vlt -f rtl/$(b).f --top-module $(b) $(call block_g,$(b),$(p),-G); \
	  echo "lint: slang ($(b), $(p))"; \
	  $(SLANG) -q --error-limit=0 -Wextra -f rtl/$(b).f --top $(b) $(call block_g,$(b),$(p),-G); ))
	@echo "lint: verible format check"
	@$(VERIBLE_FORMAT) --verify --inplace $(ALL_RTL_SRCS) $(TB_SRCS) $(wildcard formal/*.sv formal/equiv/*.sv) >/dev/null
	@echo "lint: passed"

# ---------------------------------------------------------------- elab
tools-elab:
	$(call need_tool,$(YOSYS),elab)

elab: tools-elab
	@mkdir -p $(BUILD)/elab
	@$(foreach b,$(BLOCKS),$(foreach p,$($(b)_SETS),\
	  echo "elab: yosys ($(b), $(p))"; \
	  ELAB_TOP=$(b) TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/$(b)_$(p).log \
	    -p "read_slang -DSYNTHESIS -f rtl/$(b).f --top $(b) $(call block_g,$(b),$(p),-G ); tcl flow/elab.tcl" \
	    || { echo "elab: FAILED ($(b), $(p)), see $(BUILD)/elab/$(b)_$(p).log" >&2; exit 1; }; ))
	@echo "elab: passed"

# ---------------------------------------------------------------- test
# Each fragment appends NAME to TESTS and sets NAME_TOP, NAME_SRCS (testbench
# files; the RTL file list is always added), and optionally NAME_PARAMS
# (-Gname=value), NAME_DEFS (+define+...), NAME_ARGS (plusargs), NAME_SEED,
# NAME_BUILD (share a build with other tests of the same top and parameters),
# NAME_TRACE (1: build with --trace for a VCD), NAME_POST (a command run after
# a passing simulation, in the test's run folder; it must exit 0) and
# NAME_XFAIL (a known failure, with its reason; it runs, is reported and does
# not fail the target), NAME_FLIST (the RTL file lists; rtl/ribbon_trace.f
# unless set) and NAME_TIMEOUT (the wall-clock guard of a run in seconds, 600
# unless set; a run past it fails).
TESTS :=
include $(sort $(shell find tb -name test.mk))

# SIM_VFLAGS builds a simulation without coverage counters (mutants, the
# netlist test); the test builds add line, branch, toggle, expression and
# cover-point coverage, for make coverage.
SIM_VFLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
              --x-initial unique --x-assign unique -O2 -CFLAGS -O1 --build-jobs 2
VFLAGS     := $(SIM_VFLAGS) --coverage-line --coverage-user --coverage-toggle --coverage-expr \
              tb/coverage_scope.vlt

# One build rule per build folder, however many tests share it. Once the
# binary is linked, its precompiled headers (about 200 MB a build), objects
# and archives are removed: a full run makes over a hundred builds (tests and
# mutants), and the binary is all that a run needs.
DEFINED_BUILDS :=
define test_rules
$(1)_BUILD ?= $(1)
$(1)_SEED  ?= 1
$(1)_FLIST ?= $(RTL_F)
$(1)_TIMEOUT ?= 600
ifeq ($$(filter $$($(1)_BUILD),$$(DEFINED_BUILDS)),)
DEFINED_BUILDS += $$($(1)_BUILD)
# The build's Verilator options and inputs, in one place for the build and
# its stamp.
BUILD_OPTS_$$($(1)_BUILD) := $(VFLAGS) $$(if $$($(1)_TRACE),--trace) --top-module $$($(1)_TOP) \
  $$($(1)_PARAMS) $$($(1)_DEFS) $$(foreach f,$$($(1)_FLIST),-f $$(f)) $$($(1)_SRCS)
# The stamp is rewritten only when the options change, so that a build made
# with other flags (coverage or not) or sources is made again.
$(BUILD)/test/bin/$$($(1)_BUILD)/options.txt: FORCE
	@mkdir -p $$(@D)
	@tmp=$$@.$$$$$$$$; \
	echo '$$(BUILD_OPTS_$$($(1)_BUILD))' > $$$$tmp; \
	if cmp -s $$$$tmp $$@; then rm -f $$$$tmp; else mv $$$$tmp $$@; fi
$(BUILD)/test/bin/$$($(1)_BUILD)/V$$($(1)_TOP): $$($(1)_SRCS) $$(foreach f,$$($(1)_FLIST),$$(shell cat $$(f))) \
    $(BUILD)/test/bin/$$($(1)_BUILD)/options.txt
	@mkdir -p $$(@D)
	@echo "build: $$($(1)_BUILD)"
	@$(VERILATOR) $$(BUILD_OPTS_$$($(1)_BUILD)) --Mdir $$(@D) -o V$$($(1)_TOP) \
	  > $$(@D)/build.log 2>&1 || { cat $$(@D)/build.log; exit 1; }
	@rm -f $$(@D)/*.gch $$(@D)/*.o $$(@D)/*.a
endif
$(BUILD)/test/run/$(1)/result: $(BUILD)/test/bin/$$($(1)_BUILD)/V$$($(1)_TOP)
	@mkdir -p $$(@D)
	@cd $$(@D) && { rc=0; timeout $$($(1)_TIMEOUT) $(CURDIR)/$$< +verilator+seed+$$($(1)_SEED) +verilator+rand+reset+2 \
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

# Run one test: make run-NAME. The build is a prerequisite here, so that
# `make -j run-A run-B` of two tests of one build makes it once.
define run_rule
.PHONY: run-$(1)
run-$(1): $(BUILD)/test/bin/$$($(1)_BUILD)/V$$($(1)_TOP)
	@rm -f $(BUILD)/test/run/$(1)/result
	@$(MAKE) --no-print-directory $(BUILD)/test/run/$(1)/result
	@grep -q PASS $(BUILD)/test/run/$(1)/result
endef
$(foreach t,$(TESTS),$(eval $(call run_rule,$(t))))

clean:
	rm -rf $(BUILD)

.PHONY: FORCE
FORCE:

# ---------------------------------------------------------------- coverage
include tb/coverage.mk

# ---------------------------------------------------------------- mutants
include tests/mutants.mk

# ---------------------------------------------------------------- formal
include formal/formal.mk

# ---------------------------------------------------------------- release checks
include flow/release.mk
