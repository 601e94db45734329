#!/usr/bin/env bash
# usage: mutants_run.sh BUILD_DIR [ID...]
# Applies each row of mutants/table.tsv, or the named rows, to a copy of the repository and runs its test in the
# simulator. A mutant is killed only when the run log shows that the simulation ran and the testbench or a bound
# checker reported a failure, the cycle watchdog included. A build error (NOBUILD), a wall-clock time-out
# (TIMEOUT), a crash, a missing tool or test, a failure without such a report (ERROR) and a line that no longer
# holds the row's text (GONE) are no kill. A survivor listed in mutants/equivalent.tsv counts as proved only when
# its proof passes in this run, and one listed in mutants/waived.tsv as waived. More than two rows in waived.tsv
# fail the run. The last line gives the counts.
set -u
cd "$(dirname "$0")/.."
root=$(pwd)
build=$(mkdir -p "$1" && cd "$1" && pwd)
shift
table=mutants/table.tsv

# rows with a proof first, because a proof takes longer than a test
if [ $# -gt 0 ]; then
  ids=("$@")
else
  mapfile -t ids < <(tail -n +2 "$table" | cut -f1 | awk 'NR == FNR { proof[$1] = 1; next }
    { print (($1 in proof) ? 0 : 1) "\t" $1 }' <(tail -n +2 mutants/equivalent.tsv | cut -f1) - | sort -s -k1,1n | cut -f2)
fi

run_one() {
  id=$1
  start=$SECONDS
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$root/$table")
  if [ -z "$row" ]; then
    echo "UNKNOWN $id - 0 s"
    return
  fi
  file=$(cut -f2 <<<"$row")
  line=$(cut -f3 <<<"$row")
  test=$(cut -f7 <<<"$row")
  work="$build/$id"
  rm -rf "$work"
  mkdir -p "$work"
  (cd "$root" && git ls-files -z | xargs -0 cp --parents -t "$work")
  if ! "$root/scripts/mutants_apply.sh" "$id" "$work/$file"; then
    echo "GONE $id $file:$line $((SECONDS - start)) s"
    return
  fi
  if [ ! -f "$work/tests/cases/$test.test" ]; then
    echo "ERROR $id ${test:--} $((SECONDS - start)) s no test file tests/cases/$test.test"
    return
  fi

  out=$("$work/tools/sim_run.sh" "$work/tests/cases/$test.test" primary "$work/build" 2>&1)
  last=$(tail -n 1 <<<"$out")
  reason=""
  case "$last" in
    PASS*) status=SURVIVED ;;
    *"(build)" | *"(dpi compile)")
      status=NOBUILD
      reason=$last
      ;;
    *"(exit 124)") status=TIMEOUT ;;
    "FAIL $test "*"(exit "*")")
      rc=${last##*(exit }
      verdict=$("$root/tools/sim_failure.sh" "$work/build" "$test" "${rc%)}")
      case "$verdict" in
        "failed "*) status=KILLED ;;
        "refused "*) status=NOBUILD ;;
        *) status=ERROR ;;
      esac
      echo "$verdict" >"$work/verdict.txt"
      [ "$status" = KILLED ] || reason=${verdict#* }
      ;;
    *)
      status=ERROR
      reason=$last
      ;;
  esac

  proof=$(awk -F'\t' -v id="$id" '$1 == id' "$root/mutants/equivalent.tsv")
  if [ "$status" = SURVIVED ] && [ -n "$proof" ]; then
    top=$(cut -f2 <<<"$proof")
    sources=$(cut -f3 <<<"$proof")
    context=$(cut -f4 -s <<<"$proof")
    # shellcheck disable=SC2086
    if (cd "$root" && bash scripts/mutants_equiv.sh ${context:+-c "$context"} "$build/equiv" "$id" "$top" $sources) \
      >"$work/equiv.out" 2>&1; then
      status=PROVED
    else
      status=UNPROVED
    fi
  fi
  echo "$status $id $test $((SECONDS - start)) s${reason:+ $reason}"
}
export -f run_one
export root build table

printf '%s\n' "${ids[@]}" | xargs -P "${MUTANT_JOBS:-$(nproc)}" -I{} bash -c 'run_one {}' >"$build/results.txt"
sort -k2,2V "$build/results.txt"

waivers=$(tail -n +2 mutants/waived.tsv | grep -c .)
killed=0
proved=0
waived=0
missed=0
while read -r status id _ _ _ reason; do
  case "$status" in
    KILLED) killed=$((killed + 1)) ;;
    PROVED) proved=$((proved + 1)) ;;
    *)
      if [ "$status" = SURVIVED ] && grep -q "^$id	" mutants/waived.tsv; then
        waived=$((waived + 1))
      else
        echo "not killed: $id ($status${reason:+, $reason})"
        missed=$((missed + 1))
      fi
      ;;
  esac
done <"$build/results.txt"
if [ "$waivers" -gt 2 ]; then
  echo "waived.tsv holds $waivers rows, more than two"
  missed=$((missed + 1))
fi
echo "mutants: ${#ids[@]} rows, $killed killed, $proved proved equivalent, $waived waived, $missed not killed"
[ "$missed" -eq 0 ] && [ "$((killed + proved + waived))" -eq "${#ids[@]}" ]
