#!/usr/bin/env bash
# Runs every test folder (dv/unit/*, dv/sys) in both simulators.
# Usage: run_tests.sh BUILD_DIR SIM_SCRIPT [FOLDER...]
set -u
build=$1
sim=$2
shift 2
folders=("$@")
if [ ${#folders[@]} -eq 0 ]; then
  folders=($(ls -d dv/unit/*/ 2>/dev/null | sed 's:/$::') dv/sys)
fi

passed=0
failed=0
expected=0
failures=()
known=$(grep -o '^| *`[a-z0-9_]*:[a-z0-9_]*`' README.md 2>/dev/null | sed 's/[|` ]//g')

record() {
  local id=$1 status=$2 base=${1%:*}
  if [ "$status" -eq 0 ]; then
    passed=$((passed + 1))
    echo "PASS $id"
  elif echo "$known" | grep -qx "$base"; then
    expected=$((expected + 1))
    echo "XFAIL $id (a known issue in the README, log in $3)"
  else
    failed=$((failed + 1))
    failures+=("$id")
    echo "FAIL $id (log in $3)"
  fi
}

for dir in "${folders[@]}"; do
  [ -f "$dir/runs" ] || continue
  name=$(basename "$dir")
  list="$dir/$name.f"
  top="tb_$name"
  out="$build/$name"
  mkdir -p "$out"

  # VERILATOR BUILD
  if ! verilator --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
      --x-assign unique --x-initial unique --top-module "$top" \
      -Mdir "$out/obj" -o sim -f "$list" >"$out/build.log" 2>&1; then
    record "$name:build" 1 "$out/build.log"
    continue
  fi

  while read -r run args; do
    [ -z "${run:-}" ] && continue
    case "$run" in \#*) continue ;; esac
    id="$name:$run"
    seed=$(echo "$args" | sed -n 's/.*+seed=\([0-9]*\).*/\1/p')
    seed=${seed:-1}

    log="$out/$run.verilator.log"
    timeout 900 "$out/obj/sim" +verilator+seed+"$seed" +verilator+rand+reset+2 $args >"$log" 2>&1
    rc=$?
    grep -q "TEST PASSED" "$log" || rc=1
    record "$id:verilator" $rc "$log"

    log="$out/$run.sim.log"
    timeout 900 "$sim" "$list" "$top" "$seed" $args >"$log" 2>&1
    rc=$?
    grep -q "TEST PASSED" "$log" || rc=1
    record "$id:sim" $rc "$log"
  done <"$dir/runs"
done

for f in "${failures[@]}"; do echo "failed: $f"; done
echo "known issues failing as listed: $expected"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
