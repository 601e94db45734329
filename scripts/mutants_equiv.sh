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
row=$(awk -F'\t' -v id="$id" '$1 == id' mutants/table.tsv)
IFS=$'\t' read -r _ file line _ old new _ <<<"$row"
work="$build/$id"
rm -rf "$work"
mkdir -p "$work/gold" "$work/gate"
for f in "$@"; do
  cp "$f" "$work/gold/"
  cp "$f" "$work/gate/"
done
target="$work/gate/$(basename "$file")"
[ "$(sed -n "${line}p" "$target" | sed 's/^[ \t]*//')" = "$old" ] || { echo "GONE $id"; exit 1; }
indent=$(sed -n "${line}p" "$target" | sed 's/[^ \t].*//')
NEW_LINE="$indent$new" awk -v n="$line" 'NR == n { print ENVIRON["NEW_LINE"]; next } { print }' \
  "$target" >"$target.tmp" && mv "$target.tmp" "$target"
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
