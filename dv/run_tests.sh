#!/usr/bin/env bash
# Runs test folders (by default every dv/sys_* and dv/unit/* folder) in both simulators.
# Usage: run_tests.sh BUILD_DIR SIM_SCRIPT [FOLDER...]
# JOBS runs in parallel (one a core), of which at most SYSTEM_SIM_JOBS (3) are system
# runs in the event-driven simulator; RUN_LIMIT is the wall-clock limit of one run in
# seconds (1200), and a run that reaches it fails.
# A folder holds NAME.f with the top tb_NAME, or a file model that names the folder whose
# build it runs. A run line may hold the word ci=verilator or ci=sim, which keeps the run
# to that simulator unless BOTH_SIMS=1.
# A run that fails is excused as a known issue only when the README's known-issues table
# lists it (FOLDER:RUN) with the targets it may miss, it ended with the line
# "TEST FAILED: target misses only", and every failure it printed is a "TARGET MISS:" line
# of a listed target.
set -u
# One build or one run, as a job of the schedule below
if [ "${1:-}" = --job ]; then
  job_mode=1
  shift
fi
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
export SYSTEM_SIM_JOBS=${SYSTEM_SIM_JOBS:-3}
export build sim
# One line per known issue: FOLDER:RUN and the targets whose miss it excuses
known=$(sed -n 's/^| *`\([a-z0-9_]*:[a-z0-9_]*\)` *| *\([^|]*\)|.*/\1 \2/p' README.md 2>/dev/null | tr -d '`,')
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
  # A folder may add Verilator options in verilator.flags, which come last and so override
  # the optimization below. Compiling the C++ takes most of a unit build and the unit runs
  # are short, so only the model's fast path is optimized, as for the system model.
  if verilator --binary --timing --assert --coverage-line --coverage-user -j 2 \
      -Wno-fatal -Wno-lint -Wno-style \
      --x-assign unique --x-initial unique --top-module "tb_$name" \
      -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O0 \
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
if [ -n "${job_mode:-}" ]; then
  case "${folders[0]}" in
    build) build_folder "${folders[1]}" ;;
    run)
      IFS=$'\t' read -r d r k a < <(sed -n "${folders[1]}p" "$build/runs.txt")
      run_one "$d" "$r" "$k" "$a"
      ;;
  esac
  exit 0
fi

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

# SCHEDULE
# One make run holds every build and run. Only models that a Verilator run needs are
# built, and each Verilator run waits for its own model alone. The event-driven runs
# need no build, so they are listed before the Verilator runs and keep the cores busy
# while the models build. Folders keep their order, so long system runs start first.
self=$(realpath "$0")
{
  printf 'SHELL := bash\n.PHONY: all\n'
  models=$(awk -F'\t' '$3 == "verilator" {print $1}' "$build/runs.txt" |
    while read -r dir; do model_of "$dir"; done | awk '!seen[$0]++')
  goals=""
  for model in $models; do
    goals+=" build-$(basename "$model")"
    printf 'build-%s:\n\t@bash %s --job %s %s build %s >>%s/results.txt\n' "$(basename "$model")" \
      "$self" "$build" "$sim" "$model" "$build"
  done
  for kind in sim verilator; do
    awk -F'\t' -v kind="$kind" '$3 == kind {print NR "\t" $1}' "$build/runs.txt" | {
      lanes=()
      while IFS=$'\t' read -r number dir; do
        need=""
        [ "$kind" = verilator ] && need="build-$(basename "$(model_of "$dir")")"
        # An event-driven system run takes 3 to 4 GB, so they run in SYSTEM_SIM_JOBS
        # lanes, each run after the one before it in its lane.
        case "$kind:$(model_of "$dir")" in
          sim:dv/sys*)
            [ ${#lanes[@]} -ge "$SYSTEM_SIM_JOBS" ] && need="run-${lanes[-$SYSTEM_SIM_JOBS]}"
            lanes+=("$number")
            ;;
        esac
        printf 'run-%s: %s\n\t@bash %s --job %s %s run %s >>%s/results.txt\n' "$number" "$need" \
          "$self" "$build" "$sim" "$number" "$build"
      done
    }
    goals+=" $(awk -F'\t' -v kind="$kind" '$3 == kind {printf " run-%d", NR}' "$build/runs.txt")"
  done
  printf 'all:%s\n' "$goals"
} >"$build/jobs.mk"
: >"$build/results.txt"
env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make -s -k -j "$JOBS" -f "$build/jobs.mk" all

# Targets missed by a failed run, when its log shows no other failure. The simulators
# print their own error and fatal lines, so every such line other than the end of a run
# that missed targets only is a failure of its own.
target_misses() {
  grep -qx 'TEST FAILED: target misses only' "$1" || return 1
  if grep -E 'ERROR|%Error|FATAL|%Fatal' "$1" | grep -v 'TEST FAILED: target misses only' |
      grep -qvE '^%Error: .*: Verilog \$stop$'; then
    return 1
  fi
  sed -n 's/^TARGET MISS: \([a-z0-9_]*\) .*/\1/p' "$1" | sort -u | grep .
}

passed=0
failed=0
expected=0
wall=0
cpu=0
while read -r status id log seconds cpu_seconds; do
  base=${id%:*}
  wall=$((wall + ${seconds:-0}))
  cpu=$((cpu + ${cpu_seconds:-0}))
  listed=$(echo "$known" | awk -v id="$base" '$1 == id {$1 = ""; print}')
  if [ "$status" = PASS ]; then
    passed=$((passed + 1))
    echo "PASS $id (${seconds:-?} s, ${cpu_seconds:-?} s CPU)"
  elif [ -n "$listed" ] && missed=$(target_misses "$log") &&
      [ -z "$(echo "$missed" | grep -vxF -f <(echo "$listed" | tr ' ' '\n' | grep .))" ]; then
    expected=$((expected + 1))
    echo "XFAIL $id (missed $(echo $missed), a known issue in the README, log in $log)"
  elif [ -n "$listed" ]; then
    failed=$((failed + 1))
    echo "FAIL $id (listed in the README for$listed only, log in $log)"
  else
    failed=$((failed + 1))
    echo "FAIL $id (log in $log)"
  fi
done < <(sort -k2 "$build/results.txt")
echo "known issues failing as listed: $expected"
echo "$passed passed, $failed failed"
echo "builds and runs took $wall s one after the other, $cpu s of CPU"
[ "$failed" -eq 0 ]
