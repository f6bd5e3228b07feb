#!/usr/bin/env bash
# Gate-level simulation runner
#
# Usage: tools/gate_sim.sh TEST [DESIGN [SEED]]
# TEST names dv/gate/TEST.f. DESIGN is a netlist of imt_top (by default the one
# that synth_top.sh leaves in $BUILD_DIR/synth/imt_top) or the word rtl.

set -u

test=${1:?usage: tools/gate_sim.sh TEST [DESIGN [SEED]]}
root=$(cd "$(dirname "$0")/.." && pwd)
BUILD_DIR=${BUILD_DIR:-$root/build}
design=${2:-$BUILD_DIR/synth/imt_top/netlist.v}
seed=${3:-1}
cells_dir=${FLOW_HOME:-/opt/orfs/flow}/platforms/asap7/verilog/stdcell
gate_dir=$root/dv/gate
cd "$root"

fail() {
  echo "gate: $test on $label: FAILED: $*"
  exit 1
}

# Pick the design sources
design_args=()
if [ "$design" = rtl ]; then
  label=rtl
  design_args=(-f "$gate_dir/rtl.f")
else
  label=$(basename "$design" .v)
  [ -s "$design" ] || fail "no netlist $design (run make synth first)"
  grep -q '^module imt_top' "$design" || fail "$design holds no module imt_top"

  # Refuse a netlist older than the sources and include files it was synthesized from
  sources=$(dirname "$design")/sources.f
  if [ -f "$sources" ]; then
    while read -r entry; do
      case "$entry" in
        +incdir+*) set -- "${entry#+incdir+}"/* ;;
        *) set -- "$entry" ;;
      esac
      for source in "$@"; do
        [ "$source" -nt "$design" ] && fail "$source is newer than the netlist (run make synth again)"
      done
    done < "$sources"
  fi

  # Read the platform's cell models in place, with empty.v for the physical-only cells
  cells=()
  for model in asap7sc7p5t_AO_RVT_TT_201020.v asap7sc7p5t_INVBUF_RVT_TT_201020.v \
               asap7sc7p5t_OA_RVT_TT_201020.v asap7sc7p5t_SEQ_RVT_TT_220101.v \
               asap7sc7p5t_SIMPLE_RVT_TT_201020.v empty.v; do
    [ -f "$cells_dir/$model" ] || fail "cell model $cells_dir/$model not found"
    cells+=(-v "$cells_dir/$model")
  done
  design_args=(-f "$gate_dir/netlist.f" "$design" "${cells[@]}" -nospecify)
fi

flist=$gate_dir/$test.f
[ -f "$flist" ] || fail "no file list $flist"
top=tb_$test
[ -f "$gate_dir/$test.top" ] && top=$(cat "$gate_dir/$test.top")
extra=()
[ -f "$gate_dir/$test.args" ] && read -r -a extra < "$gate_dir/$test.args"

out=$BUILD_DIR/gate/$test.$label
mkdir -p "$out"
rm -f "$out/sim.log" "$out/time.txt"

# Run the simulator under a time limit, recording wall time and peak memory
echo "gate: $test on $label, seed $seed, commit $(git rev-parse --short HEAD 2>/dev/null || echo unknown), log in $out/sim.log"
rc=0
/usr/bin/time -f '%e %M' -o "$out/time.txt" \
  timeout "${GATE_TIMEOUT:-1800}" poppy sim -f "$flist" "${design_args[@]}" --top "$top" --seed "$seed" \
  "${extra[@]}" +seed="$seed" > "$out/sim.log" 2>&1 || rc=$?

read -r wall peak_kb < <(tail -n 1 "$out/time.txt" 2>/dev/null) || true
[ -n "${peak_kb:-}" ] && echo "gate: $test on $label: wall ${wall} s, peak memory $((peak_kb / 1024)) MB"
grep -E '^(summary|xstart|cover)' "$out/sim.log" | tail -n 12

[ $rc -eq 124 ] && fail "timed out after ${GATE_TIMEOUT:-1800} s"
if [ $rc -ne 0 ] || ! grep -q '^TEST PASSED' "$out/sim.log" || grep -q '^TEST FAILED' "$out/sim.log"; then
  grep -E 'Error|error|ERROR' "$out/sim.log" | head -n 20
  fail "simulator exit $rc, log $out/sim.log"
fi
echo "gate: $test on $label: PASSED"
