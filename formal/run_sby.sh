#!/usr/bin/env bash
set -u
[ $# -eq 2 ] || {
  echo "usage: run_sby.sh NAME-TASK OUT_DIR" >&2
  exit 2
}
run=$1
out=$(realpath -m "$2")
name=${run%-*}
task=${run##*-}
sby=formal/$name.sby
dir=$out/$run
mkdir -p "$out"

mode=$(sed -n "s/^$task: *mode *//p" "$sby")
depth=$(sed -n "s/^$task: *depth *//p" "$sby")
known=1
case "$mode" in
  prove) reach=unbounded ;;
  bmc) reach="depth $depth" ;;
  cover) reach="cover, depth $depth" ;;
  *)
    reach="no mode"
    known=0
    ;;
esac

start=$(date +%s)
(cd formal && timeout "${FORMAL_TIMEOUT:-600}" sby -f -d "$dir" "$name.sby" "$task") \
  >"$out/$run.log" 2>&1
rc=$?
secs=$(($(date +%s) - start))

# Anything but a PASS that sby wrote itself counts as a failure.
status=$(awk 'NR == 1 {print $1}' "$dir/status" 2>/dev/null)
if [ "$rc" -eq 124 ]; then
  status=TIMEOUT
elif [ -z "$status" ] || [ "$known" -eq 0 ]; then
  status=ERROR
fi
printf '%-24s %-8s %-20s %5d s\n' "$run" "$status" "$reach" "$secs" >"$out/$run.result"
