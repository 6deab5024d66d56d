#!/usr/bin/env bash
# =============================================================================
# run.sh : run every proof in formal/ and summarize
# =============================================================================
#
# A proof that times out, crashes or ends undecided counts as a failure.

set -u

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/.." && pwd)
work=${FORMAL_WORK:-$root/build/formal}
limit=${FORMAL_LIMIT:-480}
jobs=${FORMAL_JOBS:-$(nproc)}

command -v sby >/dev/null || { echo "missing tool: sby"; exit 1; }
mkdir -p "$work"

# ---------------------------------------------------------------------------
# One proof
# ---------------------------------------------------------------------------
run_one() {
  local file=$1
  local task=$2
  local name
  local start
  local rc
  local verdict
  name=$file.$task
  start=$(date +%s)
  (cd "$here" && timeout --kill-after=10 "$limit" sby -f -d "$work/$name" "$file.sby" "$task") \
    >"$work/$name.log" 2>&1
  rc=$?
  if [ $rc -eq 0 ] && grep -q "DONE (PASS" "$work/$name.log"; then
    verdict=PASS
  elif [ $rc -eq 124 ] || [ $rc -eq 137 ]; then
    verdict="UNDECIDED (time limit ${limit} s)"
  elif grep -q "DONE (FAIL" "$work/$name.log"; then
    verdict="FAIL $(grep -o 'failed assertion [^ ]*' "$work/$name.log" | head -1)"
  else
    verdict="UNDECIDED (sby exit $rc)"
  fi
  printf '%-32s %s, %d s\n' "$name" "$verdict" $(($(date +%s) - start))
}

export -f run_one
export here work limit

# ---------------------------------------------------------------------------
# All proofs
# ---------------------------------------------------------------------------
proofs=$(for sby in "$here"/*.sby; do
  file=$(basename "$sby" .sby)
  for task in $(cd "$here" && sby --dumptasks "$file.sby"); do
    echo "$file $task"
  done
done)

summary=$(echo "$proofs" | xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _)
echo "$summary" | sort

total=$(echo "$summary" | grep -c .)
passed=$(echo "$summary" | grep -c " PASS,")
echo "formal: $passed of $total proofs passed"
[ "$total" -gt 0 ] && [ "$passed" -eq "$total" ]
