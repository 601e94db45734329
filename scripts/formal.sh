#!/usr/bin/env bash
# runs every proof in dv/formal; any result other than a pass fails the run
set -u
cd "$(dirname "$0")/.." || exit 2
build=${1:-build/formal}
shift || true
jobs=${FORMAL_JOBS:-2}
mkdir -p "$build"

proofs=("$@")
if [ ${#proofs[@]} -eq 0 ]; then
  for f in dv/formal/*.sby; do
    proofs+=("$(basename "$f" .sby)")
  done
fi

# depth, induction or cover result of one task, read from its log
task_result() {
  local log=$1
  local frames steps covers reached
  if grep -q "summary: successful proof by k-induction" "$log"; then
    steps=$(sed -n 's/^depth \([0-9]*\)$/\1/p' "$(dirname "$log")/config.sby")
    echo "unbounded, k-induction${steps:+ at depth $steps}"
  elif grep -q "engine_[0-9]*: Property proved" "$log"; then
    echo "unbounded, PDR"
  elif grep -q "Stopping BMC because all 2^[0-9]* reachable states are visited" "$log"; then
    echo "unbounded, every reachable state visited"
  elif grep -q "No output asserted in [0-9]* frames" "$log"; then
    frames=$(grep -o "No output asserted in [0-9]* frames" "$log" | tail -n 1 | awk '{print $5}')
    echo "bounded, depth $frames"
  elif grep -q "summary: *reached cover statement" "$log"; then
    covers=$(grep -c "summary: *reached cover statement" "$log")
    reached=$(grep "summary: *reached cover statement" "$log" | awk '{print $NF}' | sort -n | tail -n 1)
    echo "$covers covers reached, the last in step $reached"
  elif grep -q "Checking assertions in step [0-9]*" "$log"; then
    steps=$(grep -o "Checking assertions in step [0-9]*" "$log" | tail -n 1 | awk '{print $NF}')
    echo "bounded, depth $((steps + 1))"
  elif grep -q "Assert failed\|failed assertion\|BMC failed\|Output [0-9]* of miter .* was asserted" "$log"; then
    echo "assertion failed"
  else
    echo "no result"
  fi
}

status=0
for proof in "${proofs[@]}"; do
  if [ ! -f "dv/formal/$proof.sby" ]; then
    echo "FAIL $proof (no such proof)"
    status=1
    continue
  fi
  start=$(date +%s)
  sby -f -j "$jobs" --prefix "$build/$proof" "dv/formal/$proof.sby" >"$build/$proof.log" 2>&1
  rc=$?
  seconds=$(($(date +%s) - start))
  tasks=$(sed -n '/^\[tasks\]/,/^\[/p' "dv/formal/$proof.sby" | sed '1d;/^\[/d;/^$/d;/^#/d' | awk '{print $1}')
  proof_status=0
  for task in $tasks; do
    dir="$build/${proof}_$task"
    read -r result task_rc _ <"$dir/status" 2>/dev/null || {
      result=MISSING
      task_rc=1
    }
    task_seconds=$(grep -o "Elapsed clock time .*" "$dir/logfile.txt" 2>/dev/null | grep -o "([0-9]*)" | tr -d '()')
    detail=$(task_result "$dir/logfile.txt" 2>/dev/null || echo "no log")
    # a task that must fail passes only on the assertions named for it, never on another one
    if grep -q "^$task: expect fail" "dv/formal/$proof.sby"; then
      if [ "$result" = FAIL ] && [ "$task_rc" = 0 ]; then
        verdict=PASS
        detail="failed as required"
      else
        verdict=FAIL
        detail="$result where a failure is required"
      fi
      allowed=$(sed -n "s/^# $task: must fail on //p" "dv/formal/$proof.sby")
      failed=$(grep -o "summary: *failed assertion [^ ]*" "$dir/logfile.txt" 2>/dev/null | awk '{print $NF}' |
        sed 's/.*\.//' | sort -u)
      if [ -n "$allowed" ] && [ -z "$failed" ]; then
        verdict=FAIL
        detail="no failed assertion named"
      elif [ -n "$allowed" ]; then
        for name in $failed; do
          if ! echo " $allowed " | grep -q " $name "; then
            verdict=FAIL
            detail="failed on $name"
          fi
        done
        [ "$verdict" = PASS ] && detail="failed as required on $(echo $failed)"
      fi
    elif [ "$result" = PASS ] && [ "$task_rc" = 0 ]; then
      verdict=PASS
    else
      verdict=FAIL
      detail="$result, $detail"
    fi
    [ "$verdict" = PASS ] || proof_status=1
    echo "$verdict $proof $task: $detail (${task_seconds:-?} s)"
  done
  grep -h "summary: successful proof\|summary: engine_0.*returned\|DONE" "$build/$proof.log" |
    sed 's/^SBY [0-9:]* //' >"$build/$proof.summary"
  if [ "$rc" -ne 0 ] || [ "$proof_status" -ne 0 ]; then
    echo "FAIL $proof (${seconds} s, see $build/$proof.log)"
    status=1
  else
    echo "PASS $proof (${seconds} s)"
  fi
done
exit $status
