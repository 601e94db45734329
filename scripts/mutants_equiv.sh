#!/usr/bin/env bash
# usage: mutants_equiv.sh [-c CONTEXT] BUILD_DIR ID TOP FILE...
# Proves that mutant ID leaves module TOP equal to the design at its ports.
# FILE... are the sources TOP needs, the mutated one among them. Both copies are
# flattened, their nets paired by name, and every pair is proved by SAT over a
# short unrolling and then the pairs left by induction over all pairs together,
# which keeps the voted copies of a register in one proof instead of one run per
# bit. Logic that reads the same nets in both copies is merged first, which leaves
# the solver little beyond the register pairs and the mutated cone.
# With -c, the ports are compared only under the input behaviour that the proof
# dv/formal/CONTEXT.sby shows of the unit driving them. That proof runs first, on
# the design, and dv/formal/TOP_mutant_fv.sv then places the design and the mutant
# side by side, assumes the same behaviour and proves the ports equal by k-induction.
set -eu
cd "$(dirname "$0")/.."
root=$(pwd)
context=""
if [ "$1" = "-c" ]; then
  context=$2
  shift 2
fi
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

not_proved() {
  echo "$1"
  echo "NOT PROVED $id"
  exit 1
}

# a proof passes only on an unbounded result
sby_run() {
  local log=$1
  local rc=0
  shift
  sby "$@" >"$log" 2>&1 || rc=$?
  grep "summary: *\(failed assertion\|counterexample\|unreached\)" "$log" | sed 's/^SBY [0-9:]* //' || true
  [ "$rc" -eq 0 ] && grep -q "successful proof by k-induction" "$log"
}

if [ -n "$context" ]; then
  # the context is proved on the design, so the mutated line must lie outside it
  if grep -qx "$file" "dv/formal/$context.sby"; then
    not_proved "$file is part of the context proof $context"
  fi
  grep -q "^module $top\$" "$work/gate/$(basename "$file")" || not_proved "$file does not hold $top"
  sed "s/^module $top\$/module ${top}_mutant/" "$work/gate/$(basename "$file")" >"$work/${top}_mutant.sv"

  sby_run "$work/context.log" -f --prefix "$work/context" "dv/formal/$context.sby" ||
    not_proved "context proof $context failed, see $work/context.log"

  harness="${top}_mutant_fv"
  {
    printf '[options]\nmode prove\ndepth 2\ntimeout 900\n\n[engines]\nsmtbmc bitwuzla\n\n[script]\n'
    echo "read_slang --top $harness$names ptd_formal_pkg.sv ptd_reset_window.sv ${top}_mutant.sv $harness.sv"
    printf 'prep -top %s\n\n[files]\n' "$harness"
    for n in $names; do echo "$work/gold/$n"; done
    echo "$root/dv/formal/ptd_formal_pkg.sv"
    echo "$root/dv/formal/ptd_reset_window.sv"
    echo "$work/${top}_mutant.sv"
    echo "$root/dv/formal/$harness.sv"
  } >"$work/$id.sby"
  sby_run "$work/ports.log" -f "$work/$id.sby" || not_proved "port proof failed, see $work/ports.log"
  echo "EQUIVALENT $id"
  exit 0
fi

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
