#!/usr/bin/env bash
# Unit synthesis at the ASAP7 slow corner
# usage: tools/synth_unit.sh TOP FILELIST [BUILD_DIR]
set -euo pipefail

top=$1
flist=$2
root=$(cd "$(dirname "$0")/.." && pwd)
out=${3:-${BUILD_DIR:-$root/build}/synth/$top}
threads=${SYNTH_THREADS:-$(nproc)}
lib_dir=${FLOW_HOME:?FLOW_HOME must name the flow installation}/platforms/asap7/lib/NLDM
mkdir -p "$out"
cd "$root"

# Expand the file list, nested lists included
expand_list() {
  local word
  for word in $(grep -v '^\s*\(//\|#\)' "$1"); do
    case $word in
      -f) ;;
      +incdir+*) echo "include ${word#+incdir+}" ;;
      *.f) expand_list "$word" ;;
      *) echo "source $word" ;;
    esac
  done
}

# Take the RVT slow-corner libraries, unpacked
echo "synth: $top, libraries from $lib_dir"
libs=()
for lib in "$lib_dir"/asap7sc7p5t_*_RVT_SS_*.lib*; do
  name=$(basename "$lib" .gz)
  if [ "${lib%.gz}" != "$lib" ]; then
    [ -f "$out/$name" ] || gunzip -c "$lib" > "$out/$name"
    libs+=("$out/$name")
  else
    libs+=("$lib")
  fi
done

# Write the run script
script=$out/synth.tcl
{
  for lib in "${libs[@]}"; do echo "read_liberty $lib"; done
  expand_list "$flist" | while read -r kind path; do
    case $kind in
      include) echo "read_rtl -include $root/$path" ;;
      source) echo "read_rtl -top $top $root/$path" ;;
    esac
  done
  echo "set_thread_count $threads"
  echo "set_design_rules -same_polarity"
  echo "read_sdc $root/syn/unit.sdc"
  echo "synthesize"
  echo "report_results"
  echo "report_cell_usage"
  echo "report_checks -path_count 5"
  echo "write_netlist $out/$top.v"
} > "$script"

# Synthesize
echo "synth: running, log in $out/synth.log"
start=$(date +%s)
gatesyn "$script" > "$out/synth.log" 2>&1 || { tail -n 20 "$out/synth.log"; echo "synth: FAILED"; exit 1; }
elapsed=$(( $(date +%s) - start ))

# Summarize slack, cells and area
{
  echo "unit: $top"
  echo "corner: ASAP7 RVT SS, clock 2500 ps"
  echo "run time: ${elapsed} s"
  grep -E 'FLOW-040|slack|WNS|TNS|[Aa]rea|[Cc]ells' "$out/synth.log" | head -n 20
} > "$out/report.txt"
cat "$out/report.txt"
echo "synth: done, report in $out/report.txt"
