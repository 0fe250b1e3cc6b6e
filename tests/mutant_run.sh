#!/usr/bin/env bash
# Applies mutant ID of TABLE to a copy of the tree under OUT/ID and runs its
# test there; prints one line: KILLED, SURVIVED or ERROR (no kill: a build
# error, a time-out, a stale table line or a crash).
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
file=$dir/rtl/$unit
[ -f "$file" ] || report "ERROR stale table: no file rtl/$unit"
text=$(sed -n "${line}p" "$file")
case "$text" in
  *"$old"*"$old"*) report "ERROR stale table: '$old' more than once on rtl/$unit:$line" ;;
  *"$old"*) ;;
  *) report "ERROR stale table: '$old' not on rtl/$unit:$line" ;;
esac
MUTANT_LINE=${text/"$old"/"$new"} awk -v n="$line" \
  'FNR == n { print ENVIRON["MUTANT_LINE"]; next } { print }' "$file" >"$file.new"
mv "$file.new" "$file"
if cmp -s "$file" "rtl/$unit"; then report "ERROR the fault changes nothing"; fi

run=$dir/build/test/run/$test
rc=0
# timeout runs the build in its own process group: stop that group too if
# this script is stopped.
timeout "$limit" make -C "$dir" --no-print-directory BUILD=build VFLAGS="$vflags" \
  "build/test/run/$test/result" >"$dir/make.log" 2>&1 &
tpid=$!
trap 'kill -TERM -- -"$tpid" 2>/dev/null; exit 1' INT TERM
wait "$tpid" || rc=$?
trap - INT TERM
[ "$rc" -ne 124 ] || report "ERROR wall-clock time-out after ${limit} s ($dir/make.log)"
[ -f "$run/result" ] || report "ERROR build failed ($dir/make.log)"
code=$(cat "$run/exit_code")
[ "$code" != 124 ] || report "ERROR simulation time-out ($run/sim.log)"
[ "$(cat "$run/result")" != PASS ] || report "SURVIVED $test"
if grep -q 'watchdog' "$run/sim.log"; then report "KILLED by $test (watchdog)"; fi
if grep -q 'Assertion failed' "$run/sim.log"; then report "KILLED by $test (assertion)"; fi
if grep -qE '^TEST FAILED|%Error|%Fatal' "$run/sim.log"; then report "KILLED by $test (check)"; fi
if [ "$code" = 0 ] && grep -q '^TEST PASSED' "$run/sim.log"; then
  report "KILLED by $test (post-run check)"
fi
report "ERROR crash of $test, exit code $code ($run/sim.log)"
