#!/usr/bin/env bash
# Top-level test on the reduced-size netlist of bnv_top, or with rtl on the RTL at the same sizes
# usage: syn/gate_test.sh BUILD_DIR [rtl]
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
build=$1
target=${2:-netlist}
test=end_to_end
seed=seed_gentle_rain
mkdir -p "$build"
build=$(cd "$build" && pwd)
: "${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow}"
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
netlist=$build/results/asap7/bnv_reduced/base/1_2_yosys.v

# The bound checkers are left out because they name RTL signals that the netlist no longer has.
# The netlist's bnv_top has its sizes built in, so the testbench's size overrides find no
# parameter (PINNOTFOUND). Verilator runs the cell library's UDP flops as they are and skips
# its specify blocks.
if [ "$target" = rtl ]; then
  dut=(-f rtl/bnv.f)
  obj=$build/rtl_test
else
  "$root/syn/run_flow.sh" gate "$build"
  dut=(rtl/bnv_pkg.sv "$netlist" "$root"/syn/models/*.sv "$cells"/*RVT*.v "$cells/empty.v"
    -Wno-PINNOTFOUND -Wno-SPECIFYIGN)
  obj=$build/gate_test
fi
mapfile -t tb < <(grep -v '^-f' "$root/dv/tb/tb.f")
plusargs=$(awk -v t="$test" -v s="$seed" '$1 == t && $2 == s { $1 = $2 = $3 = ""; print }' \
  "$root/dv/tests/list.txt")

start=$(date +%s)
if ! (cd "$root" && verilator --main --exe --build --timing --assert -Wno-fatal -Wno-lint \
  -Wno-style --x-assign unique --x-initial unique -O2 -j 2 --output-split-cfuncs 2000 \
  +define+TB_SMALL "${dut[@]}" "${tb[@]}" --top-module tb_top -Mdir "$obj" -o Vtb_top \
  -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O1 \
  >"$build/$target.build.log" 2>&1); then
  tail -20 "$build/$target.build.log"
  echo "gate-test: FAILED, the $target build failed"
  exit 1
fi
echo "gate-test: $target built in $(($(date +%s) - start)) s"

start=$(date +%s)
log=$build/$target.$test.log
# shellcheck disable=SC2086
"$obj/Vtb_top" +test="$test" +seed="$seed" $plusargs >"$log" 2>&1 || true
echo "gate-test: $target ran $test in $(($(date +%s) - start)) s"
grep -E 'cycles used|TEST (PASSED|FAILED)' "$log" || tail -5 "$log"
grep -q "^TEST PASSED: $test" "$log" && ! grep -q "TEST FAILED" "$log"
