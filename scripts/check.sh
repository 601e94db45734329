#!/usr/bin/env bash
# lint, elab, the mutant run, the proofs, the test suite and its coverage; ends with "N passed, N failed" over every check
set -u
cd "$(dirname "$0")/.." || exit 2
build=${BUILD:-build}
mkdir -p "$build"
passed=0
failed=0

step() {
  local name=$1
  shift
  if "$@" >"$build/$name.log" 2>&1; then
    echo "PASS $name"
    passed=$((passed + 1))
  else
    tail -n 30 "$build/$name.log"
    echo "FAIL $name"
    failed=$((failed + 1))
  fi
}

for b in ms s4; do
  step "lint-$b" make --no-print-directory "lint-$b"
  step "elab-$b" make --no-print-directory "elab-$b"
done

step mutants make --no-print-directory mutants BUILD="$build"
step formal make --no-print-directory formal BUILD="$build"

make --no-print-directory test BUILD="$build" 2>&1 | tee "$build/test.log"
summary=$(tail -n 1 "$build/test.log")
if [[ "$summary" =~ ^([0-9]+)\ passed,\ ([0-9]+)\ failed$ ]]; then
  passed=$((passed + BASH_REMATCH[1]))
  failed=$((failed + BASH_REMATCH[2]))
else
  echo "FAIL test (no summary line)"
  failed=$((failed + 1))
fi

# line, branch and cover point report over the Verilator runs of the suite
step coverage python3 scripts/coverage.py "$build/test"
[ -f "$build/test/coverage/report.txt" ] && sed -n '/^unit/,/^$/p' "$build/test/coverage/report.txt"

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
