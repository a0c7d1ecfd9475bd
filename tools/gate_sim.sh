#!/usr/bin/env bash
set -u
build=$1
platform=$2
netlist=$3
top=$4
shift 4
sources=("$@")
cells=$platform/verilog/stdcell

if [[ ! -s $netlist ]]; then
  echo "gate-sim: no netlist at $netlist" >&2
  exit 1
fi
mkdir -p "$build"

# The kit's cell models without their timing, and the models of the RAM macros. Every
# flop of the netlist starts unknown.
log=$build/$top.log
start=$SECONDS
poppy sim --top "$top" --seed 1 -nospecify +incdir+rtl "$netlist" syn/models/*.sv \
  "$cells"/asap7sc7p5t_*_RVT_TT_*.v "$cells/empty.v" "${sources[@]}" >"$log" 2>&1
rc=$?
echo "gate-sim: exit $rc after $((SECONDS - start)) s" >>"$log"
grep -E 'RESULT|TEST PASSED|TEST FAILED|Error|gate-sim:' "$log" | head -20
((rc == 0)) && grep -q 'TEST PASSED' "$log"
