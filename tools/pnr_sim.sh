#!/usr/bin/env bash
set -euo pipefail

# ARGUMENTS
# name, top, file list, parameters (name=value words), defines, cores, macro libraries,
# macro simulation models (a file list)
name=$1
top=$2
parameters=${4:-}
macro_models=${8:-}
flow_home=${FLOW_HOME:-/opt/orfs/flow}
root=$PWD
work=$root/build/pnr/$name
sim_dir=$work/sim
if [ "$top" != vd_top ]; then
  echo "the gate-level test runs on vd_top only"
  exit 1
fi

# NETLIST
# The routed netlist where there is one, else the synthesized one
netlist=$work/results/asap7/$top/base/6_final.v
[ -s "$netlist" ] || netlist=$work/synth/$top.v
if [ ! -s "$netlist" ]; then
  echo "no netlist of $name, run the layout first"
  exit 1
fi
rm -rf "$sim_dir"
mkdir -p "$sim_dir"

# FILES
{
  echo "$root/dv/gate/tb_gate.sv"
  echo "$netlist"
  ls "$flow_home"/platforms/asap7/verilog/stdcell/*RVT*.v
  echo "$flow_home/platforms/asap7/verilog/stdcell/empty.v"
  if [ -n "$macro_models" ]; then
    echo "-f $root/$macro_models"
  fi
} >"$sim_dir/files.f"

options=(--top tb_gate --seed 1 -nospecify)
for parameter in $parameters; do
  options+=(-G "$parameter")
done

# RUN
# The netlist starts from unknown values: no two-state start is given.
start=$(date +%s)
status=0
/usr/bin/time -f '%M' -o "$sim_dir/time.txt" poppy sim -f "$sim_dir/files.f" "${options[@]}" \
  >"$sim_dir/sim.log" 2>&1 || status=$?
grep -E 'passed|Error|error|= 0x|cycles with' "$sim_dir/sim.log" | head -n 30 || true
if [ "$status" -eq 0 ] && ! grep -q 'gate-level reset test passed' "$sim_dir/sim.log"; then
  echo "the test did not reach its end, see $sim_dir/sim.log"
  status=1
fi
printf 'gate sim %6d s %8d MB exit %d (%s)\n' $(($(date +%s) - start)) \
  $(($(tail -n 1 "$sim_dir/time.txt") / 1024)) "$status" "$(basename "$netlist")"
exit $status
