# Release checks, outside the per-landing CI.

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
