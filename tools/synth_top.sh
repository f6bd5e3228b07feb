#!/usr/bin/env bash
# Synthesis and timing at the slow corner
#
# Usage: tools/synth_top.sh [TOP [FILE_LIST]]
# TOP defaults to imt_top and FILE_LIST to rtl/imt_top.f. A unit is run
# alone by naming it and its own list, such as imt_siso_lane rtl/imt_siso_lane.f.

set -euo pipefail

top=${1:-imt_top}
file_list=${2:-rtl/imt_top.f}
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"

BUILD_DIR=${BUILD_DIR:-$root/build}
FLOW_HOME=${FLOW_HOME:?FLOW_HOME must point at OpenROAD-flow-scripts}
export TMPDIR=${TMPDIR:-/tmp}
threads=${SYNTH_THREADS:-$(nproc)}
sdc=${SYNTH_SDC:-$root/syn/imt_top.sdc}
out_dir=$BUILD_DIR/synth/$top
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
macro=fakeram7_64x256
near_ps=${SYNTH_NEAR_PS:-100}
near_limit=1000000

fail() {
  echo "synth: $top: FAILED: $*" >&2
  exit 1
}

[[ $near_ps =~ ^[0-9]+(\.[0-9]+)?$ ]] || fail "SYNTH_NEAR_PS must be a margin in ps, not '$near_ps'"

mkdir -p "$out_dir"
rm -f "$out_dir"/{run.tcl,run.log,run.json,netlist.v,summary.txt,results.rpt,estimate.rpt,paths.rpt,endpoints.rpt,near.rpt,cells.rpt,sources.f,libs.txt}
rm -rf "$out_dir/stages"

# Flatten the file list
# The behavioural SRAM model is left out so that the macro stays a Liberty cell.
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
      rtl/macros/*) echo "synth: $top: leaving out the model $word" ;;
      *) [ -f "$word" ] || fail "source $word not found"; sources+=("$word") ;;
    esac
  done < <(tr -s ' \t' '\n\n' < "$list")
}
expand_list "$file_list"
[ "${#sources[@]}" -gt 0 ] || fail "no sources in $file_list"

# Pick the slow-corner libraries, macro last
libs=(
  "$lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz"
  "$lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"
  "$lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/$macro.lib"
)
for lib in "${libs[@]}"; do
  [ -f "$lib" ] || fail "library $lib not found"
done
[ -f "$sdc" ] || fail "constraints $sdc not found"

# Record the inputs for the equivalence check
{
  for dir in "${include_dirs[@]}"; do echo "+incdir+$dir"; done
  printf '%s\n' "${sources[@]}"
} > "$out_dir/sources.f"
printf '%s\n' "${libs[@]}" > "$out_dir/libs.txt"

# Write the synthesis script
# The memory limit is raised to 8,192 bits because the working-block banks are
# register arrays by design (16 entries of up to 384 bits). Arrays past 4,096
# bits that belong in SRAM are already mapped to macros by the RAM wrapper.
# SYNTH_MEMORY_LIMIT raises it further for a block whose word-indexed delay
# memories are register arrays by design, such as the receiver's adaptation.
{
  echo "set_thread_count $threads"
  echo "read_liberty {${libs[*]}}"
  echo "set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}"
  echo "set_memory_limit ${SYNTH_MEMORY_LIMIT:-8192}"
  echo "set_tie_cells -high {TIEHIx1_ASAP7_75t_R H} -low {TIELOx1_ASAP7_75t_R L}"
  printf 'read_rtl -top %s' "$top"
  for dir in "${include_dirs[@]}"; do printf ' -include %s' "$dir"; done
  printf ' %s' "${sources[@]}"
  echo
  echo "set_design_rules -same_polarity"
  echo "link_design $top"
  echo "read_sdc $sdc"
  if [ -n "${SYNTH_STAGES:-}" ]; then
    echo "synthesize -stages $out_dir/stages"
  else
    echo "synthesize"
  fi
  echo "write_netlist $out_dir/netlist.v"
  for section in results estimate paths endpoints near cells; do
    echo "puts \"@@section $section\""
    case $section in
      results)   echo "report_results" ;;
      estimate)  echo "report_estimate -path_count 5" ;;
      paths)     echo "report_checks -path_count 10" ;;
      endpoints) echo "report_checks -path_count 200 -slack_max 0 -format end" ;;
      near)      echo "report_checks -path_count $near_limit -slack_max $near_ps -format end" ;;
      cells)     echo "report_cell_usage" ;;
    esac
  done
  echo "puts \"@@section end\""
} > "$out_dir/run.tcl"

# Run synthesis
echo "synth: $top: ${#sources[@]} sources, $threads threads, log in $out_dir/run.log"
start=$(date +%s)
status=0
gatesyn --run-record "$out_dir/run.json" "$out_dir/run.tcl" > "$out_dir/run.log" 2>&1 || status=$?
runtime=$(( $(date +%s) - start ))
grep -E '^(ERROR|Warning)' "$out_dir/run.log" || true
[ "$status" -eq 0 ] || { tail -20 "$out_dir/run.log"; fail "synthesis exited with $status"; }
# Refuse constraints that did not apply, since a port left untimed passes silently
# The note on -reference_pin is kept out: with ideal clocks the clock at a
# register pin is the clock at its port, which is what the constraint means.
if grep 'SDC-00[0-9]' "$out_dir/run.log" |
   grep -vq 'SDC-002\].*-reference_pin is read as the clock at that pin'; then
  fail "constraints in $sdc did not all apply"
fi
[ -s "$out_dir/netlist.v" ] || fail "no netlist written"

# Split the reports
awk -v dir="$out_dir" '
  /^@@section / { name = $2; next }
  name != "" && name != "end" { print > (dir "/" name ".rpt") }
' "$out_dir/run.log"
# A unit with no logic on any timed path, such as a lone macro, gets no
# estimate, and FLOW-040 says so
no_logic=0
grep -q 'FLOW-040\].*no timed path has logic on it' "$out_dir/run.log" && no_logic=1
for section in results estimate paths near cells; do
  [ "$section" = estimate ] && [ "$no_logic" -eq 1 ] && continue
  [ -s "$out_dir/$section.rpt" ] || fail "report section $section is missing"
done
touch "$out_dir/endpoints.rpt" "$out_dir/estimate.rpt"

# Parse the figures
field() {
  awk -v key="$1" 'index($0, key " ") == 1 { print $NF; found = 1 } END { exit !found }' \
    "$out_dir/results.rpt"
}
cells=$(field cells) || fail "no cell count in the results"
flops=$(field registers) || fail "no register count in the results"
area=$(field area) || fail "no area in the results"
wns=$(field "worst slack") || fail "no worst slack in the results"
tns=$(field "total negative slack") || fail "no total negative slack in the results"
cpu=$(awk '$1 == "cpu" { print $2 }' "$out_dir/results.rpt")
peak=$(awk '$1 == "peak" && $2 == "memory" { print $3 }' "$out_dir/results.rpt")
[ -n "$peak" ] || fail "no peak memory in the results"
# Take the layout estimate from FLOW-040, because report_estimate lists paths
# by kind and its first path is not always the worst one
est=$(sed -nE 's/.*FLOW-040\].*clock of [0-9.]+ ps is (met with ([0-9.]+) ps to spare|missed by ([0-9.]+) ps).*/\2 -\3/p' \
  "$out_dir/run.log" | tail -1 | awk '{ print ($1 == "-" ? $2 : $1) }')
[ "$no_logic" -eq 1 ] && [ -z "$est" ] && est=n/a
[ -n "$est" ] || fail "no layout estimate (FLOW-040) in the log"
macros=$(grep -c "^ *$macro " "$out_dir/netlist.v" || true)
failing=$(grep -c '^Endpoint' "$out_dir/endpoints.rpt" || true)

# Check the near-critical list
# A report option that is not understood only warns, so the list is checked
# against the margin and the worst slack rather than trusted.
near=$(grep -c '^Endpoint' "$out_dir/near.rpt" || true)
[ "$near" -lt "$near_limit" ] || fail "the near-critical list reached $near_limit endpoints and may be cut"
awk -v margin="$near_ps" -v wns="$wns" '
  /^Endpoint/ {
    count++
    if (!match($0, /, slack -?[0-9.]+,/)) bad = 1
    else if (substr($0, RSTART + 8, RLENGTH - 9) + 0 > margin) bad = 1
  }
  END { exit bad || (wns != "none" && wns + 0 <= margin && count == 0) }
' "$out_dir/near.rpt" || fail "near-critical list does not match the margin of $near_ps ps"

# Report the summary
{
  echo "top                  $top"
  echo "period_ps            2500"
  echo "worst_slack_ps       $wns"
  echo "tns_ps               $tns"
  echo "estimate_slack_ps    $est"
  echo "cells                $cells"
  echo "flops                $flops"
  echo "macros               $macros"
  echo "area_um2             $area"
  echo "runtime_s            $runtime"
  echo "cpu_s                $cpu"
  echo "peak_memory_mb       $peak"
  echo "threads              $threads"
  echo "failing_endpoints    $failing"
  echo "near_endpoints       $near within $near_ps ps"
} > "$out_dir/summary.txt"
sed "s/^/synth: $top: /" "$out_dir/summary.txt"
echo "synth: $top: worst paths in $out_dir/paths.rpt, failing endpoints in $out_dir/endpoints.rpt"
echo "synth: $top: endpoints within $near_ps ps in $out_dir/near.rpt"
