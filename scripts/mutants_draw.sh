#!/usr/bin/env bash
# usage: mutants_draw.sh COUNT SEED [FILE...]
# Draws COUNT mutant lines from the RTL with shuf, half of them in control
# logic, picks each one's fault from the operator list below, and appends the
# rows to mutants/table.tsv. Rows already in the table keep their ids. With
# FILE arguments, COUNT lines are drawn from each named file instead.
set -eu
cd "$(dirname "$0")/.."
count=$1
seed=$2
shift 2
table=mutants/table.tsv
random() { openssl enc -aes-256-ctr -pass pass:"$seed" -nosalt -pbkdf2 </dev/zero 2>/dev/null | head -c 1000000; }

# fixed operator list: text to find, then its replacement, separated by a tab
operators=$'==\t!=\n!=\t==\n&&\t||\n||\t&&\n < \t <= \n > \t >= \n+ 1\t- 1\n- 1\t+ 1\n1\'b1\t1\'b0\n1\'b0\t1\'b1\n!(\t('

# candidate lines: design files only, no package, checkers or comments
if [ $# -gt 0 ]; then
  files=("$@")
else
  mapfile -t files < <(git ls-files 'rtl/*.sv' | grep -v -e '_chk\.sv$' -e 'ptd_pkg\.sv$' -e '^rtl/top/' -e 'ptd_sram_')
fi
candidates=$(mktemp)
for f in "${files[@]}"; do
  awk -v file="$f" '
    /^[ \t]*\/\// { next }
    /rst_n|for \(/ { next }
    /^[ \t]*(input|output|logic|localparam|parameter|typedef|module|import)/ { next }
    /==|!=|&&|\|\|| < | > |\+ 1|- 1|1'\''b[01]|!\(/ {
      control = ($0 ~ /if \(|case|state|valid|ready|_en|count|ptr|seq|ack|credit|full|empty|pending|\?/) ? "control" : "data"
      printf "%s\t%d\t%s\n", file, NR, control
    }' "$f"
done >"$candidates"

# half control, half data, the other class making up a short one
draw() {
  local pool=$1 want=$2 control data got
  control=$(grep -P '\tcontrol$' "$pool" | shuf --random-source=<(random) -n "$((want / 2))")
  got=$(grep -c . <<<"$control" || true)
  data=$(grep -P '\tdata$' "$pool" | shuf --random-source=<(random) -n "$((want - got))")
  got=$((got + $(grep -c . <<<"$data" || true)))
  [ -n "$control" ] && echo "$control"
  [ -n "$data" ] && echo "$data"
  if [ "$got" -lt "$want" ]; then
    grep -P '\tcontrol$' "$pool" | grep -v -F -x -f <(printf '%s\n' "$control") |
      shuf --random-source=<(random) -n "$((want - got))"
  fi
  return 0
}

picked=$(mktemp)
if [ $# -gt 0 ]; then
  for f in "${files[@]}"; do
    grep -P "^\Q$f\E\t" "$candidates" >"$candidates.one" || true
    draw "$candidates.one" "$count"
  done >"$picked"
  rm -f "$candidates.one"
else
  draw "$candidates" "$count" >"$picked"
fi

[ -f "$table" ] || printf 'id\tfile\tline\tclass\told\tnew\ttest\n' >"$table"
# ids continue after the highest one ever drawn, retired rows included
next=$(($(cat "$table" mutants/retired.tsv 2>/dev/null | grep -o '^M[0-9]*' | tr -d M | sort -n | tail -n 1 | sed 's/^0*//') + 1))

while IFS=$'\t' read -r file line class; do
  text=$(sed -n "${line}p" "$file")
  applicable=()
  while IFS=$'\t' read -r from to; do
    [[ "$text" == *"$from"* ]] && applicable+=("$from"$'\t'"$to")
  done <<<"$operators"
  [ ${#applicable[@]} -gt 0 ] || continue
  choice=$(printf '%s\n' "${applicable[@]}" | shuf --random-source=<(random) -n 1)
  from=${choice%%$'\t'*}
  to=${choice#*$'\t'}
  new=${text/"$from"/"$to"}
  old_trim=$(sed 's/^[ \t]*//' <<<"$text")
  new_trim=$(sed 's/^[ \t]*//' <<<"$new")
  test=$(scripts/mutants_test_of.sh "$file")
  printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next" "$file" "$line" "$class" "$old_trim" "$new_trim" "$test" >>"$table"
  next=$((next + 1))
done <"$picked"
rm -f "$candidates" "$picked"
