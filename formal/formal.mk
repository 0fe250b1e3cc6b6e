# Formal proofs: every task of every formal/*.sby, each run with `sby -f` in
# build/formal/ (one work folder per task), JOBS tasks at a time. A task
# passes only if sby reports PASS; a proof that ends undecided, fails or
# runs past FORMAL_TIMEOUT fails the target.
FORMAL_SBY     := $(sort $(wildcard formal/*.sby))
# The .sby files name their sources relative to this folder.
FORMAL_DIR     := build/formal
SBY            ?= sby
FORMAL_TIMEOUT ?= 600

.PHONY: formal tools-formal

tools-formal:
	@command -v $(SBY) >/dev/null || { echo "error: $(SBY) not found; formal cannot run" >&2; exit 1; }

# One line per task: "job task".
formal: tools-formal
	@mkdir -p $(FORMAL_DIR)
	@rm -f $(FORMAL_DIR)/results.txt
	@for sby_file in $(FORMAL_SBY); do \
	  job=$$(basename $$sby_file .sby); \
	  tasks=$$($(SBY) --dumptasks $$sby_file) || { echo "$$job (no task list)" >&2; exit 1; }; \
	  [ -n "$$tasks" ] || { echo "formal: $$job has no task" >&2; exit 1; }; \
	  for task in $$tasks; do echo "$$job $$task"; done; \
	done > $(FORMAL_DIR)/tasks.txt
	@xargs -P $(JOBS) -L 1 bash -c ' \
	  job=$$0; task=$$1; work=$(FORMAL_DIR)/$${job}_$$task; start=$$(date +%s); \
	  ( cd $(FORMAL_DIR) && timeout $(FORMAL_TIMEOUT) $(SBY) -f -d $${job}_$$task $(CURDIR)/formal/$$job.sby $$task \
	      > $${job}_$$task.log 2>&1 ) || true; \
	  secs=$$(( $$(date +%s) - start )); \
	  status=$$(cut -d" " -f1 $$work/status 2>/dev/null || echo NONE); \
	  engine=$$(sed -n "s/.*summary: engine_0 (\(.*\)) returned.*/\1/p" $$work/logfile.txt 2>/dev/null | head -n 1 || true); \
	  if [ "$$status" = PASS ]; then echo "PASS  $$job/$$task ($$engine, $${secs} s)"; \
	  else echo "FAIL  $$job/$$task: $$status ($$engine, $${secs} s; see $$work)"; \
	    grep -hE "Assert failed|Unreached|failed!" $$work/logfile.txt 2>/dev/null | sort -u | head -n 10 || true; fi' \
	  < $(FORMAL_DIR)/tasks.txt | tee $(FORMAL_DIR)/results.txt
	@total=$$(wc -l < $(FORMAL_DIR)/tasks.txt); \
	pass=$$(grep -c '^PASS ' $(FORMAL_DIR)/results.txt || true); \
	echo "formal: $$pass passed, $$((total - pass)) failed"; \
	[ "$$pass" -eq "$$total" ] && [ "$$pass" -gt 0 ]
