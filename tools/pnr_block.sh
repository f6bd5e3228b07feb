#!/usr/bin/env bash
# Layout of a block over hard partitions
#
# Usage: tools/pnr_block.sh BLOCK PART [TARGET]

set -euo pipefail

usage="usage: tools/pnr_block.sh BLOCK PART [TARGET]"
block=${1:?$usage}
part=${2:?$usage}
target=${3:-finish}
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"

BUILD_DIR=${BUILD_DIR:-$root/build}
export BUILD_DIR
FLOW_HOME=${FLOW_HOME:?FLOW_HOME must point at OpenROAD-flow-scripts}
export TMPDIR=${TMPDIR:-/tmp}
PYTHON=${PYTHON:-python3}
threads=${SYNTH_THREADS:-$(nproc)}
settings=$root/syn/pnr/$block.mk
part_work=$BUILD_DIR/pnr/$part
part_results=$part_work/results/asap7/$part/base
work=$BUILD_DIR/pnr/$block
synth_dir=$BUILD_DIR/synth/$block
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM

fail() {
  echo "pnr: $block: FAILED: $*" >&2
  exit 1
}

[ -f "$settings" ] || fail "no layout settings $settings"
file_list=$(awk '$1 == "UNIT_FILE_LIST" { print $3 }' "$settings")
[ -n "$file_list" ] || fail "UNIT_FILE_LIST missing in $settings"

# Lay out the partition and write its abstract
# PNR_PART_REUSE=1 keeps views from an earlier run.
views=("$part_results/$part.lef" "$part_results/${part}_WC.lib" "$part_results/${part}_BC.lib")
if [ "${PNR_PART_REUSE:-0}" = 1 ] && [ -s "${views[0]}" ] && [ -s "${views[1]}" ] && [ -s "${views[2]}" ]; then
  echo "pnr: $block: reusing the views of $part in $part_results"
else
  echo "pnr: $block: layout and abstract of $part"
  part_start=$(date +%s)
  /usr/bin/time -v -o "$BUILD_DIR/pnr/$part.time" tools/pnr_unit.sh "$part" generate_abstract
  echo "pnr: $block: $part laid out in $(( $(date +%s) - part_start )) s"
fi
for view in "${views[@]}"; do
  [ -s "$view" ] || fail "no view $view"
done

# Name each corner's library apart
# Both views are written as library imt_blk_bank, and the timer keeps the
# first of two libraries of one name.
view_dir=$BUILD_DIR/views/$part
mkdir -p "$view_dir"
cp "${views[0]}" "$view_dir/"
cp "$part_results/6_final.gds" "$view_dir/$part.gds"
for corner in WC BC; do
  sed "1,5s/^library ($part)/library (${part}_$corner)/" "$part_results/${part}_$corner.lib" \
    > "$view_dir/${part}_$corner.lib"
  grep -q "^library (${part}_$corner)" "$view_dir/${part}_$corner.lib" || fail "library of the $corner view not renamed"
done

# Flatten the file list, leaving out the partition and the SRAM model
# PNR_SYNTH_REUSE=1 keeps the netlist of an earlier run.
if [ "${PNR_SYNTH_REUSE:-0}" = 1 ] && [ -s "$synth_dir/netlist.v" ]; then
  echo "pnr: $block: reusing the netlist in $synth_dir"
else
  mkdir -p "$synth_dir"
  rm -rf "$synth_dir"/{run.tcl,run.log,netlist.v,summary.txt,results.rpt,paths.rpt,cells.rpt,sources.f,libs.txt,stages}
  sources=()
  include_dirs=()
  expand_list() {
    local list=$1 word
    [ -f "$list" ] || fail "file list $list not found"
    while read -r word; do
      case "$word" in
        ''|'#'*|'//'*) ;;
        +incdir+*) include_dirs+=("${word#+incdir+}") ;;
        -f) ;;
        *.f) expand_list "$word" ;;
        rtl/macros/*) ;;
        *)
          [ -f "$word" ] || fail "source $word not found"
          if grep -qE "^\s*module\s+$part\b" "$word"; then
            echo "pnr: $block: leaving out $word, $part is a hard partition"
          else
            sources+=("$word")
          fi
          ;;
      esac
    done < <(tr -s ' \t' '\n\n' < "$list")
  }
  expand_list "$file_list"

  # Take the slow-corner cells and the partition's slow view last
  libs=(
    "$lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz"
    "$lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz"
    "$lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz"
    "$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"
    "$lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"
    "$lib_dir/fakeram7_64x256.lib"
    "$view_dir/${part}_WC.lib"
  )
  {
    for dir in "${include_dirs[@]}"; do echo "+incdir+$dir"; done
    printf '%s\n' "${sources[@]}"
  } > "$synth_dir/sources.f"
  printf '%s\n' "${libs[@]}" > "$synth_dir/libs.txt"

  # Synthesize the block around the partition cells
  {
    echo "set_thread_count $threads"
    echo "read_liberty {${libs[*]}}"
    echo "set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}"
    echo "set_memory_limit 8192"
    echo "set_tie_cells -high {TIEHIx1_ASAP7_75t_R H} -low {TIELOx1_ASAP7_75t_R L}"
    printf 'read_rtl -top %s' "$block"
    for dir in "${include_dirs[@]}"; do printf ' -include %s' "$dir"; done
    printf ' %s' "${sources[@]}"
    echo
    echo "set_design_rules -same_polarity"
    echo "link_design $block"
    echo "read_sdc $root/syn/imt_top.sdc"
    echo "synthesize -stages $synth_dir/stages"
    echo "write_netlist $synth_dir/netlist.v"
    echo "puts \"@@section results\""
    echo "report_results"
    echo "puts \"@@section paths\""
    echo "report_checks -path_count 10"
    echo "puts \"@@section cells\""
    echo "report_cell_usage"
    echo "puts \"@@section end\""
  } > "$synth_dir/run.tcl"
  echo "pnr: $block: synthesis, ${#sources[@]} sources, log in $synth_dir/run.log"
  start=$(date +%s)
  gatesyn --run-record "$synth_dir/run.json" "$synth_dir/run.tcl" > "$synth_dir/run.log" 2>&1 ||
    { tail -20 "$synth_dir/run.log"; fail "synthesis failed"; }
  awk -v dir="$synth_dir" '
    /^@@section / { name = $2; next }
    name != "" && name != "end" { print > (dir "/" name ".rpt") }
  ' "$synth_dir/run.log"
  [ -s "$synth_dir/netlist.v" ] || fail "no netlist written"
  instances=$(grep -cE "^\s*$part\s" "$synth_dir/netlist.v" || true)
  [ "$instances" -gt 0 ] || fail "no $part instance in the netlist"
  {
    echo "top                  $block"
    echo "partition            $part x $instances"
    awk '/^(cells|registers|area|worst slack|peak memory) /' "$synth_dir/results.rpt"
    echo "runtime_s            $(( $(date +%s) - start ))"
  } > "$synth_dir/summary.txt"
  sed "s/^/pnr: $block: /" "$synth_dir/summary.txt"
fi

# Run the flow with the partition as a macro
echo "pnr: $block: layout up to $target, log in $work/flow.log"
rm -rf "$work"
mkdir -p "$work"
start=$(date +%s)
status=0
(
  cd "$work"
  /usr/bin/time -v -o "$work/time.txt" make -f "$FLOW_HOME/Makefile" \
    DESIGN_CONFIG="$root/syn/config.mk" \
    UNIT="$block" \
    PART="$part" \
    PART_VIEW_DIR="$view_dir" \
    WORK_HOME="$work" \
    OPENROAD_EXE="$(command -v laypnr)" \
    SYNTH_NETLIST_FILES="$synth_dir/netlist.v" \
    NUM_CORES="${NUM_CORES:-$(nproc)}" \
    "$target"
) > "$work/flow.log" 2>&1 || status=$?
echo "layout_runtime_s     $(( $(date +%s) - start ))" > "$work/runtime.txt"
awk '/Maximum resident set size/ { print "layout_peak_kb       " $NF }' "$work/time.txt" >> "$work/runtime.txt" || true
[ "$status" -eq 0 ] || { tail -30 "$work/flow.log"; fail "flow exited with $status"; }
[ "$target" = finish ] || { echo "pnr: $block: stopped after $target"; exit 0; }

logs=$work/logs/asap7/$block/base
results=$work/results/asap7/$block/base
if grep -h '^\[ERROR' "$logs"/*.log; then
  fail "errors in the flow logs"
fi

# Prove the routed netlist
echo "pnr: $block: equivalence of the routed netlist"
equiv_status=0
tools/equiv_unit.sh "$block" "$file_list" "$results/6_final.v" || equiv_status=$?

# Check the reports
echo "pnr: $block: reports"
report_status=0
"$PYTHON" scripts/pnr_report.py --build-dir "$BUILD_DIR" --equiv-dir "$BUILD_DIR/eqcheck/routed" "$block" ||
  report_status=1
[ "$report_status" -eq 0 ] || fail "layout checks failed"
[ "$equiv_status" -eq 0 ] || fail "routed netlist not proved equal to the RTL"
echo "pnr: $block: passed"
