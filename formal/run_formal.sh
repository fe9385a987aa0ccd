#!/usr/bin/env bash
# Run every SymbiYosys task under formal/ and print one result line per task, with its wall
# and CPU seconds
# usage: formal/run_formal.sh BUILD_DIR [JOBS]
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
build=${1:-$root/build/formal}
jobs=${2:-2}
mkdir -p "$build"
build=$(cd "$build" && pwd)

# One line per task: directory, sby file, task
: >"$build/tasks.txt"
for sby in "$root"/formal/*/*.sby; do
  [ -f "$sby" ] || continue
  dir=$(dirname "$sby")
  awk '/^\[tasks\]/{t=1; next} /^\[/{t=0} t && NF {print $1}' "$sby" | while read -r task; do
    echo "$dir $(basename "$sby") $task" >>"$build/tasks.txt"
  done
done

run_one() {
  read -r dir file task <<<"$1"
  name="$(basename "$dir")_${file%.sby}_$task"
  start=$(date +%s)
  # sby enforces each task's own time limit; this one only catches a hung tool
  TIMEFORMAT='%U %S'
  { time (cd "$dir" && timeout 2400 sby -f -d "$build/$name" "$file" "$task" \
    >"$build/$name.log" 2>&1); } 2>"$build/$name.cpu"
  took=$(($(date +%s) - start))
  cpu=$(awk '{ u = $1; s = $2 } END { printf "%d", u + s }' "$build/$name.cpu" 2>/dev/null)
  status=$(cat "$build/$name/status" 2>/dev/null | awk '{print $1}')
  depth=$(awk '$1 == "depth" {print $2}' "$build/$name/config.sby" 2>/dev/null)
  mode=$(awk '$1 == "mode" {print $2}' "$build/$name/config.sby" 2>/dev/null)
  case "$mode:$status" in
    prove:PASS) verdict="PROVED (unbounded)" ;;
    bmc:PASS) verdict="PASS, bounded to depth $depth" ;;
    cover:PASS) verdict="COVERED, every cover reached within depth $depth" ;;
    *:FAIL) verdict="FAILED (trace in $build/$name/engine_0)" ;;
    *:TIMEOUT | *:UNKNOWN) verdict="UNDECIDED ($status)" ;;
    *) verdict="ERROR (${status:-no status}, see $build/$name.log)" ;;
  esac
  printf '%-40s %-6s %6ss %6ss  %s\n' "$(basename "$dir")/$file:$task" "$mode" "$took" \
    "${cpu:-0}" "$verdict"
}
export -f run_one
export build

xargs -P "$jobs" -I{} bash -c 'run_one "$@"' _ {} <"$build/tasks.txt" | sort | tee "$build/results.txt"
awk '{ sub("s", "", $3); sub("s", "", $4); t += $3; c += $4 }
  END { printf "formal: %d s of tasks in all, %d s of CPU\n", t, c }' "$build/results.txt"

# A task that fails, times out or stays undecided fails the run unless the known issues list it
# as ``formal:<harness>/<file>:<task>``. A tool error, a missing status or a result line that
# cannot be read fails it whether listed or not.
if [ ! -s "$build/tasks.txt" ]; then
  echo "formal: FAILED, no task found under formal/"
  exit 1
fi
status=0
if [ "$(wc -l <"$build/results.txt")" -ne "$(wc -l <"$build/tasks.txt")" ]; then
  echo "formal: $(wc -l <"$build/tasks.txt") tasks but $(wc -l <"$build/results.txt") result lines"
  status=1
fi
known="$root/doc/known_issues.rst"
listed() {
  awk -v key="* \`\`$1\`\`" 'index($0, key) == 1 { found = 1 } END { exit !found }' "$known" 2>/dev/null
}
while read -r id _ _ _ verdict _; do
  case "$verdict" in
    PROVED | PASS, | COVERED,) ;;
    FAILED | UNDECIDED)
      if listed "formal:$id"; then
        echo "formal: known failure $id"
      else
        echo "formal: $id did not pass"
        status=1
      fi
      ;;
    *)
      echo "formal: $id ended without a result"
      status=1
      ;;
  esac
done <"$build/results.txt"
if [ $status -ne 0 ]; then
  echo "formal: FAILED"
  exit 1
fi
echo "formal: every task passed or is a listed known failure"
