#!/usr/bin/env bash
# =============================================================================
# eq_unit.sh : eqcheck of one routed unit netlist against its RTL
# =============================================================================
# usage: tools/eq_unit.sh UNIT ; exit 0 only on a proof of equivalence
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
unit=$1
routed=$root/build/pnr/flow/$unit/results/asap7/$unit/base/6_final.v
# eqcheck refuses paths through symbolic links and inputs in its own folder
work=$(realpath -m "$root/build/pnr/eq/$unit")
lib=${FLOW_HOME:?FLOW_HOME must name the flow scripts}/platforms/asap7/lib/NLDM

[[ -f $routed ]] || { echo "$unit: no routed netlist $routed"; exit 1; }
rm -rf "$work"
mkdir -p "$work/in"
cp "$routed" "$work/in/net.v"

# cells of both threshold voltages
libs=()
for vt in RVT SRAM; do
  libs+=(
    "$lib"/asap7sc7p5t_AO_${vt}_SS_nldm_211120.lib.gz
    "$lib"/asap7sc7p5t_INVBUF_${vt}_SS_nldm_220122.lib.gz
    "$lib"/asap7sc7p5t_OA_${vt}_SS_nldm_211120.lib.gz
    "$lib"/asap7sc7p5t_SEQ_${vt}_SS_nldm_220123.lib
    "$lib"/asap7sc7p5t_SIMPLE_${vt}_SS_nldm_211120.lib.gz
  )
done
macros=("$lib"/fakeram7_256x32.lib "$lib"/fakeram7_256x256.lib "$lib"/fakeram7_2048x39.lib)
libs+=("${macros[@]}")

ref_libs=()
for file in "$lib"/asap7sc7p5t_SEQ_{RVT,SRAM}_SS_nldm_220123.lib "${macros[@]}"; do
  ref_libs+=(--lib "$file")
done

(cd "$root" && gatesyn ref --top "$unit" "${ref_libs[@]}" \
   -o "$work/in/ref.v" --findings "$work/in/findings.txt" \
   -f rtl/brg_top.f) > "$work/ref.log" 2>&1 || {
  echo "$unit: reference not written, see $work/ref.log"
  exit 1
}

# An x of the RTL (an index past an array, say) is a free choice for
# synthesis, so where the reference holds one the netlist may take any value.
golden_x=free
if grep -Eq '^(x|undriven|full_case|parallel_case)\b' "$work/in/findings.txt"; then
  golden_x=dont_care
  grep -E '^(x|undriven|full_case|parallel_case)\b' "$work/in/findings.txt" \
    | sed "s/^/$unit: reference finding, x taken as dont_care: /"
fi

lib_list=$(printf "'%s', " "${libs[@]}")
cat > "$work/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$unit'
verilog_design2_top: '$unit'
liberty_files: [${lib_list%, }]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk']
budget_wall_s: ${EQ_WALL_S:-1800}
report_json: 'report.json'
JOB

status=0
(cd "$work" && eqcheck --config job.yaml) > "$work/eq.log" 2>&1 || status=$?
verdict=$(grep -o 'Verdict: .*' "$work/eq.log" | tail -1 | cut -c1-160)
echo "$unit: eqcheck exit $status ${verdict:-no verdict}"
exit "$status"
