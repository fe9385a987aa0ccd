#!/usr/bin/env bash
# Run the stock OpenROAD flow on bnv_top
# usage: syn/run_flow.sh synth|pnr BUILD_DIR, or syn/run_flow.sh unit|unit-pnr BUILD_DIR MODULE
# synth takes the default sizes to a synthesized netlist and its timing report; pnr lays out the
# reduced-size configuration to a routed design; unit synthesizes one module at its default
# parameters and times it at the slow corner; unit-pnr lays out one module at its default parameters.
set -euo pipefail
step=$1
build=$2
root=$(cd "$(dirname "$0")/.." && pwd)
mkdir -p "$build"
build=$(cd "$build" && pwd)
: "${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow}"
export TMPDIR=/tmp
flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$build"
  NUM_CORES="$(nproc)")
case "$step" in
  synth)
    (cd "$FLOW_HOME" && "${flow[@]}" BNV_SIZE=full synth)
    (cd "$FLOW_HOME" && "${flow[@]}" BNV_SIZE=full floorplan)
    ;;
  pnr)
    (cd "$FLOW_HOME" && "${flow[@]}" BNV_SIZE=reduced)
    ;;
  unit)
    unit=$3
    (cd "$FLOW_HOME" && "${flow[@]}" BNV_SIZE=full DESIGN_NAME="$unit" DESIGN_NICKNAME="$unit" synth)
    UNIT="$unit" UNIT_SDC="$root/syn/constraint.sdc" \
      UNIT_NETLIST="$build/results/asap7/$unit/base/1_2_yosys.v" \
      openroad -no_splash -exit "$root/syn/unit_timing.tcl" | tee "$build/$unit.timing.txt"
    ;;
  unit-pnr)
    unit=$3
    # A unit has far more ports than a chip: its die is sized by UNIT_UTIL (percent) so that the
    # perimeter holds every pin.
    (cd "$FLOW_HOME" && "${flow[@]}" BNV_SIZE=full DESIGN_NAME="$unit" DESIGN_NICKNAME="$unit" \
      CORE_UTILIZATION="${UNIT_UTIL:-8}")
    ;;
  *)
    echo "unknown step $step"
    exit 1
    ;;
esac
