#!/usr/bin/env bash
# Reduced-size netlist of bnv_top from X in Icarus: every control output known after reset
# usage: syn/gate_x.sh BUILD_DIR [CYCLES]
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
build=$1
cycles=${2:-2000}
mkdir -p "$build"
build=$(cd "$build" && pwd)
: "${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow}"
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
netlist=$build/results/asap7/bnv_reduced/base/1_2_yosys.v

"$root/syn/run_flow.sh" gate "$build"

# The macro models start X like the cells, because neither has an initial value
rm -f "$build/gate_x.vvp"
if ! iverilog -g2012 -o "$build/gate_x.vvp" -s tb_gate_x "$root/rtl/bnv_pkg.sv" \
  "$root/dv/gate/tb_gate_x.sv" "$netlist" "$root"/syn/models/*.sv "$cells"/*RVT*.v \
  "$cells/empty.v" >"$build/gate_x.compile.log" 2>&1; then
  cat "$build/gate_x.compile.log"
  echo "gate-x: FAILED, the netlist did not compile"
  exit 1
fi
vvp -n "$build/gate_x.vvp" +cycles="$cycles" | tee "$build/gate_x.log"
grep -q '^GATE X PASSED' "$build/gate_x.log"
