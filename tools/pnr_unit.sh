#!/usr/bin/env bash
# Layout of one unit
#
# Usage: tools/pnr_unit.sh UNIT [TARGET]
# Synthesizes UNIT with gatesyn, runs the OpenROAD flow on the netlist up to
# TARGET (finish by default) with laypnr in place of openroad, proves the
# routed netlist equal to the RTL with eqcheck and checks the layout reports.

set -euo pipefail

unit=${1:?usage: tools/pnr_unit.sh UNIT [TARGET]}
target=${2:-finish}
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"

BUILD_DIR=${BUILD_DIR:-$root/build}
export BUILD_DIR
FLOW_HOME=${FLOW_HOME:?FLOW_HOME must point at OpenROAD-flow-scripts}
export TMPDIR=${TMPDIR:-/tmp}
PYTHON=${PYTHON:-python3}
settings=$root/syn/pnr/$unit.mk
work=$BUILD_DIR/pnr/$unit

fail() {
  echo "pnr: $unit: FAILED: $*" >&2
  exit 1
}

[ -f "$settings" ] || fail "no layout settings $settings"
file_list=$(awk '$1 == "UNIT_FILE_LIST" { print $3 }' "$settings")
[ -n "$file_list" ] || fail "UNIT_FILE_LIST missing in $settings"

# Synthesize the unit, keeping the stages as hints for the proof
echo "pnr: $unit: synthesis"
SYNTH_STAGES=1 tools/synth_top.sh "$unit" "$file_list"
netlist=$BUILD_DIR/synth/$unit/netlist.v

# Run the flow
echo "pnr: $unit: layout up to $target, log in $work/flow.log"
rm -rf "$work"
mkdir -p "$work"
start=$(date +%s)
status=0
(
  cd "$work"
  make -f "$FLOW_HOME/Makefile" \
    DESIGN_CONFIG="$root/syn/config.mk" \
    UNIT="$unit" \
    WORK_HOME="$work" \
    OPENROAD_EXE="$(command -v laypnr)" \
    SYNTH_NETLIST_FILES="$netlist" \
    NUM_CORES="${NUM_CORES:-$(nproc)}" \
    "$target"
) > "$work/flow.log" 2>&1 || status=$?
echo "layout_runtime_s     $(( $(date +%s) - start ))" > "$work/runtime.txt"
[ "$status" -eq 0 ] || { tail -30 "$work/flow.log"; fail "flow exited with $status"; }
[ "$target" = finish ] || { echo "pnr: $unit: stopped after $target"; exit 0; }

logs=$work/logs/asap7/$unit/base
results=$work/results/asap7/$unit/base
if grep -h '^\[ERROR' "$logs"/*.log; then
  fail "errors in the flow logs"
fi

# Prove the routed netlist
echo "pnr: $unit: equivalence of the routed netlist"
equiv_status=0
tools/equiv_unit.sh "$unit" "$file_list" "$results/6_final.v" || equiv_status=$?

# Check the reports
echo "pnr: $unit: reports"
"$PYTHON" scripts/pnr_report.py --build-dir "$BUILD_DIR" --equiv-dir "$BUILD_DIR/eqcheck/routed" "$unit" || fail "layout checks failed"
[ "$equiv_status" -eq 0 ] || fail "routed netlist not proved equal to the RTL"
echo "pnr: $unit: passed"
