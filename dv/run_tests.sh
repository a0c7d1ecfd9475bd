#!/usr/bin/env bash
# Runs every test folder (dv/unit/*, dv/sys) in both simulators, folders in parallel.
# Usage: run_tests.sh BUILD_DIR SIM_SCRIPT [FOLDER...]; JOBS sets the parallel folders.
set -u
build=$1
sim=$2
shift 2
folders=("$@")
if [ ${#folders[@]} -eq 0 ]; then
  folders=($(ls -d dv/unit/*/ 2>/dev/null | sed 's:/$::') dv/sys)
fi
jobs=${JOBS:-4}
known=$(grep -o '^| *`[a-z0-9_]*:[a-z0-9_]*`' README.md 2>/dev/null | sed 's/[|` ]//g')

# One folder: build once in Verilator, then every run in both simulators.
run_folder() {
  local dir=$1 name out list top result
  name=$(basename "$dir")
  list="$dir/$name.f"
  top="tb_$name"
  out="$build/$name"
  result="$out/results.txt"
  mkdir -p "$out"
  : >"$result"
  if ! verilator --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
      --x-assign unique --x-initial unique --top-module "$top" \
      -Mdir "$out/obj" -o sim -f "$list" >"$out/build.log" 2>&1; then
    echo "FAIL $name:build:verilator $out/build.log" >>"$result"
    return
  fi
  while read -r run args; do
    [ -z "${run:-}" ] && continue
    case "$run" in \#*) continue ;; esac
    local seed log rc
    seed=$(echo "$args" | sed -n 's/.*+seed=\([0-9]*\).*/\1/p')
    seed=${seed:-1}

    log="$out/$run.verilator.log"
    timeout 1200 "$out/obj/sim" +verilator+seed+"$seed" +verilator+rand+reset+2 $args >"$log" 2>&1
    rc=$?
    grep -q "TEST PASSED" "$log" || rc=1
    echo "$([ $rc -eq 0 ] && echo PASS || echo FAIL) $name:$run:verilator $log" >>"$result"

    log="$out/$run.sim.log"
    timeout 1200 "$sim" "$list" "$top" "$seed" $args >"$log" 2>&1
    rc=$?
    grep -q "TEST PASSED" "$log" || rc=1
    echo "$([ $rc -eq 0 ] && echo PASS || echo FAIL) $name:$run:sim $log" >>"$result"
  done <"$dir/runs"
}

for dir in "${folders[@]}"; do
  [ -f "$dir/runs" ] || continue
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do sleep 2; done
  echo "started $dir"
  run_folder "$dir" &
done
wait

passed=0
failed=0
expected=0
for dir in "${folders[@]}"; do
  [ -f "$dir/runs" ] || continue
  result="$build/$(basename "$dir")/results.txt"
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
  done <"$result"
done
echo "known issues failing as listed: $expected"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
