#!/usr/bin/env bash
# Runs test folders (by default every dv/sys_* and dv/unit/* folder) in both simulators.
# Usage: run_tests.sh BUILD_DIR SIM_SCRIPT [FOLDER...]
# JOBS runs in parallel (one a core); RUN_LIMIT is the wall-clock limit of one run in
# seconds (1200), and a run that reaches it fails.
# A folder holds NAME.f with the top tb_NAME, or a file model that names the folder whose
# build it runs. A run line may hold the word ci=verilator or ci=sim, which keeps the run
# to that simulator unless BOTH_SIMS=1.
set -u
build=$1
sim=$2
shift 2
folders=("$@")
if [ ${#folders[@]} -eq 0 ]; then
  folders=($(ls -d dv/sys_*/ dv/unit/*/ 2>/dev/null | sed 's:/$::'))
fi
export JOBS=${JOBS:-$(nproc)}
export RUN_LIMIT=${RUN_LIMIT:-1200}
export BOTH_SIMS=${BOTH_SIMS:-0}
export build sim
known=$(grep -o '^| *`[a-z0-9_]*:[a-z0-9_]*`' README.md 2>/dev/null | sed 's/[|` ]//g')
mkdir -p "$build"

# Wall-clock and CPU seconds of this shell and its children so far, into spent. The
# times builtin is read through a file, since in a pipe it would run in a child.
cost() {
  times >"$1"
  spent="$SECONDS $(tail -n 1 "$1" | awk '{for (i = 1; i <= 2; i++) {split($i, t, "m"); cpu += 60 * t[1] + t[2]}
    printf "%.0f", cpu}')"
}

# Folder whose file list, top and Verilator model a folder runs
model_of() {
  if [ -f "$1/model" ]; then cat "$1/model"; else echo "$1"; fi
}

# BUILD (Verilator, one binary per model folder)
build_folder() {
  local dir=$1 name out spent
  name=$(basename "$dir")
  out="$build/$name"
  mkdir -p "$out"
  # A folder may add Verilator options in verilator.flags.
  if verilator --binary --timing --assert --coverage-line --coverage-user -j 2 \
      -Wno-fatal -Wno-lint -Wno-style \
      --x-assign unique --x-initial unique --top-module "tb_$name" \
      $(cat "$dir/verilator.flags" 2>/dev/null) \
      -Mdir "$out/obj" -o sim dv/coverage/rtl_only.vlt -f "$dir/$name.f" \
      >"$out/build.log" 2>&1; then
    cost "$out/build.times"
    echo "PASS $name:build:verilator $out/build.log $spent"
  else
    cost "$out/build.times"
    echo "FAIL $name:build:verilator $out/build.log $spent"
  fi
}

# ONE RUN in one simulator
run_one() {
  local dir=$1 run=$2 kind=$3 args=$4 name model top out log seed rc spent
  name=$(basename "$dir")
  model=$(model_of "$dir")
  top=$(basename "$model")
  out="$build/$name"
  mkdir -p "$out"
  seed=$(echo "$args" | sed -n 's/.*+seed=\([0-9]*\).*/\1/p')
  seed=${seed:-1}
  log="$out/$run.$kind.log"
  case "$kind" in verilator | sim) ;; *) echo "FAIL $name:$run:$kind $dir/runs"; return ;; esac
  if [ "$kind" = verilator ]; then
    [ -x "$build/$top/obj/sim" ] || { echo "FAIL $name:$run:$kind $build/$top/build.log"; return; }
    timeout "$RUN_LIMIT" "$build/$top/obj/sim" +verilator+seed+"$seed" +verilator+rand+reset+2 \
      +verilator+coverage+file+"$out/$run.dat" $args >"$log" 2>&1
  else
    timeout "$RUN_LIMIT" "$sim" "$model/$top.f" "tb_$top" "$seed" $args >"$log" 2>&1
  fi
  rc=$?
  [ $rc -eq 124 ] && echo "ERROR: wall-clock limit of $RUN_LIMIT s reached" >>"$log"
  grep -q "TEST PASSED" "$log" || rc=1
  cost "$log.times"
  echo "$([ $rc -eq 0 ] && echo PASS || echo FAIL) $name:$run:$kind $log $spent"
}
export -f cost model_of build_folder run_one

list=()
for dir in "${folders[@]}"; do
  [ -f "$dir/runs" ] && list+=("$dir")
done

# RUNS, in the order of the folders, so long system runs start first
for dir in "${list[@]}"; do
  rm -f "$build/$(basename "$dir")"/*.dat
  while read -r run args; do
    [ -z "${run:-}" ] && continue
    case "$run" in \#*) continue ;; esac
    only=$(echo " $args " | sed -n 's/.* ci=\([a-z]*\) .*/\1/p')
    args=$(echo " $args " | sed 's/ ci=[a-z]* / /; s/^ *//; s/ *$//')
    kinds="verilator sim"
    [ "$BOTH_SIMS" != 1 ] && [ -n "$only" ] && kinds=$only
    for kind in $kinds; do
      printf '%s\t%s\t%s\t%s\n' "$dir" "$run" "$kind" "$args"
    done
  done <"$dir/runs"
done >"$build/runs.txt"

# Only models that a Verilator run needs are built.
awk -F'\t' '$3 == "verilator" {print $1}' "$build/runs.txt" | while read -r dir; do model_of "$dir"; done |
  awk '!seen[$0]++' | xargs -P 4 -I{} bash -c 'build_folder {}' >"$build/results.txt"
xargs -P "$JOBS" -d '\n' -I{} bash -c 'IFS=$'"'"'\t'"'"' read -r d r k a <<<"{}"; run_one "$d" "$r" "$k" "$a"' \
  <"$build/runs.txt" >>"$build/results.txt"

passed=0
failed=0
expected=0
wall=0
cpu=0
while read -r status id log seconds cpu_seconds; do
  base=${id%:*}
  wall=$((wall + ${seconds:-0}))
  cpu=$((cpu + ${cpu_seconds:-0}))
  if [ "$status" = PASS ]; then
    passed=$((passed + 1))
    echo "PASS $id (${seconds:-?} s, ${cpu_seconds:-?} s CPU)"
  elif echo "$known" | grep -qx "$base"; then
    expected=$((expected + 1))
    echo "XFAIL $id (a known issue in the README, log in $log)"
  else
    failed=$((failed + 1))
    echo "FAIL $id (log in $log)"
  fi
done < <(sort -k2 "$build/results.txt")
echo "known issues failing as listed: $expected"
echo "$passed passed, $failed failed"
echo "builds and runs took $wall s one after the other, $cpu s of CPU"
[ "$failed" -eq 0 ]
