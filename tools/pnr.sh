#!/usr/bin/env bash
set -u
build=$1
file_list=$2
platform=$3
threads=$4
cores=$5
budget=$6
jobs=$7
shift 7
units=("$@")

if [[ -z ${FLOW_HOME:-} || ! -f $FLOW_HOME/Makefile ]]; then
  echo "pnr: no OpenROAD-flow-scripts at FLOW_HOME" >&2
  exit 1
fi
if [[ ! -x /usr/bin/time ]]; then
  echo "pnr: no GNU time at /usr/bin/time to measure the runs" >&2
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
# The stock flow takes the netlist as it is (SYNTH_NETLIST_FILES).
layout() {
  local unit=$1
  local dir=$build/$unit
  rm -rf "$dir/flow" "$dir/lef"
  mkdir -p "$dir/flow"
  python3 syn/macro_lef.py "$platform/lef" "$dir/lef" $(basename -s .sv syn/models/*.sv) || return 1
  make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" UNIT="$unit" \
    UNIT_NETLIST="$dir/syn/$unit.v" MACRO_LEF_DIR="$dir/lef" WORK_HOME="$dir/flow" \
    NUM_CORES="$cores" OPENROAD_EXE="$(command -v laypnr)" >"$dir/flow.log" 2>&1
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
    if gzip -t "$stage" 2>/dev/null; then
      python3 - "$stage" "$dir/in/ref.v.boxes" <<'PACKED' || return 4
import gzip, struct, sys, zlib
# gatesyn packs the stages of a large unit with gzip, in its short form, and keeps the
# length of the text that this form stands for in the header's time field. eqcheck reads
# one gzip member only and refuses a stage whose text passes that length, so the boxes
# go inside the one member and the length grows by theirs.
path, boxes = sys.argv[1], open(sys.argv[2], "rb").read()
raw = open(path, "rb").read()
if raw[3] != 16:
    sys.exit(f"{path}: a packed stage has a header other than the one expected")
end = raw.index(b"\0", 10) + 1
text = gzip.decompress(raw) + boxes
length = struct.unpack("<I", raw[4:8])[0] + len(boxes)
packer = zlib.compressobj(6, zlib.DEFLATED, -15)
body = packer.compress(text) + packer.flush()
with open(path, "wb") as handle:
    handle.write(raw[:4] + struct.pack("<I", length) + raw[8:end] + body)
    handle.write(struct.pack("<II", zlib.crc32(text), len(text) & 0xFFFFFFFF))
PACKED
    else
      cat "$dir/in/ref.v.boxes" >>"$stage"
    fi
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

# ONE UNIT
# Each step runs under GNU time, which gives the peak resident memory of its largest
# process. The row lands in the unit's own folder, so units can run side by side.
measured() {
  local record=$1
  shift
  /usr/bin/time -o "$record" -f '%e %M' bash -c '"$@"' step "$@"
}

peak_mb() {
  local record most=0 kb
  for record in "$@"; do
    [[ -s $record ]] || continue
    kb=$(tail -n 1 "$record" | cut -d' ' -f2)
    [[ $kb =~ ^[0-9]+$ ]] && ((kb > most)) && most=$kb
  done
  echo $(((most + 1023) / 1024))
}

run_unit() {
  local unit=$1
  local dir=$build/$unit
  local start=$SECONDS
  local synth=failed place=- equal=- pass=1
  local figures
  figures=$(python3 syn/layout_report.py --header | sed 's/[^\t]*/-/g')
  mkdir -p "$dir"
  rm -f "$dir"/*.time "$dir/row.tsv"
  if measured "$dir/synth.time" synthesize "$unit"; then
    synth=ok
    if measured "$dir/layout.time" layout "$unit"; then place=ok; else place=failed; fi
    figures=$(python3 syn/layout_report.py "$dir/flow" "$unit") || pass=0
    measured "$dir/proof.time" prove "$unit"
    local rc=$?
    if ((rc == 0)); then equal=proved; else equal="exit $rc"; fi
  fi
  [[ $synth == ok && $place == ok && $equal == proved ]] || pass=0
  printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$unit" "$synth" "$place" "$equal" "$figures" \
    "$((SECONDS - start))" "$(peak_mb "$dir"/*.time)" >"$dir/row.tsv"
  echo "pnr: $unit done in $((SECONDS - start)) s" >&2
  ((pass))
}

# UNITS
# Up to PNR_JOBS units at once, each with PNR_CORES cores for layout.
export -f synthesize layout prove measured peak_mb run_unit
export build file_list platform threads cores budget root cell_libs
status=0
running=0
for unit in "${units[@]}"; do
  if ((running >= jobs)); then
    wait -n || status=1
    ((running--))
  fi
  run_unit "$unit" &
  ((running++))
done
while ((running > 0)); do
  wait -n || status=1
  ((running--))
done

table=$build/pnr.tsv
printf 'unit\tsynthesis\tlayout\tequivalence\t%s\tseconds\tpeak_mb\n' \
  "$(python3 syn/layout_report.py --header)" >"$table"
for unit in "${units[@]}"; do
  if [[ -s $build/$unit/row.tsv ]]; then
    cat "$build/$unit/row.tsv" >>"$table"
  else
    printf '%s\tno result\n' "$unit" >>"$table"
    status=1
  fi
done

column -t -s $'\t' "$table" | tee "$build/pnr.txt"
exit $status
