#!/usr/bin/env bash
# =============================================================================
# pnr_unit.sh : lay out one unit with laypnr in ORFS
# =============================================================================
# usage: tools/pnr_unit.sh UNIT ; netlist in build/pnr/units/UNIT/UNIT.v
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
unit=$1
unit_dir=$root/build/pnr/units/$unit
work=$root/build/pnr/flow/$unit
results=$work/results/asap7/$unit/base
cores=${PNR_CORES:-3}

[[ -f $unit_dir/$unit.v ]] || { echo "$unit: no netlist in $unit_dir"; exit 1; }
rm -rf "$work"
mkdir -p "$results"
cp "$unit_dir/$unit.v" "$results/1_2_yosys.v"
cat "$root/syn/brg_unit.sdc" "$root/syn/brg_unit_floorplan.sdc" > "$results/1_2_yosys.sdc"

flow=(make -f "${FLOW_HOME:?FLOW_HOME must name the flow scripts}/Makefile"
      DESIGN_CONFIG="$root/syn/config.mk"
      UNIT="$unit" UNIT_DIR="$unit_dir" WORK_HOME="$work"
      OPENROAD_EXE="$(command -v laypnr)" NUM_CORES="$cores"
      FLOORPLAN_HOOK_TCL="$root/tools/pnr_floorplan.tcl"
      POST_DETAIL_ROUTE_TCL="$root/tools/pnr_route.tcl"
      -o "$results/1_2_yosys.v" -o "$results/1_2_yosys.sdc")

"${flow[@]}" finish > "$work/flow.log" 2>&1 || {
  echo "$unit: flow failed, see $work/flow.log"
  tail -20 "$work/flow.log"
  exit 1
}
echo "$unit: flow finished"
