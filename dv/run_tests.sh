#!/usr/bin/env bash
# Runs test folders (by default every dv/unit/* and the system CI set dv/sys_ci) in both simulators.
# Usage: run_tests.sh BUILD_DIR SIM_SCRIPT [FOLDER...]
# JOBS runs in parallel (6); RUN_LIMIT is the wall-clock limit of one run in seconds (1200).
set -u
build=$1
sim=$2
shift 2
folders=("$@")
if [ ${#folders[@]} -eq 0 ]; then
  folders=($(ls -d dv/unit/*/ dv/sys_ci/ 2>/dev/null | sed 's:/$::'))
fi
export JOBS=${JOBS:-6}
export RUN_LIMIT=${RUN_LIMIT:-1200}
export build sim
known=$(grep -o '^| *`[a-z0-9_]*:[a-z0-9_]*`' README.md 2>/dev/null | sed 's/[|` ]//g')
mkdir -p "$build"

# BUILD (Verilator, one binary per folder)
build_folder() {
  local dir=$1 name out
  name=$(basename "$dir")
  out="$build/$name"
  mkdir -p "$out"
  rm -f "$out"/*.dat
  # A folder may add Verilator options in verilator.flags (the largest models build at -O0).
  if verilator --binary --timing --assert --coverage-line --coverage-user -j 2 \
      -Wno-fatal -Wno-lint -Wno-style \
      --x-assign unique --x-initial unique --top-module "tb_$name" \
      $(cat "$dir/verilator.flags" 2>/dev/null) \
      -Mdir "$out/obj" -o sim dv/coverage/rtl_only.vlt -f "$dir/$name.f" \
      >"$out/build.log" 2>&1; then
    echo "PASS $name:build:verilator $out/build.log"
  else
    echo "FAIL $name:build:verilator $out/build.log"
  fi
}

# ONE RUN in one simulator
run_one() {
  local dir=$1 run=$2 kind=$3 args=$4 name out log seed rc
  name=$(basename "$dir")
  out="$build/$name"
  seed=$(echo "$args" | sed -n 's/.*+seed=\([0-9]*\).*/\1/p')
  seed=${seed:-1}
  log="$out/$run.$kind.log"
  if [ "$kind" = verilator ]; then
    [ -x "$out/obj/sim" ] || { echo "FAIL $name:$run:$kind $out/build.log"; return; }
    timeout "$RUN_LIMIT" "$out/obj/sim" +verilator+seed+"$seed" +verilator+rand+reset+2 \
      +verilator+coverage+file+"$out/$run.dat" $args >"$log" 2>&1
  else
    timeout "$RUN_LIMIT" "$sim" "$dir/$name.f" "tb_$name" "$seed" $args >"$log" 2>&1
  fi
  rc=$?
  grep -q "TEST PASSED" "$log" || rc=1
  echo "$([ $rc -eq 0 ] && echo PASS || echo FAIL) $name:$run:$kind $log"
}
export -f build_folder run_one

list=()
for dir in "${folders[@]}"; do
  [ -f "$dir/runs" ] && list+=("$dir")
done

printf '%s\n' "${list[@]}" | xargs -P 4 -I{} bash -c 'build_folder {}' >"$build/results.txt"
for dir in "${list[@]}"; do
  while read -r run args; do
    [ -z "${run:-}" ] && continue
    case "$run" in \#*) continue ;; esac
    for kind in verilator sim; do
      printf '%s\t%s\t%s\t%s\n' "$dir" "$run" "$kind" "$args"
    done
  done <"$dir/runs"
done | xargs -P "$JOBS" -d '\n' -I{} bash -c 'IFS=$'"'"'\t'"'"' read -r d r k a <<<"{}"; run_one "$d" "$r" "$k" "$a"' \
  >>"$build/results.txt"

passed=0
failed=0
expected=0
while read -r status id log; do
  base=${id%:*}
  if [ "$status" = PASS ]; then
    passed=$((passed + 1))
    echo "PASS $id"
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
[ "$failed" -eq 0 ]
