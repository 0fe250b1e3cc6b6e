# Mutants: the one-line RTL faults of tests/cases/mutants.tsv, each applied
# to a copy of the tree under $(BUILD)/mutants and run against the test that
# must catch it (tests/mutant_run.sh). It fails on a survivor that is not
# waived, on more than two waivers, and on any mutant whose build or run
# cannot decide (a build error, a time-out, a stale table line or a crash).
MUT_TABLE   ?= tests/cases/mutants.tsv
MUT_DIR     := $(BUILD)/mutants
MUT_COUNT   := 30
MUT_WAIVE_MAX := 2
# Each mutant build uses two compile jobs.
MUT_JOBS    ?= $(shell n=$(JOBS); echo $$(( n > 3 ? n / 2 : 1 )))
MUT_TIMEOUT ?= 1500
# Mutant builds need no coverage counters.
MUT_VFLAGS  := $(SIM_VFLAGS)

.PHONY: mutants

mutants: tools-test
	@[ -f $(MUT_TABLE) ] || { echo "mutants: $(MUT_TABLE) missing" >&2; exit 1; }
	@rm -rf $(MUT_DIR) && mkdir -p $(MUT_DIR)
	@awk -F'\t' -v want=$(MUT_COUNT) -v wmax=$(MUT_WAIVE_MAX) -v tests=" $(TESTS) " ' \
	  /^#/ || /^$$/ { next } \
	  $$1 == "id" { next } \
	  NF < 7 || NF > 8 { print "mutants: line " NR " has " NF " columns" > "/dev/stderr"; bad = 1; next } \
	  { n++; cls[$$2]++; if (index(tests, " " $$7 " ") == 0) { \
	      print "mutants: " $$1 ": test " $$7 " is not registered" > "/dev/stderr"; bad = 1 } \
	    if (seen[$$1]++) { print "mutants: id " $$1 " twice" > "/dev/stderr"; bad = 1 } \
	    if (NF == 8 && $$8 != "") waived++ } \
	  END { \
	    if (n != want) { print "mutants: " n " mutants in the table, not " want > "/dev/stderr"; bad = 1 } \
	    if (cls["control"] != want / 2 || cls["datapath"] != want / 2) { \
	      print "mutants: " cls["control"] + 0 " control and " cls["datapath"] + 0 " datapath, not " want / 2 " each" > "/dev/stderr"; bad = 1 } \
	    if (waived > wmax) { print "mutants: " waived " waivers, at most " wmax > "/dev/stderr"; bad = 1 } \
	    exit bad }' $(MUT_TABLE)
	@awk -F'\t' '!/^#/ && !/^$$/ && $$1 != "id" { print $$1 }' $(MUT_TABLE) > $(MUT_DIR)/ids.txt
	@tests=$$(awk -F'\t' '!/^#/ && !/^$$/ && $$1 != "id" { print $$7 }' $(MUT_TABLE) | sort -u); \
	for t in $$tests; do \
	  if [ "$$(cat $(BUILD)/test/run/$$t/result 2>/dev/null)" != PASS ]; then \
	    $(MAKE) --no-print-directory $(BUILD)/test/run/$$t/result >/dev/null || true; fi; \
	  [ "$$(cat $(BUILD)/test/run/$$t/result 2>/dev/null)" = PASS ] \
	    || { echo "mutants: $$t fails on the unchanged RTL: it can kill nothing" >&2; exit 1; }; \
	done; \
	echo "mutants: the catching tests pass on the unchanged RTL: $$(echo $$tests | wc -w)"
	@echo "mutants: running $$(wc -l < $(MUT_DIR)/ids.txt) mutants, $(MUT_JOBS) at a time"
	@xargs -P $(MUT_JOBS) -I{} bash tests/mutant_run.sh $(MUT_TABLE) {} $(MUT_DIR) \
	  $(MUT_TIMEOUT) "$(MUT_VFLAGS)" < $(MUT_DIR)/ids.txt | tee $(MUT_DIR)/results.txt
	@awk -F'\t' '!/^#/ && !/^$$/ && $$1 != "id" && $$8 != "" { print $$1 }' $(MUT_TABLE) \
	  > $(MUT_DIR)/waived.txt
	@sort -o $(MUT_DIR)/results.txt $(MUT_DIR)/results.txt; \
	total=$$(wc -l < $(MUT_DIR)/ids.txt); \
	got=$$(wc -l < $(MUT_DIR)/results.txt); \
	killed=$$(grep -c ': KILLED' $(MUT_DIR)/results.txt || true); \
	errors=$$(grep -c ': ERROR' $(MUT_DIR)/results.txt || true); \
	survivors=$$(sed -n 's/^mutant \([^:]*\): SURVIVED.*/\1/p' $(MUT_DIR)/results.txt); \
	unwaived=""; for s in $$survivors; do grep -qx "$$s" $(MUT_DIR)/waived.txt || unwaived="$$unwaived $$s"; done; \
	echo "mutants: $$killed killed, $$(echo $$survivors | wc -w) survived ($$(echo $$unwaived | wc -w) not waived), $$errors error(s), of $$total"; \
	[ "$$got" -eq "$$total" ] || { echo "mutants: $$((total - got)) mutant(s) gave no result" >&2; exit 1; }; \
	[ "$$errors" -eq 0 ] || { echo "mutants: FAILED, errors are no kills" >&2; exit 1; }; \
	[ -z "$$unwaived" ] || { echo "mutants: FAILED, survivors:$$unwaived" >&2; exit 1; }; \
	echo "mutants: passed"
