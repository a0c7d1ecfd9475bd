#!/usr/bin/env bash
set -u
mode=$1
build=$2
top=$3
file_list=$4
platform=$5
threads=$6
shift 6
defines=("$@")

if [[ ! -d $platform/lib/NLDM || ! -d $platform/lef ]]; then
  echo "synth: no ASAP7 platform at '$platform' (set PLATFORM_DIR or FLOW_HOME)" >&2
  exit 1
fi
mkdir -p "$build"

# ONE RUN
# One row of the table below; a field that does not apply is a dash.
run() {
  local name=$1
  local dir=$build/$name
  rm -rf "$dir"
  mkdir -p "$dir"
  local start=$SECONDS
  gatesyn tools/synth.tcl "$name" "$dir" "$file_list" "$platform" "$threads" "${defines[@]}" \
    >"$dir/synth.log" 2>&1
  local rc=$?
  local seconds=$((SECONDS - start))

  if [[ $rc -eq 0 && -s $dir/summary.tsv ]]; then
    local cells macros area slack start_point end_point wide status
    IFS=$'\t' read -r _ cells macros area slack start_point end_point wide <"$dir/summary.tsv"
    if ((slack < 0)); then status=missed; else status=met; fi
    printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t-\n' "$name" "$status" "$seconds" \
      "$cells" "$macros" "$area" "$slack" "${start_point//\$_*_\//\/}" "${end_point//\$_*_\//\/}" "$wide"
    return
  fi

  # Arrays in flops over the memory limit, else the first error of the run.
  local reason
  reason=$(sed -n 's/.*\[WOPT-003\] [^ ]* memory \([^ ]*\) holds \([0-9]*\) bits.*/\1 (\2 bits)/p' \
    "$dir/synth.log" | paste -sd ' ')
  if [[ -n $reason ]]; then
    reason="memory in flops: $reason"
  else
    reason=$(grep -m1 '^ERROR' "$dir/synth.log" | cut -c1-160)
    reason=${reason:-"exit code $rc, no summary"}
  fi
  printf '%s\tfailed\t%s\t-\t-\t-\t-\t-\t-\t-\t%s\n' "$name" "$seconds" "$reason"
}

# UNITS
if [[ $mode == units ]]; then
  names=$(grep -oP '^\s+\Kchb_\w+(?=\s+(#|u_))' "rtl/$top.sv" | sort -u)
elif [[ $mode == top ]]; then
  names=$top
else
  echo "synth: unknown mode '$mode'" >&2
  exit 1
fi
if [[ -z $names ]]; then
  echo "synth: no unit found in rtl/$top.sv" >&2
  exit 1
fi

table=$build/$mode.tsv
printf 'unit\tstatus\tseconds\tcells\tmacros\tarea\tslack\tstart\tend\twide_registers\treason\n' \
  >"$table"
for name in $names; do
  run "$name" >>"$table"
done

# TABLE
awk -F'\t' '
  NR == FNR { for (i = 1; i <= NF; i++) if (length($i) > width[i]) width[i] = length($i); next }
  { for (i = 1; i <= NF; i++) printf "%s%s", sprintf("%-" width[i] "s", $i), (i < NF ? "  " : "\n") }
' "$table" "$table" | tee "$build/$mode.txt"

# Every run must end with the clock met.
! cut -f2 "$table" | tail -n +2 | grep -qv '^met$'
