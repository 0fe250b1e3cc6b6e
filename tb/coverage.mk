# Coverage: Verilator line, branch, toggle and expression coverage of every
# unit and top-level test, merged with verilator_coverage and counted over
# the files in rtl/ (in all, per block and per file),
# and the test plans' cover points (COV_COVER_SRCS: one file per block, its
# bins counted and reported on their own). The test builds carry the
# coverage options (VFLAGS), so this target merges the data of the runs of
# `make test` and runs only the tests whose data is missing.
COV_DIR        := $(BUILD)/cov
COV_EXCL       := tb/coverage_exclusions.txt
# A block's test.mk adds its own cover file to COV_COVER_SRCS and sets
# COV_INST_<module>.
COV_COVER_SRCS += tb/top/rt_top_cover.sv tb/hb_top/hb_top_cover.sv
# The instance name each file's bind gives its cover module (by module name,
# the file's name without .sv); the bins are the labels below it.
COV_INST_rt_top_cover := u_top_cover
COV_INST_hb_top_cover := u_hb_cover
COV_COVER_MODS  := $(basename $(notdir $(COV_COVER_SRCS)))
COV_COVER_INSTS := $(foreach m,$(COV_COVER_MODS),$(COV_INST_$(m)))
COV_LINE_MIN   := 90
COV_BRANCH_MIN := 90
COV_TOGGLE_MIN := 90
COV_EXPR_MIN   := 90
# The blocks whose file lists give the per-block figures.
COV_BLOCKS     = $(BLOCKS)
COV_RTL_FILES  := $(sort $(wildcard rtl/*.sv))
COV_DATA       := $(foreach t,$(TESTS),$(BUILD)/test/run/$(t)/coverage.dat)
VERILATOR_COVERAGE ?= verilator_coverage

# Checks every line of the merged data, drops the exclusions and everything
# outside rtl/, and writes the RTL points without their instance and page
# (a point of a source line counts once, whatever build or instance hit it),
# the cover bins (named MODULE:BIN, BIN the label below the cover module's
# instance, with its generate blocks) and the RTL files seen. A line it
# cannot read fails the run, and so does a cover file that gives no bin.
define COV_FILTER_AWK
function fail(msg) { print "coverage: " msg > "/dev/stderr"; bad = 1; exit 1 }
function trim(s) { gsub(/^[ \t]+|[ \t]+$$/, "", s); return s }
# The line of FILE that contains TEXT; it must be there exactly once.
function find_line(file, text,    n, line, hit, found) {
  n = 0; found = 0
  while ((getline line < file) > 0) { n++; if (index(line, text)) { hit = n; found++ } }
  close(file)
  if (found != 1) fail(sprintf("%s: exclusion text \"%s\" found %d times, not once", file, text, found))
  return hit
}
# The first line of FILE from FROM on that contains TEXT.
function find_after(file, from, text,    n, line) {
  n = 0
  while ((getline line < file) > 0) { n++; if (n >= from && index(line, text)) { close(file); return n } }
  close(file)
  fail(sprintf("%s: exclusion end \"%s\" not found after line %d", file, text, from))
}
BEGIN {
  SUBSEP = "\034"; nexcl = 0
  nrtl = split(rtl_files, rtl_list, " ")
  for (i = 1; i <= nrtl; i++) is_rtl[rtl_list[i]] = 1
  ncov = split(cover_srcs, cov_list, " ")
  if (split(cover_insts, cov_inst, " ") != ncov) fail("a cover file without its instance name (COV_INST_<module>)")
  for (i = 1; i <= ncov; i++) {
    cov_index[cov_list[i]] = i; cov_bins[i] = 0
    cov_mod[i] = cov_list[i]; sub(/^.*\//, "", cov_mod[i]); sub(/\.sv$$/, "", cov_mod[i])
  }
  while ((getline entry < excl) > 0) {
    if (entry ~ /^[ \t]*(#|$$)/) continue
    nf = split(entry, part, "|")
    kind = trim(part[1]); file = trim(part[2])
    if (!(file in is_rtl)) fail("exclusion names " file ", which is not an RTL file in rtl/")
    if (kind == "region" && nf == 5 && trim(part[5]) != "") {
      first = find_line(file, trim(part[3])); last = find_after(file, first, trim(part[4]))
    } else if (kind == "line" && nf == 4 && trim(part[4]) != "") {
      first = find_line(file, trim(part[3])); last = first
    } else if (kind == "nocode" && nf == 3 && trim(part[3]) != "") {
      nocode[file] = 1; continue
    } else if (kind == "signal" && nf == 4 && trim(part[3]) != "" && trim(part[4]) != "") {
      # Toggle points of one signal of FILE (all its bits), by name.
      nsig++; sig_file[nsig] = file; sig_name[nsig] = trim(part[3]); sig_hit[nsig] = 0
      printf "coverage: excluded toggles of %s in %s (signal)\n", sig_name[nsig], file
      continue
    } else fail("exclusion line without a kind, its text or a reason: " entry)
    nexcl++; ex_file[nexcl] = file; ex_first[nexcl] = first; ex_last[nexcl] = last
    printf "coverage: excluded %s lines %d-%d (%s)\n", file, first, last, kind
  }
  close(excl)
}
NR == 1 { if ($$0 != "# SystemC::Coverage-3") fail("merged data has no coverage header"); next }
{
  # The point's text may hold quotes itself (an expression term's 1'b0).
  if ($$0 !~ /^C '.+' [0-9]+$$/) fail("cannot parse line " NR ": " $$0)
  key = $$0; sub(/^C '/, "", key); sub(/' [0-9]+$$/, "", key)
  count = $$NF
  delete fld
  n = split(key, kv, "\001")
  for (i = 2; i <= n; i++) {
    p = index(kv[i], "\002")
    if (p == 0) fail("cannot parse field of line " NR)
    fld[substr(kv[i], 1, p - 1)] = substr(kv[i], p + 1)
  }
  if (!("f" in fld) || !("l" in fld) || !("t" in fld)) fail("point without file, line or type, line " NR)
  if ((fld["f"] in cov_index) && fld["t"] == "user") {
    # The bin is the label; a label inside a named block keeps the block
    # (Verilator writes its dots and brackets as __DOT__, __BRA__, __KET__).
    ci = cov_index[fld["f"]]
    name = fld["h"]
    if (!sub("^.*\\." cov_inst[ci] "(\\.|$$)", "", name))
      fail(sprintf("cover point of %s not below an instance %s, line %d", fld["f"], cov_inst[ci], NR))
    gsub(/__DOT__/, ".", name); gsub(/__BRA__/, "[", name); gsub(/__KET__/, "]", name)
    # Verilator counts every iteration of a generate loop as one point.
    if (index(name, "[*]")) fail(sprintf("cover point %s of %s is in a generate loop, line %d", name, fld["f"], NR))
    if (name != fld["o"] && substr(name, length(name) - length(fld["o"])) != "." fld["o"])
      name = (name == "" ? "" : name ".") fld["o"]
    if (!((cov_mod[ci] ":" name) in cover)) cov_bins[ci]++
    cover[cov_mod[ci] ":" name] += count
    next
  }
  if (!(fld["f"] in is_rtl) || (fld["t"] != "line" && fld["t"] != "branch" && fld["t"] != "toggle" && fld["t"] != "expr")) next
  seen[fld["f"]] = 1
  for (e = 1; e <= nexcl; e++)
    if (fld["f"] == ex_file[e] && fld["l"] + 0 >= ex_first[e] && fld["l"] + 0 <= ex_last[e]) { nex++; next }
  if (fld["t"] == "toggle") {
    # A toggle point is SIGNAL[BIT]:0->1 or SIGNAL:1->0 and so on.
    tsig = fld["o"]; sub(/[\[:].*$$/, "", tsig)
    for (e = 1; e <= nsig; e++)
      if (fld["f"] == sig_file[e] && tsig == sig_name[e]) { sig_hit[e]++; nex++; next }
  }
  out = ""
  for (i = 2; i <= n; i++) {
    p = index(kv[i], "\002"); name = substr(kv[i], 1, p - 1)
    if (name != "h" && name != "page") out = out "\001" kv[i]
  }
  print "C '" out "' " count > rtl_out
}
END {
  if (bad) exit 1
  if (NR < 2) fail("merged data is empty")
  print "# SystemC::Coverage-3" > rtl_out_hdr
  for (i = 1; i <= nrtl; i++)
    if (!(rtl_list[i] in seen) && !(rtl_list[i] in nocode)) fail(rtl_list[i] " has no coverage data: no test builds it")
  for (i = 1; i <= ncov; i++)
    if (cov_bins[i] == 0) fail(cov_list[i] " gives no cover bins: no test builds it, or its bind is not elaborated")
  for (e = 1; e <= nsig; e++)
    if (sig_hit[e] == 0) fail(sprintf("signal exclusion %s of %s matches no toggle point", sig_name[e], sig_file[e]))
  for (c in cover) print c "\t" cover[c] > cover_out
  printf "coverage: %d RTL point(s) excluded\n", nex
}
endef
export COV_FILTER_AWK

.PHONY: coverage tools-coverage

tools-coverage:
	$(call need_tool,$(VERILATOR_COVERAGE),coverage)
	$(call need_tool,awk,coverage)

coverage: tools-coverage
	@[ -n "$(TESTS)" ] || { echo "coverage: no tests registered" >&2; exit 1; }
	@[ -f $(COV_EXCL) ] || { echo "coverage: $(COV_EXCL) missing" >&2; exit 1; }
	@[ -n "$(COV_COVER_SRCS)" ] || { echo "coverage: no cover files listed" >&2; exit 1; }
	@for f in $(COV_COVER_SRCS); do [ -f $$f ] || { echo "coverage: cover file $$f missing" >&2; exit 1; }; done
	@rm -rf $(COV_DIR) && mkdir -p $(COV_DIR)
	@missing=""; for t in $(TESTS); do \
	  [ -s $(BUILD)/test/run/$$t/coverage.dat ] || missing="$$missing $$t"; done; \
	if [ -n "$$missing" ]; then \
	  echo "coverage: running the tests without coverage data:$$missing"; \
	  for t in $$missing; do rm -f $(BUILD)/test/run/$$t/result; done; \
	  $(MAKE) --no-print-directory -k -j$(JOBS) $$(for t in $$missing; do echo $(BUILD)/test/run/$$t/result; done) || true; \
	fi
	@dats=""; nodata=0; for t in $(TESTS); do \
	  d=$(BUILD)/test/run/$$t/coverage.dat; \
	  if [ -s $$d ]; then dats="$$dats $$d"; \
	  else case " $(XFAIL_TESTS) " in \
	    *" $$t "*) echo "coverage: no data from $$t (a known failure)";; \
	    *) echo "coverage: no data from $$t (build without coverage, or it crashed)" >&2; nodata=1;; esac; fi; \
	done; \
	[ $$nodata -eq 0 ] || exit 1; \
	$(VERILATOR_COVERAGE) --write $(COV_DIR)/merged.dat $$dats > $(COV_DIR)/merge.log 2>&1 \
	  || { cat $(COV_DIR)/merge.log; echo "coverage: merge failed" >&2; exit 1; }
	@awk -v excl=$(COV_EXCL) -v rtl_files="$(COV_RTL_FILES)" -v cover_srcs="$(COV_COVER_SRCS)" \
	    -v cover_insts="$(COV_COVER_INSTS)" \
	    -v rtl_out=$(COV_DIR)/rtl_points.txt -v rtl_out_hdr=$(COV_DIR)/rtl_header.txt \
	    -v cover_out=$(COV_DIR)/cover_bins.txt "$$COV_FILTER_AWK" $(COV_DIR)/merged.dat
	@[ -s $(COV_DIR)/rtl_points.txt ] || { echo "coverage: no RTL points in the data" >&2; exit 1; }
	@cat $(COV_DIR)/rtl_header.txt $(COV_DIR)/rtl_points.txt > $(COV_DIR)/rtl_in.dat
	@$(VERILATOR_COVERAGE) --write $(COV_DIR)/rtl.dat $(COV_DIR)/rtl_in.dat > $(COV_DIR)/rtl.log 2>&1 \
	  || { cat $(COV_DIR)/rtl.log; exit 1; }
	@$(VERILATOR_COVERAGE) --report summary $(COV_DIR)/rtl.dat > $(COV_DIR)/summary.txt 2>&1 \
	  || { cat $(COV_DIR)/summary.txt; exit 1; }
	@$(VERILATOR_COVERAGE) --annotate $(COV_DIR)/annotate $(COV_DIR)/rtl.dat > $(COV_DIR)/annotate.log 2>&1 \
	  || { cat $(COV_DIR)/annotate.log; exit 1; }
	@# One pass over the RTL data: each point's fields, a tab, its count;
	@# the list of points never hit and the per-file table both read it.
	@tr '\001\002' '|=' < $(COV_DIR)/rtl.dat | \
	  sed -nE "s/^C '(.*)' ([0-9]+)$$/\1\t\2/p" > $(COV_DIR)/points.txt
	@sed -nE 's/^\|f=([^|]*)\|l=([0-9]+)\|n=[0-9]+\|t=([a-z]+)\|o=([^|]*).*\t0$$/\1:\2 \3 \4/p' \
	  $(COV_DIR)/points.txt | sort -t: -k1,1 -k2,2n > $(COV_DIR)/uncovered.txt
	@echo "coverage: RTL points never hit ($$(wc -l < $(COV_DIR)/uncovered.txt)), in $(COV_DIR)/uncovered.txt:"
	@sed 's/^/  /' $(COV_DIR)/uncovered.txt
	@sed -E 's/^\|f=([^|]*)\|l=[0-9]+\|n=[0-9]+\|t=([a-z]+)\|.*\t([0-9]+)$$/\1 \2 \3/' \
	  $(COV_DIR)/points.txt > $(COV_DIR)/points_by_file.txt
	@awk '$$2 !~ /^(line|branch|toggle|expr)$$/ || $$3 !~ /^[0-9]+$$/ { \
	    print "coverage: cannot read point " NR " of the per-file table: " $$0 > "/dev/stderr"; exit 1 }' \
	  $(COV_DIR)/points_by_file.txt
	@echo "coverage: per block and file, points hit of points (line, branch, toggle, expr):"
	@for b in $(COV_BLOCKS); do \
	  awk -v blk=$$b -v flist=rtl/$$b.f ' \
	    BEGIN { nf = 0; while ((getline f < flist) > 0) { inblk[f] = 1; order[++nf] = f }; close(flist) } \
	    ($$1 in inblk) { tot[$$1, $$2]++; all[$$2]++; if ($$3 > 0) { hit[$$1, $$2]++; allhit[$$2]++ } files[$$1] = 1 } \
	    function fig(h, t) { return t == 0 ? "-" : sprintf("%d/%d %.1f%%", h, t, 100 * h / t) } \
	    END { \
	      printf "  %-14s %-26s %-18s %-18s %-20s %s\n", blk, "(block)", fig(allhit["line"], all["line"]), \
	        fig(allhit["branch"], all["branch"]), fig(allhit["toggle"], all["toggle"]), fig(allhit["expr"], all["expr"]); \
	      for (i = 1; i <= nf; i++) { f = order[i]; if (!(f in files)) continue; \
	        printf "  %-14s %-26s %-18s %-18s %-20s %s\n", "", f, fig(hit[f, "line"], tot[f, "line"]), \
	          fig(hit[f, "branch"], tot[f, "branch"]), fig(hit[f, "toggle"], tot[f, "toggle"]), fig(hit[f, "expr"], tot[f, "expr"]) } }' \
	    $(COV_DIR)/points_by_file.txt; \
	done
	@[ -s $(COV_DIR)/cover_bins.txt ] || { echo "coverage: no cover points in the data" >&2; exit 1; }
	@sort $(COV_DIR)/cover_bins.txt -o $(COV_DIR)/cover_bins.txt
	@for m in $(COV_COVER_MODS); do \
	  total=$$(awk -F'\t' -v m="$$m:" 'index($$1, m) == 1' $(COV_DIR)/cover_bins.txt | wc -l); \
	  hit=$$(awk -F'\t' -v m="$$m:" 'index($$1, m) == 1 && $$2 > 0' $(COV_DIR)/cover_bins.txt | wc -l); \
	  [ $$total -gt 0 ] || { echo "coverage: no cover bins from $$m" >&2; exit 1; }; \
	  echo "coverage: cover points ($$m) $$hit of $$total bins hit"; \
	done
	@echo "coverage: cover bins no test hits:"; \
	awk -F'\t' '$$2 == 0 { print "  " $$1 }' $(COV_DIR)/cover_bins.txt
	@awk -v lmin=$(COV_LINE_MIN) -v bmin=$(COV_BRANCH_MIN) -v tmin=$(COV_TOGGLE_MIN) -v emin=$(COV_EXPR_MIN) ' \
	  $$1 == "line" && $$2 == ":" { line = $$3; lfig = $$0 } \
	  $$1 == "branch" && $$2 == ":" { branch = $$3; bfig = $$0 } \
	  $$1 == "toggle" && $$2 == ":" { toggle = $$3; tfig = $$0 } \
	  $$1 == "expr" && $$2 == ":" { expr = $$3; efig = $$0 } \
	  END { \
	    if (line !~ /^[0-9.]+%$$/ || branch !~ /^[0-9.]+%$$/ || toggle !~ /^[0-9.]+%$$/ || expr !~ /^[0-9.]+%$$/) { \
	      print "coverage: cannot read the summary" > "/dev/stderr"; exit 1 } \
	    sub(/^ +/, "", lfig); sub(/^ +/, "", bfig); sub(/^ +/, "", tfig); sub(/^ +/, "", efig); \
	    print "coverage: rtl/ " lfig " (line points), minimum " lmin "%"; \
	    print "coverage: rtl/ " bfig ", minimum " bmin "%"; \
	    print "coverage: rtl/ " tfig " (signal bits, each way), minimum " tmin "%"; \
	    print "coverage: rtl/ " efig " (expression terms), minimum " emin "%"; \
	    if (line + 0 < lmin || branch + 0 < bmin || toggle + 0 < tmin || expr + 0 < emin) { \
	      print "coverage: FAILED, below the minimum" > "/dev/stderr"; exit 1 } \
	    print "coverage: passed" }' $(COV_DIR)/summary.txt
