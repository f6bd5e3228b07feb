#!/usr/bin/env bash
# Run one mutant copy against its unit test and classify the result
# usage: tools/mutant_run.sh COPY_ROOT TEST
set -u
work=$1; test=$2
cd "$work" || { echo "NOT_BUILT no copy"; exit 0; }
top=tb_$test
[ -f dv/flists/$test.top ] && top=$(cat dv/flists/$test.top)
extra=()
[ -f dv/flists/$test.args ] && read -r -a extra < dv/flists/$test.args
if ! poppy elab -f dv/flists/$test.f --top "$top" > elab.log 2>&1; then
  echo "NOT_BUILT see $work/elab.log"; exit 0
fi
timeout "${MUTANT_TIMEOUT:-900}" poppy sim -f dv/flists/$test.f --top "$top" --seed 1 "${extra[@]}" +seed=1 > sim.log 2>&1
rc=$?
if [ $rc -eq 124 ]; then echo "TIMEOUT wall clock"; exit 0; fi
if [ $rc -eq 0 ] && grep -q "^TEST PASSED" sim.log && ! grep -q "^TEST FAILED" sim.log; then
  echo "SURVIVED"; exit 0
fi
echo "KILLED exit $rc"
