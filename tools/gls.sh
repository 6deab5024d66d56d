#!/usr/bin/env bash
# =============================================================================
# gls.sh : top_smoke on the synthesized netlist in Poppy
# =============================================================================
# usage: tools/gls.sh [NETLIST] ; without NETLIST, tools/synth.sh runs first
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
out=build/gls
mkdir -p "$out"
timeout_s=${GLS_TIMEOUT:-1800}
log=$out/top_smoke.log

fail() {
  echo "gls: FAIL: $*"
  exit 1
}

command -v poppy >/dev/null || fail "poppy not found"
command -v gatesyn >/dev/null || fail "gatesyn not found"
[ -n "${FLOW_HOME:-}" ] || fail "FLOW_HOME must name the flow scripts"

# The platform ships models of its RVT cells only. Models of the SRAM-Vt
# cells are written from their Liberty files on every run, into build/gls,
# where dv/top/gls.f expects them.
lib=$FLOW_HOME/platforms/asap7/lib/NLDM
sram_models=$out/asap7sc7p5t_SRAM_cells.v
rm -f "$sram_models"
gatesyn models \
  --lib "$lib"/asap7sc7p5t_AO_SRAM_SS_nldm_211120.lib.gz \
  --lib "$lib"/asap7sc7p5t_INVBUF_SRAM_SS_nldm_220122.lib.gz \
  --lib "$lib"/asap7sc7p5t_OA_SRAM_SS_nldm_211120.lib.gz \
  --lib "$lib"/asap7sc7p5t_SEQ_SRAM_SS_nldm_220123.lib \
  --lib "$lib"/asap7sc7p5t_SIMPLE_SRAM_SS_nldm_211120.lib.gz \
  -o "$sram_models" > "$out/sram_models.log" 2>&1 ||
  fail "SRAM-Vt cell models not written (log $out/sram_models.log)"

for f in $(sed -n 's/^-v[[:space:]]\+//p' dv/top/gls.f); do
  f=${f//\$\{FLOW_HOME\}/$FLOW_HOME}
  [ -f "$f" ] || fail "cell model $f not found"
done

# ---------------------------------------------------------------------------
# Netlist
# ---------------------------------------------------------------------------
netlist=${1:-}
synth_s=0
if [ -z "$netlist" ]; then
  netlist=build/synth/brg_top.v
  stamp=$out/synth.stamp
  touch "$stamp"
  start=$(date +%s)
  tools/synth.sh brg_top > "$out/synth.log" 2>&1 || fail "synthesis failed (log $out/synth.log)"
  synth_s=$(($(date +%s) - start))
  [ "$netlist" -nt "$stamp" ] || fail "synthesis wrote no new $netlist"
fi
[ -s "$netlist" ] || fail "netlist $netlist not found"

# ---------------------------------------------------------------------------
# Simulation from X
# ---------------------------------------------------------------------------
# Neither -initreg nor --two-state is given, so every cell register and macro
# word starts unknown. The known-outputs checker fails a run that did not.
start=$(date +%s)
timeout "$timeout_s" poppy sim -f dv/top/gls.f "$netlist" -nospecify --timescale 1ns/1ps \
  --top brg_tb_top --seed 1 +TEST=smoke > "$log" 2>&1
rc=$?
sim_s=$(($(date +%s) - start))

[ "$rc" -ne 124 ] || fail "simulation timed out after ${timeout_s} s (log $log)"
[ "$rc" -eq 0 ] || fail "simulator exit $rc (log $log)"
grep -q '^TEST PASSED' "$log" || fail "no TEST PASSED in $log"
known=$(grep -E '^known outputs: [0-9]+ clocks checked in reset, [0-9]+ after release' "$log") ||
  fail "no known-outputs summary in $log"
read -r in_reset after <<< "$(echo "$known" | sed -E 's/.*: ([0-9]+) clocks.*, ([0-9]+) after.*/\1 \2/')"
[ "$in_reset" -gt 0 ] && [ "$after" -gt 0 ] || fail "known-outputs check saw no clocks: $known"

echo "gls: PASS top_smoke on $netlist"
echo "gls: $known"
if [ -n "${1:-}" ]; then
  echo "gls: synthesis skipped, simulation ${sim_s} s"
else
  echo "gls: synthesis ${synth_s} s, simulation ${sim_s} s"
fi
