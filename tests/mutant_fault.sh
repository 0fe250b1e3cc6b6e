# shellcheck shell=bash
# One table row's fault, for tests/mutant_run.sh and formal/equiv/equiv.sh,
# so that an equivalence proof reads the very fault that a mutant run puts in.
# mutant_fault SRC DST LINE OLD NEW writes DST: SRC with the text OLD, found
# exactly once on line LINE, replaced by NEW. On a stale row (no file, OLD not
# on the line or more than once) or a fault that changes nothing it leaves no
# DST, prints the reason and returns 1.
mutant_fault() {
  local src=$1 dst=$2 line=$3 old=$4 new=$5 text
  [ -f "$src" ] || { echo "stale table: no file $src"; return 1; }
  text=$(sed -n "${line}p" "$src")
  case "$text" in
    *"$old"*"$old"*) echo "stale table: '$old' more than once on $src:$line"; return 1 ;;
    *"$old"*) ;;
    *) echo "stale table: '$old' not on $src:$line"; return 1 ;;
  esac
  MUTANT_LINE=${text/"$old"/"$new"} awk -v n="$line" \
    'FNR == n { print ENVIRON["MUTANT_LINE"]; next } { print }' "$src" >"$dst"
  if cmp -s "$dst" "$src"; then
    rm -f "$dst"
    echo "the fault changes nothing"
    return 1
  fi
}
