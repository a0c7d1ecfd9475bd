#!/usr/bin/env bash
set -u
[ $# -eq 1 ] || {
  echo "usage: run_faults.sh OUT_DIR" >&2
  exit 2
}
out=$1
mkdir -p "$out"
caught=0
missed=0

while IFS='|' read -r name harness file text repl prop; do
  [ -z "$name" ] && continue
  case "$name" in \#*) continue ;; esac
  dir=$out/$name
  mkdir -p "$dir"
  copy=$dir/$(basename "$file")
  TEXT=$text REPL=$repl python3 -c '
import os, sys
src = open(sys.argv[1]).read()
text, repl = os.environ["TEXT"], os.environ["REPL"]
if src.count(text) != 1:
    sys.exit("fault text not found once in " + sys.argv[1])
open(sys.argv[2], "w").write(src.replace(text, repl))
' "$file" "$copy" || { echo "MISSED $name (fault could not be planted)"; missed=$((missed + 1)); continue; }
  sed "s#^$file\$#$copy#" dv/unit/props/props.f >"$dir/props.f"
  if ! verilator --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
      --top-module tb_props -Mdir "$dir/obj" -o sim -f "$dir/props.f" >"$dir/build.log" 2>&1; then
    echo "MISSED $name (copy does not build, log in $dir/build.log)"
    missed=$((missed + 1))
    continue
  fi
  # The units' own assertions may fire first, so errors do not stop the run.
  "$dir/obj/sim" +verilator+error+limit+1000 +seed=1 +harness="$harness" +flow=0 >"$dir/run.log" 2>&1
  if grep -Eq "Assertion failed in tb_props\.u_[a-z]+\.$prop:" "$dir/run.log"; then
    echo "CAUGHT $name by $prop"
    caught=$((caught + 1))
  else
    echo "MISSED $name (log in $dir/run.log)"
    missed=$((missed + 1))
  fi
done <dv/unit/props/faults

echo "$caught caught, $missed missed"
[ "$missed" -eq 0 ]
