#!/usr/bin/env bash
# Equivalence of a planted copy with the product, one module alone.
# Usage: mutant_equiv.sh WORK MODULE [DEFINE...]
# MUTANT_EQUIV_BUDGET is the wall-clock budget of the check in seconds (1200).
set -u
work=$(realpath "$1")
module=$2
shift 2
root=$(realpath "$(dirname "$0")/..")
budget=${MUTANT_EQUIV_BUDGET:-1200}
platform=${PLATFORM_DIR:-${FLOW_HOME:-}/platforms/asap7}
dir=$work/equiv
rm -rf "$dir"
mkdir -p "$dir/in"

# SOURCES
# The file list of the product, read from each tree, with the options given.
options=(--top "$module" --blackbox chb_ram_1p --blackbox chb_ram_1r1w --boxes-by-parameters)
for name in "$@"; do
  options+=(-D "$name")
done
sources() {
  local tree=$1
  grep -v '^\s*$' "$root/rtl/chb_rtl.f" | sed "s#^rtl/#$tree/rtl/#"
}

# LIBRARIES
libs=()
for group in AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz; do
  libs+=("$platform/lib/NLDM/asap7sc7p5t_$group")
done
for lib in "${libs[@]}"; do
  [[ -f $lib ]] || {
    echo "mutant_equiv: no Liberty file $lib (set PLATFORM_DIR or FLOW_HOME)" >&2
    exit 5
  }
done

# REFERENCE AND NETLIST
cd "$dir" || exit 5
gatesyn ref "${options[@]}" -I "$root/rtl" -o in/ref.v --findings in/ref.findings \
  $(sources "$root") >ref.log 2>&1 || {
  echo "mutant_equiv: reference not written, see $dir/ref.log" >&2
  exit 5
}
lib_options=()
for lib in "${libs[@]}"; do
  lib_options+=(--lib "$lib")
done
gatesyn "${options[@]}" "${lib_options[@]}" --period 1739 --same-polarity \
  --dont-use 'SDF*' --dont-use 'ICG*' --tie-cells TIELOx1_ASAP7_75t_R L TIEHIx1_ASAP7_75t_R H \
  --stages in/stages -o in/net.v -I "$work/rtl" $(sources "$work") >synth.log 2>&1 || {
  echo "mutant_equiv: mutant not synthesized, see $dir/synth.log" >&2
  exit 5
}

# JOB
quoted=$(printf "'%s', " "${libs[@]}")
cat >job.yaml <<EOF
input_paths:
  - [in/ref.v, in/ref.v.boxes]
  - [in/net.v, in/ref.v.boxes]
verilog_design1_top: $module
verilog_design2_top: $module
liberty_files: [${quoted%, }]
mode: replace
golden_x: free
coarse_cells: true
clock: [clk_i]
hints: [in/stages]
report_json: report.json
log_file: check.log
budget_wall_s: $budget
threads: 1
EOF

# Only exit 0 is a proof; 2 is no answer within the budget.
start=$SECONDS
eqcheck --config job.yaml >check.out 2>&1
rc=$?
echo "mutant_equiv: $module exit $rc after $((SECONDS - start)) s: $(grep -m1 'Verdict' check.out)"
exit "$rc"
