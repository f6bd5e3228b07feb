#!/usr/bin/env bash
# Simulator runner: compile and run one testbench
# usage: tools/sim.sh TEST [SEED] [+plusargs...]
# TEST names dv/flists/TEST.f; the top module is tb_TEST unless TEST.top names it,
# and TEST.args holds extra plusargs.
set -u
test=$1; seed=${2:-1}; shift; [ $# -gt 0 ] && shift
root=$(cd "$(dirname "$0")/.." && pwd)
out=${BUILD_DIR:-$root/build}/sim/$test.$seed
mkdir -p "$out"
flist=$root/dv/flists/$test.f
[ -f "$flist" ] || { echo "FAIL $test: no file list $flist"; exit 2; }
top=tb_$test
[ -f "$root/dv/flists/$test.top" ] && top=$(cat "$root/dv/flists/$test.top")
extra=()
[ -f "$root/dv/flists/$test.args" ] && read -r -a extra < "$root/dv/flists/$test.args"
two_state=()
if [ -n "${SIM_RANDOM_INIT:-}" ]; then
  two_state=(--two-state=random:$seed --two-state-module "$SIM_RANDOM_INIT")
fi
echo "sim: $test seed $seed"
cd "$root"
timeout "${SIM_TIMEOUT:-1200}" poppy sim -f "$flist" --top "$top" --seed "$seed" "${two_state[@]}" \
  "${extra[@]}" "$@" +seed=$seed > "$out/sim.log" 2>&1
rc=$?
if [ $rc -eq 0 ] && grep -q "^TEST PASSED" "$out/sim.log" && ! grep -q "^TEST FAILED" "$out/sim.log"; then
  echo "PASS $test seed $seed"; exit 0
fi
tail -n 30 "$out/sim.log"
echo "FAIL $test seed $seed (exit $rc, log $out/sim.log)"
exit 1
