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
[ -n "${FLOW_HOME:-}" ] || fail "FLOW_HOME must name the flow scripts"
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
  command -v gatesyn >/dev/null || fail "gatesyn not found"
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
