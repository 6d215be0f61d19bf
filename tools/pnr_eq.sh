#!/usr/bin/env bash
set -euo pipefail

# ARGUMENTS
# name, top, file list, parameters (name=value words), defines, cores, macro libraries
name=$1
top=$2
file_list=$3
parameters=${4:-}
defines=${5:-}
cores=${6:-4}
macro_libs=${7:-}
root=$PWD
work=$root/build/pnr/$name
netlist=$work/results/asap7/$top/base/6_final.v
eq_dir=$work/eq
inputs=$eq_dir/in
if [ ! -s "$netlist" ]; then
  echo "no routed netlist $netlist, run the layout first"
  exit 1
fi
rm -rf "$eq_dir"
mkdir -p "$inputs"

# LIBRARIES
mapfile -t libs < <(tclsh <<TCL
set ::env(FLOW_HOME) [expr {[info exists ::env(FLOW_HOME)] ? \$::env(FLOW_HOME) : "/opt/orfs/flow"}]
source syn/asap7_slow.tcl
set macro_files {}
foreach pattern {$macro_libs} {
  lappend macro_files {*}[lsort [glob -directory \$lib_dir \$pattern]]
}
puts [join [concat \$lib_files \$macro_files] "\n"]
TCL
)
lib_options=()
for lib in "${libs[@]}"; do
  lib_options+=(--lib "$lib")
done

# REFERENCE
ref_options=(--top "$top" --boxes-by-parameters -I rtl --threads "$cores")
for parameter in $parameters; do
  ref_options+=(-G "$parameter")
done
for define in $defines; do
  ref_options+=(-D "$define")
done
if [ -z "$macro_libs" ]; then
  ref_options+=(--blackbox vd_ram_1r1w --blackbox vd_ram_sp)
fi
TMPDIR=/tmp gatesyn ref "${ref_options[@]}" "${lib_options[@]}" -o "$inputs/ref.v" \
  --findings "$inputs/findings.txt" -f "$file_list" >"$eq_dir/ref.log" 2>&1 ||
  { tail -n 20 "$eq_dir/ref.log"; echo "reference failed, see $eq_dir/ref.log"; exit 1; }
cp "$netlist" "$inputs/net.v"
cp -r "$work/synth/stages" "$inputs/stages"

# JOB
# x and don't-care findings of the reference decide golden_x
golden_x=free
if grep -qE '^(x|undriven|full_case|parallel_case)\b' "$inputs/findings.txt"; then
  golden_x=dont_care
fi
quoted=$(printf "'%s', " "${libs[@]}")
{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/net.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  echo "liberty_files: [${quoted%, }]"
  echo "mode: replace"
  echo "golden_x: $golden_x"
  echo "coarse_cells: true"
  echo "clock: ['clk']"
  echo "hints: ['in/stages']"
  echo "threads: $cores"
  echo "budget_wall_s: 3000"
  echo "report_json: report.json"
  echo "log_file: eqcheck.log"
} >"$eq_dir/job.yaml"

# CHECK
# Only exit 0 is a pass; 2 is no answer.
start=$(date +%s)
status=0
(cd "$eq_dir" && /usr/bin/time -f '%M' -o time.txt eqcheck --config job.yaml >run.log 2>&1) || status=$?
tail -n 5 "$eq_dir/run.log"
printf 'equivalence %6d s %8d MB exit %d\n' $(($(date +%s) - start)) \
  $(($(tail -n 1 "$eq_dir/time.txt") / 1024)) "$status" | tee -a "$work/runs.txt"
exit $status
