#!/usr/bin/env bash
# usage: run_suite.sh BUILD_DIR SIMULATORS [TEST_NAMES...]
# Runs the tests of tests/cases, as many at a time as there are processors, and ends with a line
# "N passed, N failed". SIMULATORS is a list of simulators that run every test, or "ci": every unit test on
# both simulators, every top-level test on the simulator of record, and the top-level tests whose file holds
# "verilator=ci" on Verilator too.
# A test whose file names xfail= is a known issue: its failure is listed but not counted, and a pass is
# reported as fixed. xfail_<simulator>= does the same for one simulator only.
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
build=$1
sims=$2
shift 2
mkdir -p "$build"
cd "$root" || exit 2

tests=()
if [ $# -gt 0 ]; then
  for t in "$@"; do tests+=("tests/cases/$t.test"); done
else
  for t in tests/cases/*.test; do tests+=("$t"); done
fi

# Verilator builds first, one test of each testbench, so that no job waits on a build that another job makes,
# then the top-level runs, then the short runs
jobs=()
if [ "$sims" = ci ]; then
  top=()
  unit=()
  for t in "${tests[@]}"; do
    if grep -q "^top=tb_top_" "$t"; then top+=("$t"); else unit+=("$t"); fi
  done
  verilator=()
  for t in "${top[@]}"; do grep -q "^verilator=ci" "$t" && verilator+=("$t"); done
  verilator+=("${unit[@]}")
  seen=" "
  later=()
  for t in "${verilator[@]}"; do
    bench=$(sed -n 's/^files=//p' "$t")
    if [[ "$seen" == *" $bench "* ]]; then
      later+=("$t verilator")
    else
      seen="$seen$bench "
      jobs+=("$t verilator")
    fi
  done
  for t in "${top[@]}"; do jobs+=("$t poppy"); done
  jobs+=("${later[@]}")
  for t in "${unit[@]}"; do jobs+=("$t poppy"); done
else
  for sim in $sims; do
    for t in "${tests[@]}"; do jobs+=("$t $sim"); done
  done
fi

printf '%s\n' "${jobs[@]}" |
  xargs -P "${SUITE_JOBS:-$(nproc)}" -L 1 sh -c 'tools/sim_run.sh "$0" "$1" "'"$build"'" > "'"$build"'/$(basename "$0" .test).$1.result" 2>&1; true'

passed=0
failed=0
known=0
for job in "${jobs[@]}"; do
  set -- $job
  name=$(basename "$1" .test)
  result="$build/$name.$2.result"
  reason=$(sed -n 's/^xfail=//p' "$1" | head -n 1)
  [ -n "$reason" ] || reason=$(sed -n "s/^xfail_$2=//p" "$1" | head -n 1)
  if tail -n 1 "$result" | grep -q "^PASS"; then
    passed=$((passed + 1))
    [ -n "$reason" ] && echo "FIXED $name $2 (listed as a known issue)"
    echo "PASS $name $2"
  elif [ -n "$reason" ]; then
    known=$((known + 1))
    echo "KNOWN $name $2: $reason"
  else
    failed=$((failed + 1))
    sed 's/^/    /' "$result" | tail -n 12
    echo "FAIL $name $2"
  fi
done
echo "$known known issues"
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
