#!/usr/bin/env bash
# usage: check.sh [ci|regression]
# ci: lint, elab, the test suite of make test and the mutant run. regression: the proofs and the test suite on
# Verilator with coverage. Either ends with "N passed, N failed" over every check and its tests.
set -u
cd "$(dirname "$0")/.." || exit 2
mode=${1:-ci}
build=${BUILD:-build}
mkdir -p "$build"
passed=0
failed=0

step() {
  local name=$1
  shift
  local start=$SECONDS
  if "$@" >"$build/$name.log" 2>&1; then
    echo "PASS $name ($((SECONDS - start)) s)"
    passed=$((passed + 1))
  else
    tail -n 30 "$build/$name.log"
    echo "FAIL $name ($((SECONDS - start)) s)"
    failed=$((failed + 1))
  fi
}

# adds the closing "N passed, N failed" line of a suite run to the counts
suite() {
  local log=$1
  shift
  local start=$SECONDS
  "$@" 2>&1 | tee "$log"
  local summary
  summary=$(tail -n 1 "$log")
  if [[ "$summary" =~ ^([0-9]+)\ passed,\ ([0-9]+)\ failed$ ]]; then
    passed=$((passed + BASH_REMATCH[1]))
    failed=$((failed + BASH_REMATCH[2]))
  else
    echo "FAIL $(basename "$log" .log) (no summary line)"
    failed=$((failed + 1))
  fi
  echo "suite $(basename "$log" .log): $((SECONDS - start)) s"
}

case "$mode" in
ci)
  for b in ms s4; do
    step "lint-$b" make --no-print-directory "lint-$b"
    step "elab-$b" make --no-print-directory "elab-$b"
  done
  suite "$build/test.log" make --no-print-directory test BUILD="$build"
  step mutants make --no-print-directory mutants BUILD="$build"
  grep '^mutants: ' "$build/mutants.log" || echo "mutants: no count line"
  ;;
regression)
  step formal make --no-print-directory formal BUILD="$build"
  suite "$build/coverage-run.log" make --no-print-directory coverage-run BUILD="$build"
  step coverage-report make --no-print-directory coverage-report BUILD="$build"
  [ -f "$build/coverage/coverage/report.txt" ] && sed -n '/^unit/,/^$/p' "$build/coverage/coverage/report.txt"
  ;;
*)
  echo "unknown mode $mode"
  exit 2
  ;;
esac

echo "total $SECONDS s"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
