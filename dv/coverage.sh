#!/usr/bin/env bash
# Line and branch coverage of the RTL over the top-level test list
# usage: dv/coverage.sh TOP_BUILD_DIR COVERAGE_DIR [JOBS]
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
top=${1:-$root/build/top}
build=${2:-$root/build/coverage}
jobs=${3:-2}
mkdir -p "$top" "$build"
top=$(cd "$top" && pwd)
build=$(cd "$build" && pwd)

# Reuse the data of the last full top-level run when nothing it depends on has changed since
stale=yes
if [ -e "$top/complete" ]; then
  stale=$(cd "$root" && find rtl dv/tb dv/model dv/tests dv/run_tests.sh -newer "$top/complete" \
    ! -name list_long.txt -type f | head -1)
fi
if [ -n "$stale" ]; then
  echo "coverage: running the top-level list"
  "$root/dv/run_tests.sh" top "$top" "$jobs" || echo "coverage: some top-level tests failed, their data is left out"
else
  echo "coverage: using the data of the last top-level run in $top"
fi
if ! ls "$top"/cov/*.dat >/dev/null 2>&1; then
  echo "coverage: FAILED, no top-level test passed, so there is no coverage data"
  exit 1
fi

# Merge and write lcov data
verilator_coverage --write "$build/merged.dat" "$top"/cov/*.dat || exit 1
verilator_coverage --write-info "$build/coverage.info" "$build/merged.dat" || exit 1

python3 - "$root" "$build/coverage.info" "$build/merged.dat" <<'PY'
import glob, os, re, sys

root, info, dat = sys.argv[1:4]
THRESHOLD = 90.0
rtl = sorted(glob.glob(os.path.join(root, "rtl", "*.sv")) +
             glob.glob(os.path.join(root, "rtl", "common", "*.sv")))
rel = {os.path.realpath(p): os.path.relpath(p, root) for p in rtl}

# Lines and branch points per RTL file from the lcov data
files = {}
name = None
for line in open(info):
    line = line.strip()
    if line.startswith("SF:"):
        path = line[3:]
        if not os.path.isabs(path):
            path = os.path.join(root, path)
        name = rel.get(os.path.realpath(path))
        if name:
            files.setdefault(name, {"lines": {}, "branches": {}})
    elif name and line.startswith("DA:"):
        num, count = line[3:].split(",")[:2]
        lines = files[name]["lines"]
        lines[int(num)] = max(lines.get(int(num), 0), int(count))
    elif name and line.startswith("BRDA:"):
        num, block, branch, count = line[5:].split(",")
        # Instances of one module repeat a branch point, so merge on lcov's own key
        key = (int(num), block, branch)
        branches = files[name]["branches"]
        branches[key] = max(branches.get(key, 0), 0 if count == "-" else int(count))
    elif line == "end_of_record":
        name = None

print()
print(f"{'file':40} {'lines':>15} {'line %':>7} {'branches':>15} {'branch %':>8}")
total_l = hit_l = total_b = hit_b = 0
for path in sorted(rel.values()):
    data = files.get(path)
    if data is None:
        print(f"{path:40} {'no coverage points':>15}")
        continue
    nl = len(data["lines"])
    hl = sum(1 for c in data["lines"].values() if c > 0)
    nb = len(data["branches"])
    hb = sum(1 for c in data["branches"].values() if c > 0)
    total_l += nl; hit_l += hl; total_b += nb; hit_b += hb
    lp = 100.0 * hl / nl if nl else 100.0
    bp = 100.0 * hb / nb if nb else 100.0
    print(f"{path:40} {hl:>7}/{nl:<7} {lp:>7.1f} {hb:>7}/{nb:<7} {bp:>8.1f}")
line_pct = 100.0 * hit_l / total_l if total_l else 0.0
branch_pct = 100.0 * hit_b / total_b if total_b else 0.0
print(f"{'total':40} {hit_l:>7}/{total_l:<7} {line_pct:>7.1f} {hit_b:>7}/{total_b:<7} {branch_pct:>8.1f}")

# Exclusions written in the RTL, each needs a reason comment next to it
print()
print("exclusions")
missing = 0
count = 0
for path in rtl:
    text = open(path).read().splitlines()
    for i, line in enumerate(text):
        if "verilator coverage_off" not in line:
            continue
        count += 1
        reason = ""
        same = re.sub(r"/\*\s*verilator coverage_off\s*\*/", "", line).strip()
        if same.startswith("//"):
            reason = same[2:].strip()
        j = i - 1
        while not reason and j >= 0 and text[j].strip().startswith("//"):
            reason = text[j].strip()[2:].strip()
            j -= 1
        end = next((k for k in range(i + 1, len(text)) if "verilator coverage_on" in text[k]), None)
        span = f"{i + 1}-{end + 1}" if end is not None else f"{i + 1}-end"
        relpath = os.path.relpath(path, root)
        if reason:
            print(f"  {relpath}:{span}: {reason}")
        else:
            print(f"  {relpath}:{span}: NO REASON GIVEN")
            missing += 1
if count == 0:
    print("  none")

# Test plan cover points: covergroup bins and cover properties from the data file
print()
print("cover points")
points = []
for line in open(dat):
    m = re.match(r"C '(.*)' (\d+)$", line.rstrip("\n"))
    if not m:
        continue
    fields = dict(kv.split("\x02", 1) for kv in m.group(1).split("\x01") if "\x02" in kv)
    page = fields.get("page", "")
    if page.startswith("v_covergroup") or page.startswith("v_user"):
        where = f"{fields.get('f', '?')}:{fields.get('l', '?')}"
        label = (fields.get("h", "") or fields.get("o", "")).replace("__vlAnonCG_", "")
        if where.startswith("rtl/sva") or "/rtl/sva/" in where:
            continue
        points.append((label, where, int(m.group(2))))
known = open(os.path.join(root, "doc", "known_issues.rst")).read().splitlines()
misses = []
if points:
    hit = sum(1 for p in points if p[2] > 0)
    for label, where, n in sorted(points):
        print(f"  {'hit ' if n else 'MISS'} {n:>9}  {label}  ({where})")
    print(f"  {hit} of {len(points)} cover points hit")
    if hit < len(points):
        misses.append(("cover_points", f"{len(points) - hit} cover points missed"))
else:
    print("  none defined in the testbench")
if line_pct < THRESHOLD:
    misses.append(("lines", f"lines {line_pct:.1f}% below {THRESHOLD:.0f}%"))
if branch_pct < THRESHOLD:
    misses.append(("branches", f"branches {branch_pct:.1f}% below {THRESHOLD:.0f}%"))

# A miss listed in the known issues as ``coverage:<what>`` is reported but does not fail. Data
# that is missing altogether fails whether listed or not.
print()
failed = missing > 0
if missing:
    print(f"coverage: {missing} exclusion(s) without a reason")
if total_l == 0 or total_b == 0:
    print("coverage: no line or branch data for the RTL")
    failed = True
if not points:
    print("coverage: no cover point data")
    failed = True
for what, text in misses:
    if any(line.startswith(f"* ``coverage:{what}``") for line in known):
        print(f"coverage: {text}, known miss")
    else:
        print(f"coverage: {text}")
        failed = True
print(f"coverage: lines {line_pct:.1f}%, branches {branch_pct:.1f}% (target {THRESHOLD:.0f}% each): "
      f"{'FAIL' if failed else 'PASS'}")
sys.exit(1 if failed else 0)
PY
