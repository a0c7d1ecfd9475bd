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
# Compiled designs are kept in SIM_WORK and shared by later runs. A run from a random
# start state compiles afresh, because a kept design was not seen to change with the
# two-state options.
if [ -n "${SIM_WORK:-}" ] && [ ${#extra[@]} -eq 0 ]; then
  mkdir -p "$SIM_WORK"
  extra+=(--cache "$SIM_WORK")
fi
exec poppy sim -f "$list" --top "$top" --seed "$seed" "${extra[@]}" "$@"
