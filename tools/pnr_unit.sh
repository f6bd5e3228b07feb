#!/usr/bin/env bash
# Layout of one unit
#
# Usage: tools/pnr_unit.sh UNIT [TARGET]
# Synthesizes UNIT, then runs the OpenROAD flow on the netlist up to TARGET
# (finish by default) with the router in place of openroad.

set -euo pipefail

unit=${1:?usage: tools/pnr_unit.sh UNIT [TARGET]}
target=${2:-finish}
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"

BUILD_DIR=${BUILD_DIR:-$root/build}
export BUILD_DIR
FLOW_HOME=${FLOW_HOME:?FLOW_HOME must point at OpenROAD-flow-scripts}
export TMPDIR=${TMPDIR:-/tmp}
settings=$root/syn/pnr/$unit.mk
work=$BUILD_DIR/pnr/$unit

fail() {
  echo "pnr: $unit: FAILED: $*" >&2
  exit 1
}

[ -f "$settings" ] || fail "no layout settings $settings"
file_list=$(awk '$1 == "UNIT_FILE_LIST" { print $3 }' "$settings")
[ -n "$file_list" ] || fail "UNIT_FILE_LIST missing in $settings"

# Synthesize the unit
echo "pnr: $unit: synthesis"
tools/synth_top.sh "$unit" "$file_list"
netlist=$BUILD_DIR/synth/$unit/netlist.v

# Run the flow
echo "pnr: $unit: layout up to $target, log in $work/flow.log"
mkdir -p "$work"
status=0
(
  cd "$work"
  make -f "$FLOW_HOME/Makefile" \
    DESIGN_CONFIG="$root/syn/config.mk" \
    UNIT="$unit" \
    WORK_HOME="$work" \
    OPENROAD_EXE="$(command -v laypnr)" \
    SYNTH_NETLIST_FILES="$netlist" \
    NUM_CORES="$(nproc)" \
    "$target"
) > "$work/flow.log" 2>&1 || status=$?
[ "$status" -eq 0 ] || { tail -30 "$work/flow.log"; fail "flow exited with $status"; }

# Check the finished layout
[ "$target" = finish ] || { echo "pnr: $unit: stopped after $target"; exit 0; }
reports=$work/reports/asap7/$unit/base
logs=$work/logs/asap7/$unit/base
[ -f "$reports/6_finish.rpt" ] || fail "no final report"
[ -f "$logs/5_2_route.log" ] || fail "no routing log"

drc=$(grep -oE 'Number of violations = [0-9]+' "$logs/5_2_route.log" | tail -1 | awk '{ print $NF }')
[ -n "$drc" ] || fail "no violation count in the routing log"
[ "$drc" -eq 0 ] || fail "$drc routing violations"

# Check setup and hold at both corners
# The flow reports setup at WC and hold at BC, each as the worst over corners.
report=$reports/6_finish.rpt
value() {
  awk -v key="$1" 'index($0, key) == 1 { print $NF; found = 1; exit } END { exit !found }' "$report"
}
setup_slack=$(value "worst slack max") || fail "no setup slack in the final report"
setup_count=$(value "setup violation count") || fail "no setup violation count in the final report"
hold_count=$(value "hold violation count") || fail "no hold violation count in the final report"
hold_slack=$(awk '/^finish report_checks -path_delay min$/ { on = 1; next }
  on && /^finish / { exit }
  on && /slack \(/ { if (worst == "" || $1 < worst) worst = $1 }
  END { if (worst != "") print worst }' "$report")
[ -n "$hold_slack" ] || fail "no hold path in the final report"
grep -h '^\[ERROR' "$logs"/*.log && fail "errors in the flow logs"

echo "pnr: $unit: routing violations $drc"
echo "pnr: $unit: setup slack $setup_slack ps, $setup_count violations"
echo "pnr: $unit: hold slack $hold_slack ps, $hold_count violations"
awk -v s="$setup_slack" -v h="$hold_slack" 'BEGIN { exit !(s < 0 || h < 0) }' &&
  fail "negative slack after routing"
[ "$setup_count" -eq 0 ] && [ "$hold_count" -eq 0 ] || fail "timing violations after routing"
echo "pnr: $unit: routed with no violations and no negative slack"
