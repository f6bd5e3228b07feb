#!/usr/bin/env bash
# Equivalence of a synthesized or routed unit
#
# Usage: tools/equiv_unit.sh UNIT FILE_LIST [NETLIST]
# Without NETLIST the unit is synthesized and its netlist proved. With NETLIST
# (a routed netlist) the synthesis that the layout started from is reused for
# the reference and the hints.

set -euo pipefail

usage="usage: tools/equiv_unit.sh UNIT FILE_LIST [NETLIST]"
unit=${1:?$usage}
file_list=${2:?$usage}
candidate=${3:-}
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"

BUILD_DIR=${BUILD_DIR:-$root/build}
export BUILD_DIR
export TMPDIR=${TMPDIR:-/tmp}
clocks=${EQCHECK_CLOCKS:-clk}
threads=${SYNTH_THREADS:-$(nproc)}
budget=${EQCHECK_BUDGET_S:-3600}
synth_dir=$BUILD_DIR/synth/$unit

fail() {
  echo "eqcheck: $unit: FAILED: $*" >&2
  exit 1
}

# Synthesize with the inner stages
if [ -z "$candidate" ]; then
  echo "eqcheck: $unit: synthesis with stages"
  SYNTH_STAGES=1 tools/synth_top.sh "$unit" "$file_list"
  candidate=$synth_dir/netlist.v
  kind=synthesized
  work_base=$BUILD_DIR/eqcheck
else
  [ -s "$candidate" ] || fail "no netlist $candidate"
  echo "eqcheck: $unit: routed netlist $candidate"
  kind=routed
  work_base=$BUILD_DIR/eqcheck/routed
fi
for file in netlist.v sources.f libs.txt; do
  [ -s "$synth_dir/$file" ] || fail "synthesis left no $file"
done
[ -d "$synth_dir/stages" ] || fail "synthesis left no stages"

# Stage the inputs one folder below the working folder
# The checker refuses symbolic links and inputs in its own working folder.
mkdir -p "$work_base"
work=$(realpath "$work_base")/$unit
rm -rf "$work"
mkdir -p "$work/in/lib"
cp "$candidate" "$work/in/net.v"
cp -r "$synth_dir/stages" "$work/in/stages"
job_libs=()
while read -r lib; do
  name=$(basename "$lib" .gz)
  case $lib in
    *.gz) gunzip -c "$lib" > "$work/in/lib/$name" ;;
    *) cp "$lib" "$work/in/lib/$name" ;;
  esac
  job_libs+=("in/lib/$name")
done < "$synth_dir/libs.txt"

# Write the reference from the RTL
echo "eqcheck: $unit: reference"
ref_args=(--top "$unit" -o "$work/in/ref.v" --findings "$work/findings.txt" --threads "$threads")
for lib in "${job_libs[@]}"; do ref_args+=(--lib "$work/$lib"); done
sources=()
while read -r word; do
  case $word in
    +incdir+*) ref_args+=(-I "${word#+incdir+}") ;;
    *) sources+=("$word") ;;
  esac
done < "$synth_dir/sources.f"
gatesyn ref "${ref_args[@]}" "${sources[@]}" > "$work/ref.log" 2>&1 ||
  { tail -20 "$work/ref.log"; fail "reference not written"; }
[ -s "$work/in/ref.v" ] || fail "reference not written"
[ -f "$work/in/ref.v.boxes" ] || : > "$work/in/ref.v.boxes"

# Read the findings
# An x in the reference leaves synthesis free to pick any value there, so
# such findings switch golden_x to dont_care.
golden_x=free
touch "$work/findings.txt"
if grep -qE '^stop' "$work/findings.txt"; then
  fail "the reference was stopped, see $work/findings.txt"
fi
if grep -qE '^(x|z|undriven|full_case|parallel_case)\b' "$work/findings.txt"; then
  golden_x=dont_care
  echo "eqcheck: $unit: findings name x or undriven nets, golden_x is dont_care"
fi

# Write the job
clock_list=$(printf "'%s', " $clocks)
lib_list=$(printf "'%s', " "${job_libs[@]}")
cat > "$work/job.yaml" <<EOF
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$unit'
verilog_design2_top: '$unit'
liberty_files: [${lib_list%, }]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: [${clock_list%, }]
hints: ['in/stages']
threads: $threads
budget_wall_s: $budget
report_json: report.json
log_file: eqcheck.log
EOF

# Prove the netlist
echo "eqcheck: $unit: proving, clocks $clocks, log in $work/eqcheck.log"
start=$(date +%s)
status=0
(cd "$work" && eqcheck --config job.yaml) > "$work/eqcheck.out" 2>&1 || status=$?
runtime=$(( $(date +%s) - start ))
tail -5 "$work/eqcheck.out"
{
  echo "unit                 $unit"
  echo "netlist              $kind"
  echo "exit_code            $status"
  echo "golden_x             $golden_x"
  echo "runtime_s            $runtime"
} > "$work/summary.txt"
case $status in
  0) echo "eqcheck: $unit: $kind netlist equivalent in $runtime s" ;;
  1) fail "not equivalent, see $work/eqcheck.out" ;;
  2) fail "no answer within the budget, see $work/eqcheck.out" ;;
  *) fail "checker exited with $status, see $work/eqcheck.out" ;;
esac
