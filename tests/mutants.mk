# Mutants: the one-line RTL faults of each block's table (tests/cases/
# mutants.tsv for ribbon-trace, tests/cases/<prefix>_mutants.tsv for the
# others, listed in MUT_TABLES), each applied to a copy of the tree under $(BUILD)/mutants and run against
# the test that must catch it (tests/mutant_run.sh), first with the RTL's
# own assertions left out (the bench alone), then with them. It fails on a
# table that is not 30 faults, 15 in control and 15 in datapath; on a
# survivor that is not waived; on more than two waivers in a table; on a
# row whose kill column (bench: the bench alone catches it; assertion: only
# an RTL assertion does; none: a waived survivor; known: a survivor that is
# not waived, a known failure listed in README.md with its reason) is not
# what the runs gave; on a waived row whose equivalence proof
# (formal/equiv/P_ID.sby, run by formal/equiv/equiv.sh) is missing or does
# not pass; and on any mutant whose build or run cannot decide (a build
# error, a time-out, a stale table line or a crash). A known row's proof, if
# it has one, runs too and must pass.
# A block's test.mk adds its own table to MUT_TABLES.
MUT_TABLES  += tests/cases/mutants.tsv tests/cases/hb_mutants.tsv
MUT_DIR     := $(BUILD)/mutants
MUT_COUNT   := 30
MUT_WAIVE_MAX := 2
# Each mutant build uses two compile jobs.
MUT_JOBS    ?= $(shell n=$(JOBS); echo $$(( n > 3 ? n / 2 : 1 )))
MUT_TIMEOUT ?= 1500
# Mutant builds need no coverage counters, and their tests are short: the
# C++ is compiled at -O0, which builds in a fraction of the time.
MUT_VFLAGS  := $(subst -CFLAGS -O1,-CFLAGS -O0,$(SIM_VFLAGS))

# The rows of the tables, without comments and headers: table, then the row.
mut_rows = awk -F'\t' '!/^\#/ && !/^$$/ && $$1 != "id" { print FILENAME "\t" $$0 }' $(MUT_TABLES)

.PHONY: mutants

mutants: tools-test
	@for t in $(MUT_TABLES); do [ -f $$t ] || { echo "mutants: $$t missing" >&2; exit 1; }; done
	@rm -rf $(MUT_DIR) && mkdir -p $(MUT_DIR)
	@$(mut_rows) | awk -F'\t' -v want=$(MUT_COUNT) -v wmax=$(MUT_WAIVE_MAX) -v tests=" $(TESTS) " \
	    -v tables="$(MUT_TABLES)" ' \
	  NF < 9 || NF > 10 { print "mutants: " $$1 ": row " $$2 " has " NF - 1 " columns" > "/dev/stderr"; bad = 1; next } \
	  { n[$$1]++; cls[$$1, $$3]++; if (index(tests, " " $$8 " ") == 0) { \
	      print "mutants: " $$2 ": test " $$8 " is not registered" > "/dev/stderr"; bad = 1 } \
	    r = (NF == 10 && $$10 != ""); w = (r && $$9 != "known"); if (w) waived[$$1]++; \
	    if ($$9 != "bench" && $$9 != "assertion" && !($$9 == "none" && w) && !($$9 == "known" && r)) { \
	      print "mutants: " $$2 ": kill column \"" $$9 "\" is not bench, assertion, (waived) none or known (with its reason)" > "/dev/stderr"; bad = 1 } } \
	  END { \
	    nt = split(tables, table, " "); \
	    for (k = 1; k <= nt; k++) { t = table[k]; \
	      if (n[t] != want) { print "mutants: " t ": " n[t] + 0 " mutants, not " want > "/dev/stderr"; bad = 1 } \
	      if (cls[t, "control"] != want / 2 || cls[t, "datapath"] != want / 2) { \
	        print "mutants: " t ": " cls[t, "control"] + 0 " control and " cls[t, "datapath"] + 0 " datapath, not " want / 2 " each" > "/dev/stderr"; bad = 1 } \
	      if (waived[t] > wmax) { print "mutants: " t ": " waived[t] " waivers, at most " wmax > "/dev/stderr"; bad = 1 } } \
	    exit bad }'
	@$(mut_rows) | awk -F'\t' '{ print $$1 " " $$2 }' > $(MUT_DIR)/ids.txt
	@dup=$$(awk '{ print $$2 }' $(MUT_DIR)/ids.txt | sort | uniq -d); \
	[ -z "$$dup" ] || { echo "mutants: ids in more than one row:" $$dup >&2; exit 1; }
	@tests=$$($(mut_rows) | awk -F'\t' '{ print $$8 }' | sort -u); \
	for t in $$tests; do \
	  if [ "$$(cat $(BUILD)/test/run/$$t/result 2>/dev/null)" != PASS ]; then \
	    $(MAKE) --no-print-directory $(BUILD)/test/run/$$t/result >/dev/null || true; fi; \
	  [ "$$(cat $(BUILD)/test/run/$$t/result 2>/dev/null)" = PASS ] \
	    || { echo "mutants: $$t fails on the unchanged RTL: it can kill nothing" >&2; exit 1; }; \
	done; \
	echo "mutants: the catching tests pass on the unchanged RTL: $$(echo $$tests | wc -w)"
	@$(mut_rows) | awk -F'\t' '$$10 != "" { print $$1 " " $$2 " " $$9 }' | while read -r t i kind; do \
	  p=$$(basename $$t _mutants.tsv); [ "$$p" != mutants.tsv ] || p=rt; \
	  if [ "$$kind" = known ] && [ ! -f formal/equiv/$${p}_$$i.sby ]; then continue; fi; \
	  bash formal/equiv/equiv.sh $$t $$i > $(MUT_DIR)/equiv_$$i.log 2>&1 \
	    && echo "mutants: $$i: equivalence proof passed (formal/equiv/$${p}_$$i.sby)" \
	    || { cat $(MUT_DIR)/equiv_$$i.log; echo "mutants: $$i: no passing equivalence proof (formal/equiv/$${p}_$$i.sby)" >&2; exit 1; }; \
	done
	@echo "mutants: running $$(wc -l < $(MUT_DIR)/ids.txt) mutants, $(MUT_JOBS) at a time"
	@xargs -P $(MUT_JOBS) -L 1 bash tests/mutant_run.sh $(MUT_DIR) $(MUT_TIMEOUT) "$(MUT_VFLAGS)" \
	  < $(MUT_DIR)/ids.txt | tee $(MUT_DIR)/results.txt
	@$(mut_rows) | awk -F'\t' '$$10 != "" && $$9 != "known" { print $$2 }' > $(MUT_DIR)/waived.txt
	@$(mut_rows) | awk -F'\t' '$$9 == "known" { print $$2 }' > $(MUT_DIR)/known.txt
	@$(mut_rows) | awk -F'\t' '{ print $$2 " " $$9 }' > $(MUT_DIR)/kill_column.txt
	@sort -o $(MUT_DIR)/results.txt $(MUT_DIR)/results.txt; \
	fail=0; \
	for t in $(MUT_TABLES); do \
	  ids=$$(awk -v t=$$t '$$1 == t { print $$2 }' $(MUT_DIR)/ids.txt); \
	  total=0; got=0; killed=0; bench=0; errors=0; survivors=""; stale=""; \
	  for i in $$ids; do \
	    total=$$((total + 1)); r=$$(grep "^mutant $$i: " $(MUT_DIR)/results.txt || true); \
	    col=$$(awk -v i=$$i '$$1 == i { print $$2 }' $(MUT_DIR)/kill_column.txt); ran=""; \
	    case "$$r" in \
	      "") ;; \
	      *": KILLED"*"(bench alone"*) got=$$((got + 1)); killed=$$((killed + 1)); bench=$$((bench + 1)); ran=bench;; \
	      *": KILLED"*) got=$$((got + 1)); killed=$$((killed + 1)); ran=assertion;; \
	      *": SURVIVED"*) got=$$((got + 1)); survivors="$$survivors $$i"; ran=none;; \
	      *) got=$$((got + 1)); errors=$$((errors + 1));; \
	    esac; \
	    want=$$col; [ "$$col" != known ] || want=none; \
	    [ -z "$$ran" ] || [ "$$ran" = "$$want" ] || stale="$$stale $$i($$col, ran $$ran)"; \
	  done; \
	  unwaived=""; known=""; for s in $$survivors; do \
	    if grep -qx "$$s" $(MUT_DIR)/waived.txt; then :; \
	    elif grep -qx "$$s" $(MUT_DIR)/known.txt; then known="$$known $$s"; \
	    else unwaived="$$unwaived $$s"; fi; done; \
	  echo "mutants: $$t: $$killed killed ($$bench by the bench alone, $$((killed - bench)) only by an RTL assertion), $$(echo $$survivors | wc -w) survived ($$(echo $$unwaived $$known | wc -w) not waived, of them $$(echo $$known | wc -w) known failure(s) listed in README.md:$${known:- none}), $$errors error(s), of $$total"; \
	  [ -z "$$stale" ] || { echo "mutants: $$t: kill column not what the runs gave:$$stale" >&2; fail=1; }; \
	  [ "$$got" -eq "$$total" ] || { echo "mutants: $$t: $$((total - got)) mutant(s) gave no result" >&2; fail=1; }; \
	  [ "$$errors" -eq 0 ] || { echo "mutants: $$t: errors are no kills" >&2; fail=1; }; \
	  [ -z "$$unwaived" ] || { echo "mutants: $$t: survivors:$$unwaived" >&2; fail=1; }; \
	done; \
	[ "$$fail" -eq 0 ] || { echo "mutants: FAILED" >&2; exit 1; }; \
	echo "mutants: passed"
