#!/usr/bin/env bash
set -u
build=$1
netlist=$2
platform=$3
cells=$platform/verilog/stdcell

if [[ ! -s $netlist ]]; then
  echo "gate-sim: no netlist at $netlist (make synth writes it)" >&2
  exit 1
fi
mkdir -p "$build"

# The kit's cell models without their timing, and the models of the RAM macros.
poppy sim --top tb_gate --seed 1 -nospecify +incdir+rtl rtl/chb_pkg.sv "$netlist" syn/models/*.sv \
  "$cells"/asap7sc7p5t_*_RVT_TT_*.v "$cells/empty.v" syn/tb_gate.sv >"$build/gate.log" 2>&1
rc=$?
grep -E '^RESULT|Error' "$build/gate.log" | head -20
((rc == 0)) && grep -q '^RESULT gate pass' "$build/gate.log"
