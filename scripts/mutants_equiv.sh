#!/usr/bin/env bash
# usage: mutants_equiv.sh BUILD_DIR ID TOP FILE...
# Proves that mutant ID leaves module TOP equal to the design at its ports.
# FILE... are the sources TOP needs, the mutated one among them. Both copies are
# flattened, their nets paired by name, and every pair is proved by SAT over a
# short unrolling and then by induction over all pairs together, which keeps the
# voted copies of a register in one proof instead of one run per bit. Logic that
# reads the same nets in both copies is merged first, which leaves the solver
# little beyond the register pairs and the mutated cone.
set -eu
cd "$(dirname "$0")/.."
build=$(mkdir -p "$1" && cd "$1" && pwd)
id=$2
top=$3
shift 3
file=$(awk -F'\t' -v id="$id" '$1 == id { print $2 }' mutants/table.tsv)
work="$build/$id"
rm -rf "$work"
mkdir -p "$work/gold" "$work/gate"
for f in "$@"; do
  cp "$f" "$work/gold/"
  cp "$f" "$work/gate/"
done
scripts/mutants_apply.sh "$id" "$work/gate/$(basename "$file")" || { echo "GONE $id"; exit 1; }
names=""
for f in "$@"; do names="$names $(basename "$f")"; done

read_side() {
  cat <<SIDE
read_slang --top $top $(for n in $names; do printf '%s ' "$1/$n"; done)
prep -top $top
flatten
async2sync
opt_clean
rename $top $1
design -stash $1
SIDE
}

{
  read_side gold
  read_side gate
  # flops and memories stay out of the merge, so no two registers are assumed to
  # start equal. keep holds every pair, read or not
  cat <<'PROOF'
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
setattr -set keep 1 t:$equiv
opt_merge * t:$*dff* t:$*dlatch* %u t:$ff %u t:$sr %u t:$mem* %u %d
opt_clean
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
PROOF
} >"$work/$id.ys"

cd "$work"
if yosys -q -l equiv.log "$id.ys" >/dev/null 2>&1 && grep -q "Equivalence successfully proven" equiv.log; then
  echo "EQUIVALENT $id"
else
  [ -f equiv.log ] && tail -n 20 equiv.log
  echo "NOT PROVED $id"
  exit 1
fi
