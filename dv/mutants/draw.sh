#!/usr/bin/env bash
# draws one-line faults into mutants.tsv; rows already in the table are kept, new draws are appended
# usage: draw.sh UNIT TEST COUNT SEED FILE...
set -euo pipefail
cd "$(dirname "$0")/../.."
table=dv/mutants/mutants.tsv
unit=$1 test=$2 count=$3 seed=$4
shift 4

[ -f "$table" ] || printf 'id\tunit\tfile\tkind\told\tnew\ttest\n' > "$table"

# candidate lines: assignments and conditions, no declarations, comments, port lists or generate
# conditions (these are fixed at elaboration), and no line that already has a row
candidates() {
  grep -Hn -E '(<=|=|if \(|case \()' "$@" |
    grep -v -E ':[0-9]+:\s*(//|input|output|wire|reg|localparam|parameter|`|\.|integer|genvar|function|module)' |
    grep -v -E ':[0-9]+:\s*(end|begin)\s*$' |
    grep -v -E 'begin : g_' |
    while IFS= read -r hit; do
      file=${hit%%:*}
      rest=${hit#*:}
      awk -F'\t' -v file="$file" -v text="${rest#*:}" '$3 == file && $5 == text { found = 1 }
        END { exit found }' "$table" && printf '%s\n' "$hit"
    done || true
}

# control lines decide valid, ready, grant, credit, state or a branch
is_control='(if \(|case \(|valid|ready|gnt|grant|credit|state|stop|switch|busy|full|empty|owner|pop|push)'

# rows that left the table keep their IDs, so new ones count on from the highest
next=$(awk -F'\t' 'NR > 1 { n = substr($1, 2) + 0; if (n > last) last = n } END { print last + 1 }' "$table")
half=$(((count + 1) / 2))

for kind in ctl dat; do
  want=$half
  [ "$kind" = dat ] && want=$((count - half))
  if [ "$kind" = ctl ]; then
    candidates "$@" | grep -E "$is_control" > "build/.mutant_pool" || true
  else
    candidates "$@" | grep -v -E "$is_control" > "build/.mutant_pool" || true
  fi
  taken=0
  while IFS= read -r hit && [ "$taken" -lt "$want" ]; do
    file=${hit%%:*}
    rest=${hit#*:}
    text=${rest#*:}
    [ "$(grep -c -x -F -- "$text" "$file")" -eq 1 ] || continue
    new=$(python3 dv/mutants/operator.py "$text" "$seed$next") || continue
    printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next" "$unit" "$file" "$kind" "$text" "$new" "$test" >> "$table"
    next=$((next + 1))
    taken=$((taken + 1))
  done < <(shuf --random-source=<(yes "$seed$unit$kind") "build/.mutant_pool")
done
rm -f build/.mutant_pool
