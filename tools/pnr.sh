#!/usr/bin/env bash
set -u
build=$1
file_list=$2
platform=$3
threads=$4
cores=$5
budget=$6
shift 6
units=("$@")

if [[ -z ${FLOW_HOME:-} || ! -f $FLOW_HOME/Makefile ]]; then
  echo "pnr: no OpenROAD-flow-scripts at FLOW_HOME" >&2
  exit 1
fi
root=$PWD
mkdir -p "$build"
build=$(cd "$build" && pwd)
lib_dir=$platform/lib/NLDM
cell_libs="$lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"

# SYNTHESIS
# The stages of the run guide the equivalence check.
synthesize() {
  local unit=$1
  local dir=$build/$unit/syn
  rm -rf "$dir"
  mkdir -p "$dir"
  SYN_STAGES=1 gatesyn tools/synth.tcl "$unit" "$dir" "$file_list" "$platform" "$threads" \
    CHB_MACROS >"$dir/synth.log" 2>&1 && [[ -s $dir/$unit.v ]]
}

# LAYOUT
# The stock flow takes the netlist as it is (SYNTH_NETLIST_FILES). The ports' virtual
# clock follows the clock tree (tools/pnr_clocks.tcl).
layout() {
  local unit=$1
  local dir=$build/$unit
  rm -rf "$dir/flow" "$dir/lef"
  mkdir -p "$dir/flow"
  python3 syn/macro_lef.py "$platform/lef" "$dir/lef" $(basename -s .sv syn/models/*.sv) || return 1
  make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" UNIT="$unit" \
    UNIT_NETLIST="$dir/syn/$unit.v" MACRO_LEF_DIR="$dir/lef" WORK_HOME="$dir/flow" \
    NUM_CORES="$cores" OPENROAD_EXE="$(command -v laypnr)" \
    POST_FLOORPLAN_TCL="$root/tools/pnr_clocks.tcl" >"$dir/flow.log" 2>&1
}

# EQUIVALENCE
# The checker refuses inputs in its working folder, so they lie one folder below.
prove() {
  local unit=$1
  local dir=$build/$unit/eq
  local results=$build/$unit/flow/results/asap7/$unit/base
  rm -rf "$dir"
  mkdir -p "$dir/in"
  [[ -s $results/6_final.v ]] || return 5
  cp "$results/6_final.v" "$dir/in/net.v"
  cp -r "$build/$unit/syn/stages" "$dir/in/stages"

  # The macros are black boxes, compared at their pins.
  local boxes=()
  local model
  for model in syn/models/*.sv; do
    boxes+=(--blackbox "$(basename "$model" .sv)")
  done
  gatesyn ref --top "$unit" --ignore-assertions "${boxes[@]}" -o "$dir/in/ref.v" \
    --findings "$dir/in/findings.txt" -f "$file_list" syn/models/*.sv +define+CHB_MACROS \
    >"$dir/ref.log" 2>&1 || return 4

  # The stages of synthesis name the macros too, and read them from the same boxes.
  local stage
  for stage in "$dir"/in/stages/*.v; do
    cat "$dir/in/ref.v.boxes" >>"$stage"
  done

  # An x of the RTL may take any value only where the reference has one.
  local golden_x=free
  if grep -qE '^(x|undriven|full_case|parallel_case) ' "$dir/in/findings.txt"; then
    golden_x=dont_care
  fi
  {
    echo "input_paths:"
    echo "  - ['in/ref.v', 'in/ref.v.boxes']"
    echo "  - ['in/net.v', 'in/ref.v.boxes']"
    echo "verilog_design1_top: '$unit'"
    echo "verilog_design2_top: '$unit'"
    echo "liberty_files: [$(printf "'%s', " $cell_libs | sed 's/, $//')]"
    echo "mode: replace"
    echo "golden_x: $golden_x"
    echo "coarse_cells: true"
    echo "clock: ['clk_i']"
    echo "hints: ['in/stages']"
    echo "report_json: 'report.json'"
    echo "budget_wall_s: $budget"
    echo "threads: $cores"
  } >"$dir/job.yaml"
  (cd "$dir" && eqcheck --config job.yaml >eqcheck.log 2>&1)
}

# UNITS
table=$build/pnr.tsv
printf 'unit\tsynthesis\tlayout\tequivalence\t%s\n' "$(python3 syn/layout_report.py --header)" >"$table"
status=0
for unit in "${units[@]}"; do
  start=$SECONDS
  synth=failed
  place=-
  equal=-
  figures=-
  if synthesize "$unit"; then
    synth=ok
    if layout "$unit"; then place=ok; else place=failed; fi
    figures=$(python3 syn/layout_report.py "$build/$unit/flow" "$unit") || status=1
    prove "$unit"
    rc=$?
    if ((rc == 0)); then equal=proved; else equal="exit $rc"; fi
  fi
  [[ $synth == ok && $place == ok && $equal == proved ]] || status=1
  printf '%s\t%s\t%s\t%s\t%s\n' "$unit" "$synth" "$place" "$equal" "$figures" >>"$table"
  echo "pnr: $unit done in $((SECONDS - start)) s" >&2
done

column -t -s $'\t' "$table" | tee "$build/pnr.txt"
exit $status
