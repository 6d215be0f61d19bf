#!/usr/bin/env bash
set -euo pipefail

# ARGUMENTS
top=$1
out_dir=$5
mkdir -p "$out_dir"
log=$out_dir/synth.log
summary=$out_dir/summary.txt
rm -f "$summary" "$out_dir/$top.v"

# SYNTHESIS
status=0
TMPDIR=/tmp gatesyn tools/synth.tcl "$@" >"$log" 2>&1 || status=$?
if [ ! -s "$summary" ]; then
  grep -E '^(ERROR|Warning)' "$log" || tail -n 20 "$log"
  echo "synthesis failed, see $log"
  exit 1
fi

# RAM BOX SHAPES
{
  echo
  echo "RAM BLACK BOXES (instance, depth x width)"
  # gatesyn folds repeated notes into one "N more like these" line, which names no box
  if grep -q 'SV-071\] [0-9]* more like these' "$log"; then
    echo "(gatesyn folded some SV-071 notes, so shapes named only there are missing)"
  fi
  { grep -o 'SV-071\] .* stands for .*' "$log" || true; } | sort -u |
    sed -E "s/.* (vd_ram_[a-z0-9_]+__[0-9a-f]+) stands for .*DEPTH\(32'sh([0-9a-f]+)\).*\.WIDTH\(32'sh([0-9a-f]+)\).*/\1 \2 \3/" |
    while read -r box depth width; do
      grep -E "^ *$box " "$out_dir/$top.v" | awk '{ sub(/^\\/, "", $2); print $2 }' |
        while read -r instance; do
          printf '%-36s %5d x %d\n' "$instance" "$((16#$depth))" "$((16#$width))"
        done
    done | sort
} >>"$summary"

# UNITS
units=$(python3 tools/synth_units.py "$out_dir/$top.v" "$out_dir/reports/cells.rpt")
{
  echo
  echo "CELLS, REGISTERS AND AREA BY UNIT"
  echo "Logic counts with the unit of the nearest register or RAM that it feeds."
  echo "$units"
} >>"$summary"

# WARNINGS
latch_warnings=$(grep -cE '\[SV-22[67]\]' "$log" || true)
echo "Latch warnings of the reading: $latch_warnings" >>"$summary"

cat "$summary"
if [ "$status" -ne 0 ]; then
  grep -E "^(ERROR|synthesis failed)" "$log" || true
fi
exit $status
