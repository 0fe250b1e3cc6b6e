#!/usr/bin/env bash
# Applies mutant ID of TABLE to a copy of the tree under OUT/ID and runs its
# test there, first with the RTL's own assertions left out (the bench's checks
# alone), then, if the bench passes, with them; prints one line: KILLED (and
# by which run), SURVIVED or ERROR (no kill: a build error, a time-out, a stale
# table line or a crash).
# usage: tests/mutant_run.sh OUT TIMEOUT_S VFLAGS TABLE ID
set -euo pipefail
out=$1
limit=$2
vflags=$3
table=$4
id=$5

report() {
  echo "mutant $id: $1"
  exit 0
}

row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
[ -n "$row" ] || report "ERROR no row $id in $table"
IFS=$'\t' read -r _ _ unit line old new test _ <<<"$row"
dir=$out/$id
rm -rf "$dir"
mkdir -p "$dir"
cp -r Makefile rtl tb tests formal flow "$dir"/

# The fault: the text OLD, found exactly once on LINE of the unit, becomes NEW.
# shellcheck source=tests/mutant_fault.sh
source "$(dirname "$0")/mutant_fault.sh"
file=$dir/rtl/$unit
msg=$(cd "$dir" && mutant_fault "rtl/$unit" "rtl/$unit.new" "$line" "$old" "$new") || report "ERROR $msg"
mv "$file.new" "$file"

# Runs the test in the copy with build folder $1; sets verdict to PASS, FAIL
# (and how) or an ERROR text.
run_test() {
  local build=$1 run=$dir/$1/test/run/$test rc=0 code
  timeout "$limit" make -C "$dir" --no-print-directory BUILD="$build" VFLAGS="$vflags" \
    "$build/test/run/$test/result" >"$dir/make_$build.log" 2>&1 &
  tpid=$!
  # timeout runs the build in its own process group: stop that group too if
  # this script is stopped.
  trap 'kill -TERM -- -"$tpid" 2>/dev/null; exit 1' INT TERM
  wait "$tpid" || rc=$?
  trap - INT TERM
  if [ "$rc" -eq 124 ]; then verdict="ERROR wall-clock time-out after ${limit} s ($dir/make_$build.log)"; return; fi
  if [ ! -f "$run/result" ]; then verdict="ERROR build failed ($dir/make_$build.log)"; return; fi
  code=$(cat "$run/exit_code")
  if [ "$code" = 124 ]; then verdict="ERROR simulation time-out ($run/sim.log)"; return; fi
  if [ "$(cat "$run/result")" = PASS ]; then verdict=PASS; return; fi
  if grep -q 'watchdog' "$run/sim.log"; then verdict="FAIL watchdog"; return; fi
  if grep -q 'Assertion failed' "$run/sim.log"; then verdict="FAIL assertion"; return; fi
  if grep -qE '^TEST FAILED|%Error|%Fatal' "$run/sim.log"; then verdict="FAIL check"; return; fi
  if [ "$code" = 0 ] && grep -q '^TEST PASSED' "$run/sim.log"; then verdict="FAIL post-run check"; return; fi
  verdict="ERROR crash of $test, exit code $code ($run/sim.log)"
}

# Run 1, the bench alone: the RTL's concurrent and deferred assertions become
# cover statements of the same expressions, so they check nothing, and any
# assertion failure left is the bench's own.
cp -r "$dir/rtl" "$dir/rtl_asserted"
sed -i -E 's/\bassert[[:space:]]+(property|final)\b/cover \1/g' "$dir"/rtl/*.sv
if grep -nE '^[[:space:]]*([A-Za-z_][A-Za-z0-9_]*[[:space:]]*:[[:space:]]*)?assert\b' "$dir"/rtl/*.sv >/dev/null; then
  report "ERROR an RTL assertion of another form is left in the bench-only copy"
fi
run_test build_bench
case "$verdict" in
  ERROR*) report "$verdict (bench alone)" ;;
  # The bench's $error and its checkers' assertions print "Assertion failed"
  # too: with the RTL's assertions turned into covers, any failure here is
  # the bench's own check (or its cycle watchdog).
  FAIL*)
    how=${verdict#FAIL }
    [ "$how" != assertion ] || how=check
    report "KILLED by $test (bench alone: $how)"
    ;;
esac

# Run 2, with the RTL's assertions, as the design ships them.
rm -rf "$dir/rtl"
mv "$dir/rtl_asserted" "$dir/rtl"
run_test build
case "$verdict" in
  ERROR*) report "$verdict" ;;
  FAIL*) report "KILLED by $test (${verdict#FAIL }; RTL assertions only, the bench alone passes)" ;;
esac
report "SURVIVED $test"
