#!/usr/bin/env bash
# Compile and run one test in the event-driven simulator (Poppy).
# Usage: sim.sh FILELIST TOP SEED [PLUSARGS...]
# A run with +random_init starts every flop of the design from a random two-state value.
set -u
list=$1
top=$2
seed=$3
shift 3
extra=()
for a in "$@"; do
  case "$a" in
    +random_init) extra+=(--two-state=random:"$seed" --two-state-module chb_fabric_adapter) ;;
  esac
done
exec poppy sim -f "$list" --top "$top" --seed "$seed" "${extra[@]}" "$@"
