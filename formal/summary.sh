#!/usr/bin/env bash
# Prints the result of every proof task and fails on any but PASS, except a FAIL that the
# README lists as a known issue (`formal:NAME-TASK`). A time-out or error always fails.
set -u
known=$(grep -o '^| *`formal:[a-z0-9_-]*`' README.md 2>/dev/null | sed 's/[|` ]//g')
passed=0
failed=0
expected=0
for file in "$@"; do
  if [ ! -s "$file" ]; then
    echo "no result in $file"
    failed=$((failed + 1))
    continue
  fi
  read -r run result rest <"$file"
  if [ "$result" = PASS ]; then
    passed=$((passed + 1))
    cat "$file"
  elif [ "$result" = FAIL ] && echo "$known" | grep -qx "formal:$run"; then
    expected=$((expected + 1))
    echo "$(cat "$file")  known issue in the README"
  else
    failed=$((failed + 1))
    cat "$file"
  fi
done
echo "formal: $passed passed, $failed failed, $expected failing as listed in the known issues"
[ "$failed" -eq 0 ]
