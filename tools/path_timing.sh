#!/usr/bin/env bash
# Timing of the lane read path across units
#
# Usage: tools/path_timing.sh [STAGE | synth]

set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"

BUILD_DIR=${BUILD_DIR:-$root/build}
export BUILD_DIR
FLOW_HOME=${FLOW_HOME:?FLOW_HOME must point at OpenROAD-flow-scripts}
export TMPDIR=${TMPDIR:-/tmp}
stage=${1:-}
work_results=$BUILD_DIR/pnr/imt_blk_work/results/asap7/imt_blk_work/base
work_netlist=$work_results/6_final.v
work_spef=$work_results/6_final.spef
case $stage in
  '') ;;
  synth)
    work_netlist=$BUILD_DIR/synth/imt_blk_work/netlist.v
    work_spef=none
    ;;
  *)
    work_netlist=$work_results/timing_$stage/imt_blk_work.v
    work_spef=$work_results/timing_$stage/imt_blk_work.spef
    ;;
esac
out_dir=$BUILD_DIR/path/${stage:-final}
mkdir -p "$out_dir"

fail() {
  echo "path: FAILED: $*" >&2
  exit 1
}

# Check the routed working blocks and the bank views
for file in "$work_netlist" \
            "$BUILD_DIR/views/imt_blk_bank/imt_blk_bank_WC.lib" \
            "$BUILD_DIR/views/imt_blk_bank/imt_blk_bank_BC.lib"; do
  [ -s "$file" ] || fail "no $file, run tools/pnr_block.sh imt_blk_work imt_blk_bank first"
done

# Synthesize the two end units unless their netlists are there
for unit_list in imt_iter_ctl:rtl/imt_decoder.f imt_siso_lane:rtl/imt_siso_lane.f; do
  unit=${unit_list%%:*}
  if [ ! -s "$BUILD_DIR/synth/$unit/netlist.v" ]; then
    echo "path: synthesis of $unit"
    tools/synth_top.sh "$unit" "${unit_list#*:}"
  fi
done

# Time the joined netlists
echo "path: timing, log in $out_dir/timing.log"
start=$(date +%s)
status=0
PLATFORM_DIR=$FLOW_HOME/platforms/asap7 \
PART_VIEW_DIR=$BUILD_DIR/views/imt_blk_bank \
PATH_NETLISTS="$BUILD_DIR/synth/imt_iter_ctl/netlist.v $BUILD_DIR/synth/imt_siso_lane/netlist.v $work_netlist" \
WORK_SPEF=$work_spef \
PATH_REPORT=$out_dir/paths.rpt \
  /usr/bin/time -v -o "$out_dir/time.txt" laypnr -exit syn/pnr/path/read_path.tcl \
  > "$out_dir/timing.log" 2>&1 || status=$?
[ "$status" -eq 0 ] || { tail -20 "$out_dir/timing.log"; fail "timer exited with $status"; }
grep -q '^@@end' "$out_dir/paths.rpt" || fail "path report cut short"

# Print the slack of every path
echo "path: done in $(( $(date +%s) - start )) s, peak $(awk '/Maximum resident/ { print $NF }' "$out_dir/time.txt") kB"
awk '
  /^@@path/ { name = $2 " " $3; next }
  /slack \((MET|VIOLATED)\)/ && name != "" { print "path: " name ": " $1 " ps " $3; name = "" }
' "$out_dir/paths.rpt"
awk '/^@@path/ { name = $2 " " $3 } /No paths found/ { print "path: " name ": no path" }' "$out_dir/paths.rpt"
