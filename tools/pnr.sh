#!/usr/bin/env bash
# =============================================================================
# pnr.sh : unit layouts, sign-off and block timing, equivalence and power
# =============================================================================
# usage: tools/pnr.sh [--power-only] [UNIT...] ; all units of brg_top by default
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
build=build/pnr
platform=${FLOW_HOME:?FLOW_HOME must name the flow scripts}/platforms/asap7
lib=$platform/lib/NLDM
jobs=${PNR_JOBS:-3}
all_units=(brg_adc_ingest brg_pulse_eng brg_anger brg_energy brg_tdc brg_match
           brg_sort brg_xchg brg_coinc brg_lm brg_csr brg_live)
power_only=0
if [[ ${1:-} == --power-only ]]; then
  power_only=1
  shift
fi
units=("$@")
[[ $# -gt 0 ]] || units=("${all_units[@]}")

# replays played twice by one unit, compared by pnr_report.py
repeat_unit=${PNR_REPEAT_UNIT:-brg_match}
[[ " ${units[*]} " == *" $repeat_unit "* ]] || repeat_unit=${units[0]}
repeat_parts=${PNR_REPEAT:-idle_start}
export repeat_unit repeat_parts
start=$(date +%s)
step_start=$start

step_done() {
  local now
  now=$(date +%s)
  echo "$1 took $((now - step_start)) s"
  step_start=$now
}

for tool in gatesyn laypnr eqcheck openroad poppy python3; do
  command -v "$tool" > /dev/null || { echo "missing tool: $tool"; exit 1; }
done

# standard cells at two threshold voltages, RVT and SRAM-Vt
wc_libs=()
bc_libs=()
for vt in RVT SRAM; do
  wc_libs+=("$lib"/asap7sc7p5t_{AO,INVBUF,OA}_${vt}_SS_nldm_2*.lib.gz
            "$lib"/asap7sc7p5t_SEQ_${vt}_SS_nldm_220123.lib
            "$lib"/asap7sc7p5t_SIMPLE_${vt}_SS_nldm_211120.lib.gz)
  bc_libs+=("$lib"/asap7sc7p5t_{AO,INVBUF,OA}_${vt}_FF_nldm_2*.lib.gz
            "$lib"/asap7sc7p5t_SEQ_${vt}_FF_nldm_220123.lib
            "$lib"/asap7sc7p5t_SIMPLE_${vt}_FF_nldm_211120.lib.gz)
done
for file in "${wc_libs[@]}" "${bc_libs[@]}"; do
  [[ -f $file ]] || { echo "missing cell library: $file"; exit 1; }
done
macro_libs=("$lib"/fakeram7_256x32.lib "$lib"/fakeram7_256x256.lib "$lib"/fakeram7_2048x39.lib)

export WC_LIBS="${wc_libs[*]} ${macro_libs[*]}"
export root

if [[ $power_only == 0 ]]; then
  # hierarchical synthesis and unit netlists
  mkdir -p "$build"
  echo "synthesis of brg_top with the unit borders kept"
  gatesyn tools/syn_units.tcl "$build/syn" "${wc_libs[@]}" "${macro_libs[@]}" \
    > "$build/syn.log" 2>&1 || { echo "synthesis failed, see $build/syn.log"; exit 1; }
  python3 syn/unit_netlists.py "$build/syn/brg_top.v" "$build/units" "${units[@]}" \
    || exit 1
  step_done synthesis

  # layouts, at most $jobs at once
  printf "%s\n" "${units[@]}" | xargs -P "$jobs" -I{} tools/pnr_unit.sh {}
  step_done layouts

  # sign-off timing and wiring of each routed unit, one run for each corner
  export TECH_LEF=$platform/lef/asap7_tech_1x_201209.lef
  export LEFS="$platform/lef/asap7sc7p5t_28_R_1x_220121a.lef $platform/lef/asap7sc7p5t_28_SRAM_1x_220121a.lef $platform/lef/fakeram7_256x32.lef $platform/lef/fakeram7_256x256.lef $platform/lef/fakeram7_2048x39.lef"
  export BC_LIBS="${bc_libs[*]} ${macro_libs[*]}"
  # only the named units' logs go, so a later report still finds the others
  mkdir -p "$build/signoff"
  for unit in "${units[@]}"; do
    rm -f "$build/signoff/${unit}_"*
  done
  signoff() {
    local unit=$1 corner=$2 libs
    [[ $corner == WC ]] && libs=$WC_LIBS || libs=$BC_LIBS
    UNIT=$unit CORNER=$corner LIBS=$libs \
      UNIT_RESULTS=$root/build/pnr/flow/$unit/results/asap7/$unit/base \
      openroad -no_init -exit syn/unit_signoff.tcl \
      > "$root/build/pnr/signoff/${unit}_$corner.log" 2>&1 \
      || echo "$unit: sign-off run at $corner failed, see build/pnr/signoff/${unit}_$corner.log"
  }
  export -f signoff
  for unit in "${units[@]}"; do
    echo "$unit WC"
    echo "$unit BC"
  done | xargs -P "$jobs" -L 1 bash -c 'signoff "$0" "$1"'
  step_done "sign-off timing"

  # brg_top from its routed units, one run for each corner
  rm -rf "$build/block"
  mkdir -p "$build/block"
  block() {
    local corner=$1 libs
    [[ $corner == WC ]] && libs=$WC_LIBS || libs=$BC_LIBS
    CORNER=$corner LIBS=$libs BLOCK_TOP=$root/$build/units/brg_top.v \
      BLOCK_FLOW=$root/$build/flow UNITS="${all_units[*]}" \
      laypnr -no_init -exit syn/block_timing.tcl > "$build/block/$corner.log" 2>&1 \
      || echo "block timing at $corner failed, see $build/block/$corner.log"
  }
  block WC &
  block BC &
  wait
  step_done "block timing"
fi

# power of each routed unit over the windows of the idle and rated-load tests
power_status=0
tools/pnr_activity.sh || { echo "activity runs failed, so no power figures"; power_status=1; }
step_done "activity runs"
rm -rf "$build/power"
mkdir -p "$build/power"
if [[ $power_status == 0 ]]; then
  python3 syn/activity_window.py "$build/activity/rated.vcd" "$build/activity/idle.vcd" \
    "${PNR_WINDOW_US:-50}" "$build/activity/window.json" || power_status=1
fi
if [[ $power_status == 0 ]]; then
  cuts=()
  for test in idle rated; do
    python3 syn/unit_port_vcd.py "$build/activity/$test.vcd" "$build/activity/window.json" \
      "$test" "$build/units" "$build/power" "${units[@]}" > "$build/power/cut_$test.log" 2>&1 &
    cuts+=($!)
  done
  for cut in "${cuts[@]}"; do
    wait "$cut" || power_status=1
  done
  [[ $power_status == 0 ]] || echo "port cut failed, see $build/power/cut_*.log"
  step_done "window and port cut"
fi
power() {
  local unit=$1 vcds="" test part
  for test in idle rated; do
    for part in start end; do
      vcds+="${test}_$part $root/build/pnr/power/${unit}_${test}_$part.vcd "
    done
  done
  if [[ $unit == "$repeat_unit" ]]; then
    for part in $repeat_parts; do
      vcds+="repeat_$part $root/build/pnr/power/${unit}_$part.vcd "
    done
  fi
  UNIT=$unit UNIT_RESULTS=$root/build/pnr/flow/$unit/results/asap7/$unit/base POWER_VCDS=$vcds \
    POWER_OUT=$root/build/pnr/power laypnr -exit tools/pnr_power.tcl \
    > "$root/build/pnr/power/$unit.log" 2>&1 \
    || { echo "$unit: power run failed, see build/pnr/power/$unit.log"; return 1; }
  python3 syn/power_groups.py "$root/build/pnr" "$unit" --libs $WC_LIBS \
    > "$root/build/pnr/power/${unit}_groups.log" 2>&1 \
    || { echo "$unit: power groups failed, see build/pnr/power/${unit}_groups.log"; return 1; }
  if [[ $unit == "$repeat_unit" && " $repeat_parts " == *" idle_start "* \
        && " $repeat_parts " == *" idle_end "* ]]; then
    python3 syn/power_groups.py "$root/build/pnr" "$unit" --test repeat_idle --libs $WC_LIBS \
      > "$root/build/pnr/power/${unit}_repeat_groups.log" 2>&1 \
      || { echo "$unit: power groups of the repeated replays failed"; return 1; }
  fi
}
export -f power
if [[ $power_status == 0 ]]; then
  printf "%s\n" "${units[@]}" | xargs -P "$jobs" -I{} bash -c 'power {}' || power_status=1
  step_done "power runs"
fi

if [[ $power_only == 0 ]]; then
  # equivalence of each routed unit
  printf "%s\n" "${units[@]}" | xargs -P "$jobs" -I{} tools/eq_unit.sh {}
  step_done equivalence
fi

echo
status=0
[[ $power_status == 0 ]] || status=1
python3 syn/pnr_report.py --power --block --repeat "$repeat_unit" "$build" "${units[@]}" || status=1
echo "make pnr took $(( ($(date +%s) - start) / 60 )) minutes"
exit $status
