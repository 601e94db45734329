#!/usr/bin/env bash
# runs every proof in dv/formal; fails on a failed, undecided or missing result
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

status=0
for proof in "${proofs[@]}"; do
  start=$(date +%s)
  sby -f -j "$jobs" --prefix "$build/$proof" "dv/formal/$proof.sby" >"$build/$proof.log" 2>&1
  rc=$?
  seconds=$(($(date +%s) - start))
  tasks=$(sed -n '/^\[tasks\]/,/^\[/p' "dv/formal/$proof.sby" | sed '1d;/^\[/d;/^$/d' | awk '{print $1}')
  for task in $tasks; do
    result=$(head -n 1 "$build/${proof}_$task/status" 2>/dev/null | awk '{print $1}')
    # a task that must fail passes only on its own reach assertion, never on a safety assertion
    if grep -q "^$task: expect fail" "dv/formal/$proof.sby"; then
      result="${result:-MISSING} (must fail)"
      case $task in
        reach*)
          if grep "summary:   failed assertion" "$build/${proof}_$task/logfile.txt" | grep -q "\.a_"; then
            result="$result, failed on a safety assertion"
            status=1
          fi
          ;;
      esac
    fi
    echo "$proof $task ${result:-MISSING}"
  done
  grep -h "summary: successful proof\|summary: engine_0.*returned\|DONE" "$build/$proof.log" |
    sed 's/^SBY [0-9:]* //' >"$build/$proof.summary"
  if [ "$rc" -ne 0 ]; then
    echo "FAIL $proof (${seconds} s, see $build/$proof.log)"
    status=1
  else
    echo "PASS $proof (${seconds} s)"
  fi
done
exit $status
