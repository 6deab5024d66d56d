#!/usr/bin/env bash
# =============================================================================
# run.sh : check the singles link models
# =============================================================================
set -u

root=$(cd "$(dirname "$0")/.." && pwd)
build=${MODEL_BUILD:-$root/build/model}
limit=${MODEL_TIME_LIMIT:-300}
models=${MODELS:-"link_messages merge_pipeline"}
status=0

mkdir -p "$build"

if ! command -v rumur >/dev/null; then
  echo "FAIL: rumur not found"
  exit 1
fi

for model in $models; do
  log=$build/$model.log

  if ! rumur --deadlock-detection stuck "$root/model/$model.m" \
      -o "$build/$model.c" >"$log" 2>&1; then
    echo "FAIL: $model does not translate, see $log"
    status=1
    continue
  fi

  if ! cc -O2 -mcx16 -o "$build/$model" "$build/$model.c" -lpthread \
      >>"$log" 2>&1; then
    echo "FAIL: $model does not compile, see $log"
    status=1
    continue
  fi

  start=$(date +%s)
  timeout "$limit" "$build/$model" >"$log" 2>&1
  rc=$?
  seconds=$(($(date +%s) - start))
  states=$(grep -Eo '[0-9]+ states, [0-9]+ rules fired' "$log" | tail -1)

  if [ $rc -eq 124 ]; then
    echo "FAIL: $model ran past ${limit} s"
    status=1
  elif [ $rc -ne 0 ] || ! grep -q 'No error found' "$log"; then
    echo "FAIL: $model, see $log"
    status=1
  else
    echo "PASS: $model, $states in $seconds s"
  fi
done

exit $status
