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
seq_lib=$(ls "$FLOW_HOME"/platforms/asap7/lib/NLDM/asap7sc7p5t_SEQ_RVT_TT_nldm_*.lib)
netlist=$build/results/asap7/bnv_reduced/base/1_2_yosys.v
flags=(--timing --assert -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique -O2
  --output-split-cfuncs 2000)
opt=(OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1)
log=$build/$target.build.log

# Netlist as a model of its own
# In one Verilator run the netlist needs about 30 GB, so every unit of bnv_top and every module
# below it that keeps at least 10,000 cells of its own is a hier_block, verilated and compiled
# alone. Verilator refuses a hier_block in a run that has delays, and the testbench packages have
# them, so bnv_top is built here as a library (--lib-create) that the testbench then links.
netlist_model() {
  local dir=$1
  rm -rf "$dir"
  mkdir -p "$dir/modules"

  # The flop models are written by Yosys from the Liberty file, because Verilator runs the flow's
  # set/reset flop (DFFASRHQNx1, a UDP with level-sensitive rows) as logic that changes on the
  # clock edge itself, and the next flop on that clock then takes the new value a cycle early.
  yosys -q -p "read_liberty -ignore_miss_func $seq_lib; write_verilog -noattr $dir/seq_cells.v"
  local gates=("$cells"/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_*.v)

  # One file per module, found through -y. Escaped module names are made plain, because the
  # wrapper that Verilator writes for a hier_block has the plain form of the name. An escaped
  # instance would not find it, and the parent's run would read the block's modules again.
  awk -v dir="$dir/modules" -v vlt="$dir/blocks.vlt" '
    function plain(text) {
      sub(/^\\/, "", text)
      gsub(/[^A-Za-z0-9_]+/, "_", text)
      return text
    }
    BEGIN { print "`verilator_config" > vlt }
    /^module / {
      raw = $2
      sub(/\(.*/, "", raw)
      sub(/^\\/, "", raw)
      name = plain(raw)
      sub(/^module \\[^ ]+ /, "module " name " ")
      count = 0
      file = dir "/" name ".v"
      printf "%s", head > file
      head = ""
    }
    !file { head = head $0 "\n"; next }
    /^ +\\bnv_[^ ]+\$bnv_top/ {
      indent = $0
      sub(/[^ ].*/, "", indent)
      module = plain($1)
      sub(/^ +\\[^ ]+ /, indent module " ")
    }
    { print > file }
    /_ASAP7_75t_R/ { count++ }
    /^endmodule/ {
      close(file)
      file = ""
      if (raw ~ /\$bnv_top\.u_[a-z0-9_]+$/ || (raw != "bnv_top" && count >= 10000)) {
        printf "hier_block -module \"%s\"\n", name > vlt
      }
    }' "$netlist"

  # With MAKE set to true Verilator stops once it has written the block plan, so the 9 GB that it
  # holds for the whole netlist is freed before the blocks are verilated.
  MAKE=true verilator --cc "${flags[@]}" -j 1 --hierarchical --lib-create bnv_top "$dir/blocks.vlt" \
    rtl/bnv_pkg.sv "$dir/modules/bnv_top.v" -y "$dir/modules" syn/models/*.sv "$dir/seq_cells.v" \
    "${gates[@]}" "$cells/empty.v" -Wno-SPECIFYIGN --top-module bnv_top -Mdir "$dir"

  # A block run that reads bnv_top also reads every module under it (5.5 GB and 50 s a block), so
  # bnv_top is dropped from every run but its own and a block reads only its own modules.
  local args
  for args in "$dir"/V*__hierMkArgs.f; do
    if [ "$args" != "$dir/Vbnv_top__hierMkArgs.f" ]; then
      sed -i "\|^$dir/modules/bnv_top.v\$|d" "$args"
    fi
  done

  # The blocks compile at -O0, because at -O1 the DMA engine's 850 MB of C++ alone needed more
  # than an hour on two cores.
  make -C "$dir" -f Vbnv_top_hier.mk -j 2 hier_build OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0
}

# The bound checkers are left out because they name RTL signals that the netlist no longer has.
# The netlist's bnv_top has its sizes built in, so the testbench's size overrides find no
# parameter (PINNOTFOUND). Verilator skips the specify blocks of the cell models.
if [ "$target" = rtl ]; then
  dut=(-f rtl/bnv.f)
  obj=$build/rtl_test
  start=$(date +%s)
  : >"$log"
else
  "$root/syn/run_flow.sh" gate "$build"
  obj=$build/gate_test
  start=$(date +%s)
  if ! (cd "$root" && netlist_model "$build/gate_model" >"$log" 2>&1); then
    tail -20 "$log"
    echo "gate-test: FAILED, the netlist model did not build"
    exit 1
  fi
  libs=("$build"/gate_model/lib*.a "$build"/gate_model/*/lib*.a)
  dut=(rtl/bnv_pkg.sv "$build/gate_model/bnv_top.sv" -Wno-PINNOTFOUND
    -LDFLAGS "-Wl,--start-group ${libs[*]} -Wl,--end-group")
fi
mapfile -t tb < <(grep -v '^-f' "$root/dv/tb/tb.f")
plusargs=$(awk -v t="$test" -v s="$seed" '$1 == t && $2 == s { $1 = $2 = $3 = ""; print }' \
  "$root/dv/tests/list.txt")

if ! (cd "$root" && verilator --main --exe --build "${flags[@]}" -j 2 +define+TB_SMALL \
  "${dut[@]}" "${tb[@]}" --top-module tb_top -Mdir "$obj" -o Vtb_top \
  -MAKEFLAGS "${opt[0]}" -MAKEFLAGS "${opt[1]}" -MAKEFLAGS "${opt[2]}" >>"$log" 2>&1); then
  tail -20 "$log"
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
