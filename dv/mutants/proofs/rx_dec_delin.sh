#!/usr/bin/env bash
set -euo pipefail
root=$(cd "$(dirname "$0")/../../.." && pwd)
table=$root/dv/mutants/table.tsv
rtl=$root/rtl
rows=${*:-15 26}
work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

# The delineation stage is checked with the lane count that vt_rx_dec gives it
# (STAT_LANES, one more than the columns of a word).
columns=$(sed -n 's/^ *localparam int COL_N *= *\([0-9]*\);.*/\1/p' "$rtl/common/vt_pkg.sv")
lanes=$((columns + 1))

status=0
for row in $rows; do
  IFS=$'\t' read -r id path line kind op test old new < <(awk -F'\t' -v id="$row" '$1 == id' "$table")
  if [ "$path" != rtl/vt_rx_dec/vt_rx_dec_delin.sv ]; then
    echo "row $row: not a row of vt_rx_dec_delin"
    exit 1
  fi

  # mutant copy
  gate=$work/gate_$row.sv
  python3 - "$root/$path" "$gate" "$line" "$old" "$new" <<'PY'
import sys
source, target, line, old, new = sys.argv[1], sys.argv[2], int(sys.argv[3]), sys.argv[4], sys.argv[5]
lines = open(source).read().split("\n")
text = lines[line - 1]
if text.strip() != old:
    sys.exit("line %d no longer holds the row's text" % line)
lines[line - 1] = text[:len(text) - len(text.lstrip())] + new
open(target, "w").write("\n".join(lines))
PY

  # equivalence of every output, from matched registers
  read="read_slang -D SYNTHESIS $rtl/common/vt_pkg.sv"
  top="--top vt_rx_dec_delin -G LANE_N=$lanes"
  if yosys -m slang -q -l "$work/row_$row.log" -p "
      $read $root/$path $top
      prep -top vt_rx_dec_delin
      rename vt_rx_dec_delin gold
      design -stash gold
      $read $gate $top
      prep -top vt_rx_dec_delin
      rename vt_rx_dec_delin gate
      design -stash gate
      design -copy-from gold -as gold gold
      design -copy-from gate -as gate gate
      equiv_make gold gate equiv
      hierarchy -top equiv
      equiv_simple
      equiv_induct
      equiv_status -assert" > /dev/null 2>&1; then
    echo "row $row: equivalent"
  else
    grep -i 'unproven\|error' "$work/row_$row.log" | head -5 || true
    echo "row $row: NOT PROVEN"
    status=1
  fi
done
exit $status
