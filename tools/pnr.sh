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
flow_home=${FLOW_HOME:-/opt/orfs/flow}
root=$PWD
work=$root/build/pnr/$name
synth_dir=$work/synth
results=$work/results/asap7/$top/base
runs=$work/runs.txt
rm -rf "$work"
mkdir -p "$synth_dir" "$results"

# Wall time and peak memory of one step, appended to runs.txt
timed() {
  local step=$1
  shift
  local start status=0
  start=$(date +%s)
  /usr/bin/time -f '%M' -o "$work/$step.mem" "$@" || status=$?
  printf '%-10s %6d s %8d MB exit %d\n' "$step" $(($(date +%s) - start)) \
    $(($(tail -n 1 "$work/$step.mem") / 1024)) "$status" >>"$runs"
  return $status
}

# SYNTHESIS
if ! timed synthesis env TMPDIR=/tmp gatesyn tools/pnr_synth.tcl "$top" "$file_list" syn/vd_top.sdc \
  syn/asap7_slow.tcl "$synth_dir" "$cores" "$parameters" "$defines" "$macro_libs" \
  >"$synth_dir/synth.log" 2>&1; then
  grep -E '^(ERROR|Error)' "$synth_dir/synth.log" || tail -n 20 "$synth_dir/synth.log"
  echo "synthesis failed, see $synth_dir/synth.log"
  exit 1
fi
grep -E 'FLOW-040' "$synth_dir/synth.log" || true

# LAYOUT
# The flow starts from the netlist: both synthesis outputs are in place and make is told
# not to remake them.
cp "$synth_dir/$top.v" "$results/1_2_yosys.v"
cp syn/vd_top.sdc "$results/1_2_yosys.sdc"
flow=(make -f "$flow_home/Makefile" DESIGN_CONFIG="$root/syn/config.mk" FLOW_HOME="$flow_home"
  WORK_HOME="$work" DESIGN_NAME="$top" SYNTH_NETLIST_FILES="$synth_dir/$top.v"
  OPENROAD_EXE=/usr/local/bin/laypnr NUM_CORES="$cores"
  -o "$results/1_2_yosys.v" -o "$results/1_2_yosys.sdc")
status=0
(cd "$work" && timed layout "${flow[@]}" finish) >"$work/flow.log" 2>&1 || status=$?
cat "$runs"
if [ "$status" -ne 0 ]; then
  grep -E '^(\[ERROR|Error|make: \*\*\*)' "$work/flow.log" | tail -n 20 || tail -n 20 "$work/flow.log"
  echo "layout failed, see $work/flow.log"
fi
exit $status
