#!/usr/bin/env bash
# usage: mutants_equiv.sh BUILD_DIR ID TOP FILE...
# Proves with eqy that mutant ID leaves module TOP equal to the design at its
# ports. FILE... are the sources TOP needs, the mutated one among them.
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
cat >"$work/$id.eqy" <<CONFIG
[gold]
read_slang --top $top $(for n in $names; do printf '%s ' "gold/$n"; done)
prep -top $top

[gate]
read_slang --top $top $(for n in $names; do printf '%s ' "gate/$n"; done)
prep -top $top

[strategy sby]
use sby
depth 10
engine smtbmc bitwuzla
CONFIG
cd "$work"
if eqy -f "$id.eqy" >eqy.log 2>&1 && grep -q "Successfully proved designs equivalent" eqy.log; then
  echo "EQUIVALENT $id"
else
  tail -n 20 eqy.log
  echo "NOT PROVED $id"
  exit 1
fi
