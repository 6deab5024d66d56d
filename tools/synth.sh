#!/usr/bin/env bash
# =============================================================================
# synth.sh : full-size synthesis with gatesyn, then timing in OpenSTA
# =============================================================================
# usage: tools/synth.sh [TOP] ; results in build/synth/
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
top=${1:-brg_top}
out=build/synth
mkdir -p "$out"
platform=${FLOW_HOME:?FLOW_HOME must name the flow scripts}/platforms/asap7
lib=$platform/lib/NLDM

# RVT and SRAM-Vt cells, which gatesyn mixes by slack and leakage
slow_libs=()
for vt in RVT SRAM; do
  slow_libs+=(
    "$lib"/asap7sc7p5t_AO_${vt}_SS_nldm_211120.lib.gz
    "$lib"/asap7sc7p5t_INVBUF_${vt}_SS_nldm_220122.lib.gz
    "$lib"/asap7sc7p5t_OA_${vt}_SS_nldm_211120.lib.gz
    "$lib"/asap7sc7p5t_SEQ_${vt}_SS_nldm_220123.lib
    "$lib"/asap7sc7p5t_SIMPLE_${vt}_SS_nldm_211120.lib.gz
  )
done
slow_libs+=(
  "$lib"/fakeram7_256x32.lib
  "$lib"/fakeram7_256x256.lib
  "$lib"/fakeram7_2048x39.lib
)
lib_args=()
for l in "${slow_libs[@]}"; do lib_args+=(--lib "$l"); done

# Nets that reach 32 or more register data pins (the write data of the flop
# tables reaches 256 word groups) get their buffers here rather than in layout,
# so that the OpenSTA run below times them as built.
gatesyn --top "$top" "${lib_args[@]}" --threads "$(nproc)" \
  --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' \
  --sdc syn/brg_top.sdc --same-polarity --figures 'pin_trees 32' --stat "$out/$top.stat" \
  -o "$out/$top.v" -f rtl/brg_top.f 2>&1 | tee "$out/synth.log"

{
  for l in "${slow_libs[@]}"; do echo "read_liberty $l"; done
  echo "read_verilog $out/$top.v"
  echo "link_design $top"
  echo "read_sdc syn/brg_top.sdc"
  echo "report_checks -path_delay max -group_path_count 5 -digits 1"
  echo "report_wns"
  echo "report_tns"
  echo "exit"
} > "$out/sta.tcl"
sta -no_init -exit "$out/sta.tcl" 2>&1 | tee "$out/timing.rpt"

# the run fails on a negative worst slack or a report without one
wns=$(sed -n 's/^wns max //p' "$out/timing.rpt" | tail -1)
[[ -n $wns ]] || { echo "synth: no worst slack in $out/timing.rpt"; exit 1; }
if awk -v wns="$wns" 'BEGIN { exit !(wns < 0) }'; then
  echo "synth: FAIL: worst slack $wns ps"
  exit 1
fi
echo "synth: worst slack $wns ps, met"
