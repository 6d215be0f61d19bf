#!/usr/bin/env bash
set -euo pipefail

# ARGUMENTS
# name, top, file list, parameters (name=value words), defines, cores, macro libraries,
# macro simulation models (a file list), test list
name=$1
top=$2
parameters=${4:-}
cores=${6:-2}
macro_models=${8:-}
tests=${9:-dv/gate/netlist.list}
flow_home=${FLOW_HOME:-/opt/orfs/flow}
root=$PWD
work=$root/build/pnr/$name
sim_dir=$work/sim
if [ "$top" != vd_top ]; then
  echo "the gate-level tests run on vd_top only"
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
# Each test names its testbench, and the netlist with its models is added to it.
{
  echo "$netlist"
  ls "$flow_home"/platforms/asap7/verilog/stdcell/*RVT*.v
  echo "$flow_home/platforms/asap7/verilog/stdcell/empty.v"
  if [ -n "$macro_models" ]; then
    echo "-f $root/$macro_models"
  fi
} >"$sim_dir/netlist.f"

options="-nospecify --timescale 1ns/1ps --threads 1"
for parameter in $parameters; do
  options+=" -G$parameter"
done

# RUN
# The netlist starts from unknown values: no two-state start is given. A test passes only with
# its pass line, so one that stops early fails.
start=$(date +%s)
status=0
python3 "$root/scripts/run_tests.py" --list "$tests" --jobs "$cores" --log-dir "$sim_dir" \
  --run "/usr/bin/time -f 'peak memory %M kB' poppy sim -f {filelist} -f $sim_dir/netlist.f --top {top} --seed {seed} $options {args}" ||
  status=$?
for log in "$sim_dir"/*.log; do
  grep -H -E '^checks [0-9]+, failures|cycles with every|^peak memory' "$log" || true
done
printf 'gate sim %6d s exit %d (%s)\n' $(($(date +%s) - start)) "$status" "$(basename "$netlist")"
exit $status
