#!/usr/bin/env bash
# Apply each mutant of mutants.tsv to a copy of the tree and run its tests with dv/run_tests.sh
# usage: dv/mutants/run_mutants.sh BUILD_DIR [JOBS] [ID...]
# These are deliberate test bugs, applied only to copies under BUILD_DIR.
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
out=$1
jobs=${2:-$(nproc)}
shift
[ $# -gt 0 ] && shift
ids=" $* "
mkdir -p "$out"
out=$(cd "$out" && pwd)
table="$root/dv/mutants/mutants.tsv"
max_waived=2

# Copy the tree and put the new text on the row's line, found again by its old text if it moved
apply_row() {
  local dir=$1 file=$2 line=$3 old=$4 new=$5 cur hits indent
  rm -rf "$dir"
  mkdir -p "$dir"
  (cd "$root" && tar cf - rtl dv doc formal) | (cd "$dir" && tar xf -)
  cur=$(sed -n "${line}p" "$dir/$file" | sed 's/^\s*//')
  if [ "$cur" != "$old" ]; then
    hits=$(awk -v o="$old" '{t=$0; sub(/^[ \t]+/, "", t); if (t == o) print NR}' "$dir/$file")
    [ "$(echo "$hits" | grep -c .)" -eq 1 ] || return 1
    line=$hits
  fi
  indent=$(sed -n "${line}p" "$dir/$file" | sed 's/\S.*//')
  NEWLINE="$indent$new" perl -i -pe 'if ($. == '"$line"') { $_ = "$ENV{NEWLINE}\n" }' "$dir/$file"
}

run_row() {
  IFS=$'\t' read -r id _ file line old new test note <<<"$1"
  dir="$out/$id"
  start=$(date +%s)
  if ! apply_row "$dir" "$file" "$line" "$old" "$new"; then
    echo -e "$id\tline gone\t0"
    return
  fi

  # An equivalence row runs its proof on the mutated copy
  if [[ "$note" == equivalent* ]]; then
    proof=$(echo "$note" | grep -oE 'dv/mutants/eqy/[a-z0-9_]+\.(eqy|sby)' | head -1)
    if [ -z "$proof" ] || [ ! -f "$dir/$proof" ]; then
      echo -e "$id\tPROOF MISSING\t0"
      return
    fi
    if timeout 1500 "$dir/dv/mutants/eqy/prove.sh" "$(basename "$proof")" "$root" "$dir" \
      "$dir/proof" >"$dir/proof.log" 2>&1; then
      echo -e "$id\tproved equivalent\t$(($(date +%s) - start))"
    else
      echo -e "$id\tPROOF FAILED (see $dir/proof.log)\t$(($(date +%s) - start))"
    fi
    return
  fi

  # The test runner of the copy builds the bench with its own flags and decides pass or fail
  RUN_TESTS_STOP_ON_FAIL=1 "$dir/dv/run_tests.sh" unit "$dir/build" 1 "$test" >"$dir/tests.log" 2>&1
  rc=$?
  took=$(($(date +%s) - start))
  if grep -qE "no (bench|test) matches" "$dir/tests.log"; then
    echo -e "$id\tTEST MISSING ($test)\t$took"
  elif grep -q "^BUILD FAILED" "$dir/build/build.txt" 2>/dev/null; then
    echo -e "$id\tbuild error\t$took"
  elif grep -q '^FAIL ' "$dir/tests.log"; then
    echo -e "$id\tkilled by $(awk '$1 == "FAIL" {print $2; exit}' "$dir/tests.log")\t$took"
    rm -rf "$dir/build"
  elif [ $rc -ne 0 ] && ! grep -q '^LISTED ' "$dir/tests.log"; then
    echo -e "$id\tRUN ERROR (see $dir/tests.log)\t$took"
  else
    # A known failure that the mutant turns into a pass is no kill
    echo -e "$id\tSURVIVED\t$took"
    rm -rf "$dir/build"
  fi
}
export -f apply_row run_row
export out root

rows="$out/rows.txt"
grep -v '^#' "$table" | tail -n +2 >"$rows"
waived=$(cut -f8 "$rows" | grep -c '^waived')

grep -v -P '\twaived[^\t]*$' "$rows" | while IFS= read -r row; do
  id=$(echo "$row" | cut -f1)
  [ "$ids" = "  " ] || [[ "$ids" == *" $id "* ]] && echo "$row"
done | xargs -d '\n' -P "$jobs" -I{} bash -c 'run_row "$1"' _ {} | sort >"$out/results.txt"

grep -P '\twaived' "$rows" | cut -f1 | sed 's/$/\twaived\t0/' >>"$out/results.txt"
awk -F'\t' '{ printf "%-6s %-48s %5ss\n", $1, $2, $3 }' "$out/results.txt"
bad=$(grep -c -E 'SURVIVED|build error|PROOF|line gone|TEST MISSING|RUN ERROR' "$out/results.txt")
echo "mutants: $(grep -c killed "$out/results.txt") killed, $(grep -c 'proved equivalent' \
  "$out/results.txt") proved equivalent, $waived waived, $bad not killed"
awk -F'\t' '{ t += $3 } END { printf "mutants: %d s of runs in all\n", t }' "$out/results.txt"
if [ "$waived" -gt "$max_waived" ]; then
  echo "mutants: $waived waived rows, above the limit of $max_waived"
  exit 1
fi
[ "$bad" -eq 0 ]
