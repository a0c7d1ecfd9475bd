#!/usr/bin/env bash
# Merges the Verilator coverage of the test runs and reports the RTL's line and branch
# coverage and its cover points against the requirement.
# Usage: report.sh OUT_DIR DATA_DIR...
set -uo pipefail
out=$1
shift
target=90
mkdir -p "$out"
known=$(grep -o '^| *`coverage:[a-z]*`' README.md 2>/dev/null | sed 's/[|` ]//g')

mapfile -t data < <(find "$@" -name '*.dat' 2>/dev/null | sort)
if [ ${#data[@]} -eq 0 ]; then
  echo "coverage: no coverage data under $*, run make test first"
  exit 1
fi
verilator_coverage --write "$out/merged.dat" "${data[@]}" >/dev/null || exit 1

# EXCLUSIONS
# Each line of dv/coverage/exclusions is a regular expression over RTL source lines and
# its reason, separated by a tab.
omit=()
while IFS=$'\t' read -r pattern reason; do
  case "$pattern" in '' | \#*) continue ;; esac
  [ -n "${reason:-}" ] || { echo "coverage: exclusion without a reason: $pattern"; exit 1; }
  omit+=(--omit-lines "$pattern")
done <dv/coverage/exclusions

# LINES AND BRANCHES OF rtl/
lcov_opts=(--quiet --rc branch_coverage=1 --ignore-errors unused,empty,inconsistent,source)
for type in line branch user; do
  verilator_coverage --filter-type "$type" --write-info "$out/$type.all.info" "$out/merged.dat" \
    || exit 1
  lcov "${lcov_opts[@]}" --extract "$out/$type.all.info" 'rtl/*' "${omit[@]}" \
    -o "$out/$type.info" >"$out/lcov.log" 2>&1 || { cat "$out/lcov.log"; exit 1; }
done

figure() {
  # hit, found and percentage of lines (LH, LF) or branches (BRH, BRF) in an info file
  awk -F: -v h="$2" -v f="$3" '$1 == h {hit += $2} $1 == f {all += $2}
    END {printf "%d %d %.1f\n", hit, all, all ? 100 * hit / all : 0}' "$1"
}
read -r line_hit line_all line_pct < <(figure "$out/line.info" LH LF)
read -r br_hit br_all br_pct < <(figure "$out/branch.info" BRH BRF)

# COVER POINTS
# One user point per CHB_COVER line of the RTL, named from the source.
awk -F'[:,]' '/^SF:/ {file = $2} /^DA:/ {count[file " " $2] += $3}
  END {for (k in count) print k, count[k]}' "$out/user.info" | sort -k1,1 -k2,2n |
  while read -r file number count; do
    name=$(head -n "$number" "$file" | grep 'CHB_COVER(' | tail -n 1 |
      sed -n 's/.*CHB_COVER(\([a-z0-9_]*\).*/\1/p')
    printf '%-34s %-34s %d\n' "$file:$number" "${name:-?}" "$count"
  done >"$out/cover_points.txt"
cover_all=$(wc -l <"$out/cover_points.txt")
cover_hit=$(awk '$3 > 0' "$out/cover_points.txt" | wc -l)
declared=$(grep -c '^ *`CHB_COVER(' rtl/*.sv | awk -F: '{n += $2} END {print n}')

# FILES WITHOUT DATA
# An RTL module that no test folder with data compiles has no coverage at all. A module
# that is compiled but holds only instances has no points, and is not listed.
: >"$out/unmeasured.txt"
# A list may name further lists with -f, which are followed.
expand() {
  local list
  for list in "$@"; do
    echo "$list"
    expand $(sed -n 's/^-f *//p' "$list")
  done
}
# A folder that runs the model of another (its file model) compiles that folder's list.
lists=$(for data_file in "${data[@]}"; do
  dir=$(find dv -type d -name "$(basename "$(dirname "$data_file")")" | head -n 1)
  [ -f "$dir/model" ] && dir=$(cat "$dir/model")
  expand $(find dv -path "*/$(basename "$dir")/$(basename "$dir").f")
done | sort -u)
for file in $(grep -l '^module ' rtl/*.sv); do
  grep -qx "$file" $lists || echo "$file" >>"$out/unmeasured.txt"
done

# REPORT
status=0
check() {
  local name=$1 met=$2 text=$3
  if [ "$met" -eq 1 ]; then
    echo "PASS coverage:$name $text"
  elif echo "$known" | grep -qx "coverage:$name"; then
    echo "XFAIL coverage:$name $text (a known issue in the README)"
  else
    echo "FAIL coverage:$name $text"
    status=1
  fi
}
echo "coverage data: ${#data[@]} runs merged into $out/merged.dat"
echo "exclusions: $((${#omit[@]} / 2)) patterns from dv/coverage/exclusions"
check line "$(awk -v p="$line_pct" -v t=$target 'BEGIN {print (p >= t)}')" \
  "lines $line_pct% ($line_hit of $line_all), target $target%"
check branch "$(awk -v p="$br_pct" -v t=$target 'BEGIN {print (p >= t)}')" \
  "branches $br_pct% ($br_hit of $br_all), target $target%"
check cover "$([ "$cover_hit" -eq "$declared" ] && echo 1 || echo 0)" \
  "cover points hit $cover_hit of $declared declared ($cover_all measured)"
check files "$([ -s "$out/unmeasured.txt" ] && echo 0 || echo 1)" \
  "RTL files without coverage data: $(wc -l <"$out/unmeasured.txt")"
sed 's/^/  not measured: /' "$out/unmeasured.txt"
awk '$3 == 0 {print "  cover point not hit: " $1 " " $2}' "$out/cover_points.txt"
echo "per file: $out/line.info, $out/branch.info; cover points: $out/cover_points.txt"
exit $status
