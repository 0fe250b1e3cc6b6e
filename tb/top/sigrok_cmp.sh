#!/usr/bin/env bash
# Second opinion on the recorded write data: sigrok-cli's parallel decoder on
# the bus VCD, clocked on the rising edge of the lane-0 write strobe, one run
# per byte lane (the decoder takes eight data lines), against the write data
# read back from the buffer. Usage: sigrok_cmp.sh VCD RECORDED DATA_W
set -euo pipefail

vcd=$1
recorded=$2
data_w=$3
lanes=$((data_w / 8))

command -v sigrok-cli >/dev/null || { echo "sigrok-cli not found" >&2; exit 1; }
[ -s "$vcd" ] || { echo "no VCD $vcd" >&2; exit 1; }
[ -s "$recorded" ] || { echo "no recorded write data in $recorded" >&2; exit 1; }

for ((lane = 0; lane < lanes; lane++)); do
  opts="clk=sg_wr0_n:clock_edge=rising"
  for ((bit = 0; bit < 8; bit++)); do
    opts+=":d${bit}=sg_d$((8 * lane + bit))"
  done
  sigrok-cli -I vcd -i "$vcd" -P "parallel:${opts}" -A parallel=items \
    | awk '{ print $NF }' > "lane${lane}.txt"
done

# Lane 0 is the low byte; build one hex word a line, most significant first.
files=()
for ((lane = lanes - 1; lane >= 0; lane--)); do files+=("lane${lane}.txt"); done
# Words in lower-case hex without leading zeros on both sides.
normalize() { tr 'A-F' 'a-f' | sed -e 's/^0*//' -e 's/^$/0/'; }
paste -d '\0' "${files[@]}" | normalize > decoded.txt
normalize < "$recorded" > recorded.txt

n_dec=$(wc -l < decoded.txt)
n_rec=$(wc -l < recorded.txt)
echo "sigrok: ${n_dec} word(s) decoded, ${n_rec} recorded"
[ "$n_dec" -gt 0 ] || { echo "sigrok: empty decode" >&2; exit 1; }
if ! diff decoded.txt recorded.txt > diff.txt; then
  echo "sigrok: decoded write data differs from the buffer:" >&2
  cat diff.txt >&2
  exit 1
fi
echo "sigrok: all ${n_dec} words match"
