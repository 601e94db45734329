#!/usr/bin/env bash
# usage: mutants_run.sh BUILD_DIR [ID...]
# Applies each mutant of mutants/table.tsv to a copy of the repository and runs
# its test in the simulator. A mutant is killed when its test fails; a build
# error or a wall-clock time-out is no kill. Rows listed in mutants/waived.tsv
# are reported but not counted, and so are the rows of mutants/equivalent.tsv,
# whose equivalence proofs run separately (scripts/mutants_equiv.sh). Without ids, the rows of the units named in
# mutants/units.txt run (those whose own tests pass).
set -u
cd "$(dirname "$0")/.."
root=$(pwd)
build=$(mkdir -p "$1" && cd "$1" && pwd)
shift
table=mutants/table.tsv

if [ $# -gt 0 ]; then
  ids=("$@")
else
  mapfile -t ids < <(tail -n +2 "$table" | awk -F'\t' 'NR == FNR { unit[$1] = 1; next } ($7 in unit) { print $1 }' \
    <(grep -v '^#' mutants/units.txt) -)
fi

run_one() {
  id=$1
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$root/$table")
  IFS=$'\t' read -r _ file line _ _ _ test <<<"$row"
  work="$build/$id"
  start=$SECONDS
  rm -rf "$work"
  mkdir -p "$work"
  (cd "$root" && git ls-files -z | xargs -0 cp --parents -t "$work")
  if ! "$root/scripts/mutants_apply.sh" "$id" "$work/$file"; then
    echo "GONE $id $file:$line"
    return
  fi
  out=$("$work/tools/sim_run.sh" "$work/tests/cases/$test.test" primary "$work/build" 2>&1)
  last=$(tail -n 1 <<<"$out")
  case "$last" in
    PASS*) status=SURVIVED ;;
    *"(build)"* | *"(dpi compile)"*) status=NOBUILD ;;
    *"(exit 124)"*) status=TIMEOUT ;;
    *) status=KILLED ;;
  esac
  echo "$status $id $test $((SECONDS - start)) s"
}
export -f run_one
export root build table

printf '%s\n' "${ids[@]}" | xargs -P "${MUTANT_JOBS:-6}" -I{} bash -c 'run_one {}' >"$build/results.txt"
sort "$build/results.txt"

killed=$(grep -c '^KILLED' "$build/results.txt")
bad=0
while read -r status id _; do
  case "$status" in
    KILLED) ;;
    *)
      if grep -q "^$id	" mutants/waived.tsv 2>/dev/null; then
        echo "waived $id"
      elif grep -q "^$id	" mutants/equivalent.tsv 2>/dev/null; then
        echo "proved equivalent $id"
      else
        bad=$((bad + 1))
      fi
      ;;
  esac
done <"$build/results.txt"
echo "$killed killed, $bad not killed"
[ "$bad" -eq 0 ]
