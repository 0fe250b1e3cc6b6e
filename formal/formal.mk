# Formal proofs: every task of every formal/*.sby, run one at a time with
# `sby -f` in build/formal/ (one work folder per task). A task passes only if
# sby reports PASS; a proof that ends undecided or fails fails the target.
FORMAL_SBY     := $(sort $(wildcard formal/*.sby))
# The .sby files name their sources relative to this folder.
FORMAL_DIR     := build/formal
SBY            ?= sby
FORMAL_TIMEOUT ?= 600

.PHONY: formal tools-formal

tools-formal:
	@command -v $(SBY) >/dev/null || { echo "error: $(SBY) not found; formal cannot run" >&2; exit 1; }

formal: tools-formal
	@mkdir -p $(FORMAL_DIR)
	@pass=0; fail=0; \
	for sby_file in $(FORMAL_SBY); do \
	  job=$$(basename $$sby_file .sby); \
	  tasks=$$($(SBY) --dumptasks $$sby_file) || { echo "FAIL  $$job (no task list)"; fail=$$((fail+1)); continue; }; \
	  for task in $$tasks; do \
	    work=$(FORMAL_DIR)/$${job}_$$task; \
	    start=$$(date +%s); \
	    ( cd $(FORMAL_DIR) && timeout $(FORMAL_TIMEOUT) $(SBY) -f --prefix $$job $(CURDIR)/$$sby_file $$task \
	        > $${job}_$$task.log 2>&1 ) || true; \
	    secs=$$(( $$(date +%s) - start )); \
	    status=$$(cut -d' ' -f1 $$work/status 2>/dev/null || echo NONE); \
	    engine=$$(sed -n 's/.*summary: engine_0 (\(.*\)) returned.*/\1/p' $$work/logfile.txt 2>/dev/null | head -n 1 || true); \
	    if [ "$$status" = PASS ]; then \
	      pass=$$((pass+1)); echo "PASS  $$job/$$task ($$engine, $${secs} s)"; \
	    else \
	      fail=$$((fail+1)); echo "FAIL  $$job/$$task: $$status ($$engine, $${secs} s; see $$work)"; \
	      grep -hE 'Assert failed|Unreached|failed!' $$work/logfile.txt 2>/dev/null | sort -u | head -n 10 || true; \
	    fi; \
	  done; \
	done; \
	echo "formal: $$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ] && [ $$pass -gt 0 ]
