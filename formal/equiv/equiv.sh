#!/usr/bin/env bash
# Mutant equivalence proofs: runs the SymbiYosys proof formal/equiv/P_ID.sby
# of mutant ID of TABLE (P: the table's block prefix, rt for
# tests/cases/mutants.tsv, else the prefix of tests/cases/P_mutants.tsv),
# from the repository root, in build/formal_equiv/ID/. For a miter proof
# (the .sby reads a file UNIT_mut.sv) it first writes
# build/formal_equiv/ID/UNIT_mut.sv: rtl/UNIT with the table row's fault
# applied by tests/mutant_fault.sh, the function tests/mutant_run.sh applies
# it with, and the module renamed UNIT_mut,
# so that the proof reads the mutant of the table and the unmutated unit side
# by side. Prints PASS or FAIL per task; exits non-zero unless every task
# passes (a missing proof, an undecided task or a crash is no pass).
# usage: bash formal/equiv/equiv.sh TABLE ID
#   e.g. bash formal/equiv/equiv.sh tests/cases/ud_mutants.tsv u07
set -euo pipefail
table=$1
id=$2
case "$(basename "$table")" in
  mutants.tsv) prefix=rt ;;
  *_mutants.tsv) prefix=$(basename "$table" _mutants.tsv) ;;
  *) echo "equiv: $table is not a mutant table" >&2; exit 1 ;;
esac
sby_file=formal/equiv/${prefix}_$id.sby
out=build/formal_equiv/$id
[ -f "$sby_file" ] || { echo "equiv: no $sby_file" >&2; exit 1; }
row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
[ -n "$row" ] || { echo "equiv: no row $id in $table" >&2; exit 1; }
IFS=$'\t' read -r _ _ unit line old new _ <<<"$row"
mod=${unit%.sv}
rm -rf "$out"
mkdir -p "$out"
if grep -q "${mod}_mut.sv" "$sby_file"; then
  # shellcheck source=tests/mutant_fault.sh
  source "$(dirname "$0")/../../tests/mutant_fault.sh"
  msg=$(mutant_fault "rtl/$unit" "$out/$unit" "$line" "$old" "$new") || { echo "equiv: $msg" >&2; exit 1; }
  sed -E "s/^module ${mod}\b/module ${mod}_mut/" "$out/$unit" >"$out/${mod}_mut.sv"
  rm "$out/$unit"
  grep -q "^module ${mod}_mut" "$out/${mod}_mut.sv" || { echo "equiv: module $mod not renamed" >&2; exit 1; }
fi
fail=0
for task in $(sby --dumptasks "$sby_file"); do
  start=$(date +%s)
  sby -f -d "$out/$task" "$sby_file" "$task" >"$out/$task.log" 2>&1 || true
  status=$(cut -d' ' -f1 "$out/$task/status" 2>/dev/null || echo NONE)
  echo "$status  ${prefix}_$id/$task ($(($(date +%s) - start)) s; $out/$task)"
  [ "$status" = PASS ] || fail=1
done
exit $fail
