#!/usr/bin/env bash
# Build and run the unit, top-level or long top-level test lists in parallel
# usage: dv/run_tests.sh unit|top|long BUILD_DIR [JOBS] [BENCH[:TEST]]
# A test list line is: name seed seconds [plusargs...], and a top-level line needs +max_cycles
set -u
mode=${1:-}
build=${2:-}
jobs=${3:-4}
select=${4:-}
if [ -z "$build" ] || ! [[ "$mode" =~ ^(unit|top|long)$ ]]; then
  echo "usage: dv/run_tests.sh unit|top|long BUILD_DIR [JOBS] [BENCH[:TEST]]"
  exit 1
fi
root=$(cd "$(dirname "$0")/.." && pwd)
known="$root/doc/known_issues.rst"

mkdir -p "$build"
build=$(cd "$build" && pwd)

# The long list runs on the top-level binary and keeps its logs and results apart, so the
# coverage data and the CI figures of the top-level list stay as they are
out=$build
[ "$mode" = long ] && out=$build/long
mkdir -p "$out"

# Known failures, one line per seed: mode:bench:test, seed, the text that the log must contain.
# A bullet keyed for a test list without a seed or an expected text fails the run.
[ -f "$known" ] || { echo "$mode: $known is missing"; exit 1; }
awk '
  function flush(rest, stop, key, text, part, seeds, n, i) {
    if (bullet == "") return
    rest = substr(bullet, 5)
    stop = index(rest, "``")
    key = substr(rest, 1, stop - 1)
    rest = substr(rest, stop + 2)
    text = ""
    if (substr(rest, 1, 11) == " expects ``") {
      rest = substr(rest, 12)
      stop = index(rest, "``")
      if (stop > 1) text = substr(rest, 1, stop - 1)
    }
    if (split(key, part, ":") != 4 || part[4] == "" || text == "") {
      print "BAD\t" key
    } else {
      n = split(part[4], seeds, ",")
      for (i = 1; i <= n; i++) print part[1] ":" part[2] ":" part[3] "\t" seeds[i] "\t" text
    }
    bullet = ""
  }
  /^\* ``(unit|top|long):/ { flush(); bullet = $0; next }
  bullet != "" && /^ +[^ ]/ { line = $0; sub(/^ +/, "", line); bullet = bullet " " line; next }
  { flush() }
  END { flush() }' "$known" >"$out/known.txt"
if grep -q '^BAD' "$out/known.txt"; then
  grep '^BAD' "$out/known.txt" | while IFS=$'\t' read -r _ key; do
    echo "$mode: known issues bullet \`\`$key\`\` needs a seed in its key and an expected text"
  done
  exit 1
fi

sel_bench=${select%%:*}
sel_test=""
[[ "$select" == *:* ]] && sel_test=${select#*:}
[ "$sel_test" = "*" ] && sel_test=""

# Unit benches build side by side with two compile jobs each; the one top-level build takes them all
compile_jobs=2
[ "$mode" = unit ] || compile_jobs=$jobs
vflags=(--main --exe --timing --assert -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique
  -O2 -j "$compile_jobs" -I"$root/rtl")

# The top-level binary is built once with line and cover-point instrumentation and also serves
# make coverage. Line counters are left out of everything but the RTL (dv/tb/coverage.vlt). The
# per-cycle code compiles at -O2 and the one-time setup code, which holds the huge coverage
# tables, at -O0. These go in as make variables, because a -CFLAGS level would come last on the
# compile line and override both.
if [ "$mode" != unit ]; then
  vflags+=(--build --coverage-line --coverage-user --output-split-cfuncs 2000
    "$root/dv/tb/coverage.vlt" -MAKEFLAGS OPT_FAST=-O2 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O2)
else
  # Loops of more than four passes stay loops in a unit bench. Verilator would otherwise unroll
  # every bench loop of up to 64 passes at each place its task is inlined, and gcc then spends
  # minutes on one huge test coroutine (14 MB of C++ in the translation cache bench).
  vflags+=(-CFLAGS -O1 --unroll-count 4)
fi

# A unit bench compiles its model as one file, which skips the precompiled header and parses the
# runtime headers once. Verilator's runtime library is compiled once per set of compile flags and
# copied into every bench, including the mutants' copies when RUN_TESTS_RUNTIME names a shared
# directory.
runtime=${RUN_TESTS_RUNTIME:-$build/runtime}

# Bench list: name|file list|top module|test list
benches=()
if [ "$mode" = unit ]; then
  for d in "$root"/dv/unit/*/; do
    name=$(basename "$d")
    [ -z "$sel_bench" ] || [ "$sel_bench" = "$name" ] || continue
    if [ -f "$d/tb.f" ]; then
      benches+=("$name|$d/tb.f|tb_$name|$d/tests.txt")
    else
      benches+=("$name|missing|tb_$name|$d/tests.txt")
    fi
  done
elif [ "$mode" = long ]; then
  benches+=("top|$root/dv/tb/tb.f|tb_top|$root/dv/tests/list_long.txt")
else
  benches+=("top|$root/dv/tb/tb.f|tb_top|$root/dv/tests/list.txt")
fi
if [ ${#benches[@]} -eq 0 ]; then
  echo "$mode: no bench matches $select"
  exit 1
fi

# User and system seconds written by the time keyword, summed
TIMEFORMAT='%U %S'
export TIMEFORMAT
cpu_of() {
  awk '{ printf "%.0f", $1 + $2 }' "$1"
}

build_one() {
  IFS='|' read -r name flist top _ <<<"$1"
  if [ "$flist" = missing ]; then
    echo "BUILD FAILED: $name (no file list)"
    return
  fi

  # Verilator rewrites its makefiles on every run, which makes make compile the whole top-level
  # model again, so a top-level binary newer than every source and this script is kept
  if [ "$mode" != unit ] && [ -x "$build/$name/V$top" ] && [ -z "$(cd "$root" &&
    find rtl dv/tb dv/model dv/run_tests.sh -newer "$build/$name/V$top" -type f | head -1)" ]; then
    echo "BUILT: $name 0s cpu 0s (up to date)"
    return
  fi
  start=$(date +%s)
  if { time (cd "$root" && verilator "${vflags[@]}" -f "$flist" --top-module "$top" \
    -Mdir "$build/$name" -o "V$top" >"$out/$name.build.log" 2>&1 &&
    { [ "$mode" != unit ] || compile_unit "$build/$name" "V$top" >>"$out/$name.build.log" 2>&1; }); } \
    2>"$out/$name.cpu"; then
    echo "BUILT: $name $(($(date +%s) - start))s cpu $(cpu_of "$out/$name.cpu")s"
  else
    echo "BUILD FAILED: $name (see $out/$name.build.log)"
  fi
}
compile_unit() {
  local mdir=$1 prefix=$2 objs key
  objs=$(awk '/^VM_GLOBAL_(FAST|SLOW) \+= \\$/ { on = 1; next }
    on && NF == 2 && $2 == "\\" { printf "%s.o ", $1; next } { on = 0 }' "$mdir/${prefix}_classes.mk")
  if [ -n "$objs" ]; then
    # The key is the runtime's own compile lines and the tool version
    key=$({ verilator --version; make --no-print-directory -n -C "$mdir" -f "$prefix.mk" $objs; } |
      md5sum | cut -c1-16)
    mkdir -p "$runtime"
    (
      flock 9
      if [ ! -d "$runtime/$key" ]; then
        make -C "$mdir" -f "$prefix.mk" -j "$compile_jobs" $objs || exit 1
        rm -rf "$runtime/$key.part"
        mkdir "$runtime/$key.part" &&
          (cd "$mdir" && cp $objs "$runtime/$key.part/") &&
          mv "$runtime/$key.part" "$runtime/$key"
      fi
    ) 9>"$runtime/$key.lock" || return 1
    # Fresh copies, so make finds them newer than the bench's makefile
    for obj in $objs; do cp "$runtime/$key/$obj" "$mdir/$obj" || return 1; done
  fi
  make -C "$mdir" -f "$prefix.mk" -j "$compile_jobs" VM_PARALLEL_BUILDS=0
}
export -f build_one cpu_of compile_unit
export root build out mode runtime compile_jobs
export vflags_str="${vflags[*]}"

printf '%s\n' "${benches[@]}" |
  xargs -d '\n' -P "$jobs" -I{} bash -c 'vflags=($vflags_str); build_one "$@"' _ {} |
  tee "$out/build.txt"

# Run list: bench test seed seconds top plusargs
runs="$out/runs.txt"
: >"$runs"
for b in "${benches[@]}"; do
  IFS='|' read -r name _ top tlist <<<"$b"
  if [ ! -f "$tlist" ]; then
    echo "$name - - 0 $top" >>"$runs"
    continue
  fi
  grep -v '^\s*#' "$tlist" | grep -v '^\s*$' | while read -r t s secs extra; do
    [ -z "$sel_test" ] || [ "$sel_test" = "$t" ] || continue
    echo "$name $t $s ${secs:-120} $top $extra" >>"$runs"
  done
done
if [ ! -s "$runs" ]; then
  echo "$mode: no test matches $select"
  exit 1
fi
# Every known failure of the selected tests must name a test and seed of the list
stale=$(awk -v mode="$mode" -v bench="$sel_bench" -v test="$sel_test" '
  FNR == NR { run[$1 ":" $2 ":" $3] = 1; next }
  { split($0, field, "\t"); split(field[1], key, ":") }
  key[1] == mode && (bench == "" || key[2] == bench) && (test == "" || key[3] == test) &&
    !((key[2] ":" key[3] ":" field[2]) in run) { print field[1] ":" field[2] }' "$runs" "$out/known.txt")
# Longest limits first, so the long tests overlap with the rest instead of finishing last
sort -s -k4,4nr "$runs" -o "$runs"

# Coverage data is kept for passing top-level tests only, and make coverage reads the CI list's
if [ "$mode" != unit ]; then
  mkdir -p "$out/cov"
  [ -n "$select" ] || rm -f "$out"/cov/*
fi
[ "$mode" = top ] && rm -f "$build/complete"
rm -f "$out/stop"

run_one() {
  read -r name t s secs top extra <<<"$1"
  log="$out/$name.$t.$s.log"
  if [ "$t" = - ]; then
    echo "FAIL $name:(no test list) - 0 0"
    return
  fi
  if ! grep -q "^BUILT: $name " "$out/build.txt"; then
    echo "FAIL $name:$t $s 0 0 (build failed)"
    return
  fi
  if [ -n "${RUN_TESTS_STOP_ON_FAIL:-}" ] && [ -e "$out/stop" ]; then
    echo "SKIP $name:$t $s 0 0 (an earlier test failed)"
    return
  fi
  # Every top-level line carries its own cycle watchdog, so a hang ends on the testbench's limit
  if [ "$name" = top ] && [[ " $extra " != *" +max_cycles="* ]]; then
    echo "FAIL $name:$t $s 0 0 (no +max_cycles in the test list)"
    touch "$out/stop"
    return
  fi
  covarg=()
  dat="$out/cov/$t.$s"
  [ "$name" = top ] && covarg=(+verilator+coverage+file+"$dat.part")
  start=$(date +%s.%N)
  { time (cd "$root" && timeout "$secs" "$build/$name/V$top" +test="$t" +seed="$s" "${covarg[@]}" \
    $extra >"$log" 2>&1); } 2>"$log.cpu"
  rc=$?
  took=$(awk -v a="$start" -v b="$(date +%s.%N)" 'BEGIN { printf "%.1f", b - a }')
  cpu=$(cpu_of "$log.cpu")
  expected=$(awk -F'\t' -v key="$mode:$name:$t" -v seed="$s" \
    '$1 == key && $2 == seed { print $3; exit }' "$out/known.txt")
  if [ $rc -eq 0 ] && grep -q "^TEST PASSED: " "$log" && ! grep -q "TEST FAILED" "$log"; then
    [ "$name" = top ] && mv "$dat.part" "$dat.dat"
    if [ -n "$expected" ]; then
      echo "LISTED $name:$t $s $took $cpu (passes, so its known issues bullet must be removed)"
    else
      echo "PASS $name:$t $s $took $cpu"
    fi
    return
  fi
  rm -f "$dat.part"
  if [ $rc -eq 124 ]; then
    why="wall-clock time-out ${secs}s"
  else
    why=$(grep -m1 -E 'TEST FAILED|%Error|Assertion|ASSERT' "$log" | cut -c1-160)
    why=${why:-exit $rc}
  fi
  # A known failure is one whose log holds the expected text, and it does not stop the run
  if [ -n "$expected" ] && grep -qF -- "$expected" "$log"; then
    echo "KNOWN $name:$t $s $took $cpu ($why)"
  elif [ -n "$expected" ]; then
    echo "FAIL $name:$t $s $took $cpu ($why; the known issues expect \"$expected\")"
    touch "$out/stop"
  else
    echo "FAIL $name:$t $s $took $cpu ($why)"
    touch "$out/stop"
  fi
}
export -f run_one cpu_of
export mode

xargs -d '\n' -P "$jobs" -I{} bash -c 'run_one "$@"' _ {} <"$runs" | sort -k2 >"$out/results.txt"

# Compare with the known-failure list
status=0
passed=0
known_count=0
failed=0
skipped=0
stale_count=0
while read -r verdict id seed took cpu rest; do
  case "$verdict" in
    PASS)
      printf 'pass        %-36s %-20s %7ss %6ss cpu\n' "$id" "$seed" "$took" "$cpu"
      passed=$((passed + 1))
      ;;
    SKIP)
      printf 'skip        %-36s %-20s %s\n' "$id" "$seed" "$rest"
      skipped=$((skipped + 1))
      status=1
      ;;
    KNOWN)
      printf 'known fail  %-36s %-20s %7ss %6ss cpu %s\n' "$id" "$seed" "$took" "$cpu" "$rest"
      known_count=$((known_count + 1))
      ;;
    LISTED)
      printf 'LISTED      %-36s %-20s %7ss %6ss cpu %s\n' "$id" "$seed" "$took" "$cpu" "$rest"
      passed=$((passed + 1))
      stale_count=$((stale_count + 1))
      status=1
      ;;
    *)
      printf 'FAIL        %-36s %-20s %7ss %6ss cpu %s\n' "$id" "$seed" "$took" "$cpu" "$rest"
      failed=$((failed + 1))
      status=1
      ;;
  esac
done <"$out/results.txt"
for key in $stale; do
  echo "LISTED      $key is in the known issues but not in the test list"
  stale_count=$((stale_count + 1))
  status=1
done

# Time for a CI estimate: build and test CPU seconds, and the same spread over two cores, which
# can be no shorter than the longest build followed by the longest test, both in CPU seconds
# because wall time on a shared machine says little about an idle one
awk -v mode="$mode" '
  FNR == NR && /^BUILT:/ { sub("s", "", $3); sub("s", "", $5); bw += $3; bc += $5; if ($5 + 0 > bm) bm = $5 + 0; next }
  FNR != NR { tw += $4; tc += $5; if ($4 + 0 > tmw) tmw = $4 + 0; if ($5 + 0 > tm) tm = $5 + 0 }
  END {
    printf "%s build time: %d s, %d s of CPU\n", mode, bw, bc
    printf "%s test time: %.0f s in all, %.0f s of CPU, longest %.0f s\n", mode, tw, tc, tmw
    two = (bc + tc) / 2
    if (bm + tm > two) two = bm + tm
    printf "%s estimate on two cores: %.0f min\n", mode, two / 60
  }' "$out/build.txt" "$out/results.txt"
[ $known_count -eq 0 ] || echo "$mode: $known_count known failures listed in doc/known_issues.rst"
[ $skipped -eq 0 ] || echo "$mode: $skipped tests not run after a failure"
[ $stale_count -eq 0 ] || echo "$mode: $stale_count known issues bullets name a test that passes or is not run"
echo "$mode: $passed passed, $failed failed"
[ "$mode" = top ] && [ -z "$select" ] && touch "$build/complete"
exit $status
