#!/usr/bin/env bash
# Draw one-line RTL faults for mutation testing and append them to mutants.tsv
# usage: dv/mutants/draw.sh COUNT SEED_NAME UNIT[=BENCH]...
# Lines are picked once with shuf, in proportion to each unit's size, half of them control
# lines (conditions, valid, ready, enable, state); each line's fault is the first operator of
# the fixed list below that applies to it. Existing rows are never changed.
set -euo pipefail
count=$1
seed=$2
shift 2
root=$(cd "$(dirname "$0")/../.." && pwd)
table="$root/dv/mutants/mutants.tsv"
work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

# operator list: sed pattern @ replacement (applied to the first match on the line)
ops=(
  '==@!='
  '!=@=='
  '&&@||'
  '||@\&\&'
  ' + 1@ - 1'
  ' - 1@ + 1'
  "1'b1@1'b0"
  "1'b0@1'b1"
  ' < @ >= '
  ' > @ <= '
  ' >= @ < '
  '!\([a-z(]\)@\1'
  '~\([a-z(]\)@\1'
)

if [ ! -f "$table" ]; then
  {
    echo "# Deliberate test bugs: one-line RTL faults for mutation testing, applied only to copies."
    echo "# Rows are added by dv/mutants/draw.sh and never edited; test names the bench whose tests run."
    printf 'id\tunit\tfile\tline\told\tnew\ttest\tnote\n'
  } >"$table"
fi
last=$(grep -v '^#' "$table" | tail -n +2 | cut -f1 | tr -d M | sort -n | tail -1)
next=$((10#${last:-0} + 1))

# candidate lines per unit: code lines inside RTL with a mutable operator
total=0
for spec in "$@"; do
  unit=${spec%%=*}
  bench=${spec#*=}
  for f in "$root"/rtl/bnv_"$unit".sv "$root"/rtl/bnv_"$unit"_*.sv; do
    [ -f "$f" ] || continue
    rel=${f#"$root"/}
    awk -v rel="$rel" -v unit="$unit" -v bench="$bench" '
      /^\s*\/\// {next}
      /^\s*(input|output|logic|localparam|parameter|typedef|module|import)/ {next}
      /(==|!=|&&|\|\||\+ 1|- 1|1.b[01]| < | > | >= |![a-z(]|~[a-z(])/ {
        ctl = ($0 ~ /(if \(|valid|ready|state|_en|done|busy|fire)/) ? "control" : "data"
        print unit "\t" rel "\t" NR "\t" bench "\t" ctl
      }' "$f" >>"$work/cand.tsv"
  done
done
total=$(wc -l <"$work/cand.tsv")
[ "$total" -gt 0 ] || { echo "no candidate lines"; exit 1; }

rand() { openssl enc -aes-256-ctr -pass pass:"$seed" -nosalt </dev/zero 2>/dev/null; }
half=$((count / 2))
{
  if [ "$half" -gt 0 ]; then
    grep -P '\tcontrol$' "$work/cand.tsv" | shuf -n "$half" --random-source=<(rand)
  fi
  grep -P '\tdata$' "$work/cand.tsv" | shuf -n $((count - half)) --random-source=<(rand)
} >"$work/pick.tsv"

while IFS=$'\t' read -r unit rel line bench _; do
  text=$(sed -n "${line}p" "$root/$rel")
  old=$(echo "$text" | sed 's/^\s*//')
  for op in "${ops[@]}"; do
    pat=${op%%@*}
    rep=${op#*@}
    new=$(echo "$old" | sed "s/$pat/$rep/")
    if [ "$new" != "$old" ]; then
      printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s:*\t%s\n' "$next" "$unit" "$rel" "$line" "$old" "$new" \
        "$bench" "" >>"$table"
      next=$((next + 1))
      break
    fi
  done
done <"$work/pick.tsv"
echo "table now ends at row $((next - 1))"
