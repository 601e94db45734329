#!/usr/bin/env bash
# usage: mutants_apply.sh ID TARGET
# Writes the new text of row ID of mutants/table.tsv over its line in TARGET, a
# copy of the row's file, keeping the indent. Exits 3 when there is no such row
# or the line no longer holds the row's old text.
set -eu
table="$(dirname "$0")/../mutants/table.tsv"
row=$(awk -F'\t' -v id="$1" '$1 == id' "$table")
[ -n "$row" ] || exit 3
line=$(cut -f3 <<<"$row")
old=$(cut -f5 <<<"$row")
new=$(cut -f6 <<<"$row")
target=$2
text=$(sed -n "${line}p" "$target")
[ "$(sed 's/^[ \t]*//' <<<"$text")" = "$old" ] || exit 3
indent=$(sed 's/[^ \t].*//' <<<"$text")
NEW_LINE="$indent$new" awk -v n="$line" 'NR == n { print ENVIRON["NEW_LINE"]; next } { print }' \
  "$target" >"$target.tmp"
mv "$target.tmp" "$target"
