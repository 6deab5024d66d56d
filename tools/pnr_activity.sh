#!/usr/bin/env bash
# =============================================================================
# pnr_activity.sh : Poppy runs that dump idle and rated-load activity
# =============================================================================
# usage: tools/pnr_activity.sh ; VCDs in build/pnr/activity/
# The tests top_idle and top_rated_load come from dv/top/tests.list and dump
# the unit ports from time 0 until +VCD_US after the clock that sets RUN. Both
# run with live time on at the shortest frame (+LT_LOG2=18), the setting
# under which brg_live does most work.
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
out=build/pnr/activity
vcd_us=${PNR_VCD_US:-80}
# top_rated_load writes its vectors to build/tests, which only the test runner makes
mkdir -p "$out" build/tests

run_activity() {
  local test=$1 kind=$2 line name lists top seed extra args
  line=$(sed -e 's/#.*//' dv/top/tests.list | grep -E "^[[:space:]]*$test[[:space:]]*\|" || true)
  [[ -n $line ]] || { echo "$test: not in dv/top/tests.list"; return 1; }
  IFS='|' read -r name lists top seed extra <<< "$line"
  top=$(echo $top); seed=$(echo $seed)
  args=()
  for list in $lists; do args+=(-f "$list"); done
  rm -f "$out/$kind.vcd"
  if ! poppy sim "${args[@]}" $extra +LT_LOG2=18 +VCD="$out/$kind.vcd" +VCD_US="$vcd_us" \
         --top "$top" --seed "$seed" > "$out/$kind.log" 2>&1; then
    echo "$test: simulation failed, see $out/$kind.log"
    return 1
  fi
  grep -q '^TEST PASSED' "$out/$kind.log" || { echo "$test: no TEST PASSED"; return 1; }
  grep -q 'activity dump ended' "$out/$kind.log" || { echo "$test: no end of the activity dump"; return 1; }
  [[ -s $out/$kind.vcd ]] || { echo "$test: empty VCD"; return 1; }
  echo "$test: $out/$kind.vcd"
}

status=0
run_activity top_idle idle &
idle_pid=$!
run_activity top_rated_load rated || status=1
wait "$idle_pid" || status=1
exit $status
