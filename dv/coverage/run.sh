#!/usr/bin/env bash
# =============================================================================
# run.sh : line and branch coverage of the RTL in Verilator
# =============================================================================
# usage: dv/coverage/run.sh [--threshold PERCENT] LIST...
# JOBS sets how many builds and runs go at once, every core unless given.
set -uo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"

threshold=90
lists=()
while [ $# -gt 0 ]; do
  case $1 in
    --threshold) threshold=${2:?}; shift 2 ;;
    --threshold=*) threshold=${1#*=}; shift ;;
    *) lists+=("$1"); shift ;;
  esac
done

out=build/cov
jobs=${JOBS:-$(nproc)}
start=$(date +%s)
failed=0

command -v verilator >/dev/null || { echo "verilator not found"; exit 2; }
command -v verilator_coverage >/dev/null || { echo "verilator_coverage not found"; exit 2; }
command -v python3 >/dev/null || { echo "python3 not found"; exit 2; }
[ ${#lists[@]} -gt 0 ] || { echo "no test list given"; exit 2; }
for list in "${lists[@]}"; do
  [ -f "$list" ] || { echo "missing test list: $list"; exit 2; }
done

rm -rf "$out"
mkdir -p "$out/obj" "$out/run" "$out/dat"

# -----------------------------------------------------------------------------
# Test lines
# -----------------------------------------------------------------------------
cat "${lists[@]}" | sed -e 's/#.*//' -e '/^[[:space:]]*$/d' > "$out/tests.txt"
[ -s "$out/tests.txt" ] || { echo "no tests in ${lists[*]}"; exit 2; }

bad=$(awk -F'|' 'NF != 5' "$out/tests.txt")
if [ -n "$bad" ]; then
  printf 'unparsed test line: %s\n' "$bad"
  exit 2
fi

duplicates=$(awk -F'|' '{gsub(/[[:space:]]/, "", $1); print $1}' "$out/tests.txt" | sort | uniq -d)
if [ -n "$duplicates" ]; then
  printf 'test named twice: %s\n' $duplicates
  exit 2
fi

build_key() {
  local lists=$1 top=$2
  echo "$top-$(echo "$lists" | md5sum | cut -c1-8)"
}

while IFS='|' read -r name lists top seed extra; do
  lists=$(echo $lists); top=$(echo $top)
  echo "$(build_key "$lists" "$top")|$lists|$top"
done < "$out/tests.txt" | sort -u > "$out/builds.txt"

# The shipped design is built on its own and run for no time, so its zero
# counts put every RTL point in the figures, also where no test reaches.
echo "design|rtl/brg_sim.f|brg_top" >> "$out/builds.txt"

# -----------------------------------------------------------------------------
# Builds
# -----------------------------------------------------------------------------
# The model is compiled with light optimization, because its compile time is
# far longer than the runs. The Verilator runtime library is small and takes a
# large share of every run in its assertion and coroutine calls, so it is
# compiled at -O2.
cxx_flags="OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O2"

build_one() {
  local key=$1 lists top args
  IFS='|' read -r key lists top < "$out/obj/$key.spec"
  args=()
  for f in $lists; do args+=(-f "$f"); done
  local TIMEFORMAT="$key %R %U %S"
  if { time { verilator --cc --exe --main --timing --assert --coverage-line --coverage-user \
                -Wno-fatal -Wno-lint -Wno-style \
                --x-assign unique --x-initial unique \
                --output-groups "$jobs" \
                --top-module "$top" dv/coverage/coverage.vlt "${args[@]}" \
                --Mdir "$out/obj/$key" -o sim \
              && make -C "$out/obj/$key" -f "V$top.mk" $cxx_flags sim; } \
              > "$out/obj/$key.log" 2>&1; } 2> "$out/obj/$key.time"; then
    echo "BUILT $key" > "$out/obj/$key.verdict"
  else
    echo "BUILD-FAILED $key" > "$out/obj/$key.verdict"
  fi
}

# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------
# Every test starts from random register and memory contents drawn from its
# seed. A path in a plusarg is taken relative to the test's own folder.
run_one() {
  local name lists top seed extra key dir arg log
  IFS='|' read -r name lists top seed extra < "$out/run/$1/line"
  name=$(echo $name); lists=$(echo $lists); top=$(echo $top); seed=$(echo $seed)
  key=$(build_key "$lists" "$top")
  dir=$out/run/$name
  log=$dir/sim.log
  if [ ! -x "$out/obj/$key/sim" ]; then
    echo "NOT-BUILT $name" > "$dir/verdict"
    return
  fi
  for arg in $extra; do
    if [[ "$arg" == +*=*/* ]]; then mkdir -p "$dir/$(dirname "${arg#*=}")"; fi
  done
  local TIMEFORMAT="$name %R %U %S"
  { time (cd "$dir" && timeout 1800 "$root/$out/obj/$key/sim" \
     +verilator+seed+"$seed" +verilator+rand+reset+2 $extra \
     +verilator+coverage+file+coverage.dat > sim.log 2>&1) ; } 2> "$dir/time.txt"
  local status=$?
  if [ $status -eq 0 ] && grep -q '^TEST PASSED' "$log" && ! grep -q '^TEST FAILED' "$log" \
     && [ -s "$dir/coverage.dat" ]; then
    cp "$dir/coverage.dat" "$out/dat/$name.dat"
    echo "PASS $name" > "$dir/verdict"
  elif [ $status -eq 124 ]; then
    echo "TIMEOUT $name" > "$dir/verdict"
  else
    echo "FAIL $name" > "$dir/verdict"
  fi
}
export -f build_one run_one build_key
export root out jobs cxx_flags

# -----------------------------------------------------------------------------
# Schedule
# -----------------------------------------------------------------------------
# Builds and runs share one make job server, so a test starts as soon as its
# testbench is built. Tests named in run_times.txt start first, longest first,
# so that a long test does not end the run alone. The rest keep list order.
while IFS='|' read -r key lists top; do
  echo "$key|$lists|$top" > "$out/obj/$key.spec"
done < "$out/builds.txt"

awk -F'|' '{name = $1; gsub(/[[:space:]]/, "", name); print name}' "$out/tests.txt" \
  > "$out/names.txt"
while IFS='|' read -r name rest; do
  name=$(echo $name)
  mkdir -p "$out/run/$name"
  echo "$name|$rest" > "$out/run/$name/line"
done < "$out/tests.txt"

sed -e 's/#.*//' -e '/^[[:space:]]*$/d' dv/coverage/run_times.txt \
  | sort -k2,2nr | awk 'NR == FNR { listed[$1] = 1; next } $1 in listed' "$out/names.txt" - \
  | awk '{print $1}' > "$out/order.txt"
grep -vxF -f "$out/order.txt" "$out/names.txt" >> "$out/order.txt"

{
  echo "SHELL := /bin/bash"
  echo "all: $(sed 's|.*|run/&/verdict|' "$out/order.txt" | tr '\n' ' ') obj/design.verdict"
  while IFS='|' read -r key lists top; do
    printf 'obj/%s.verdict:\n\t+@cd "$$root" && build_one %s\n' "$key" "$key"
  done < "$out/builds.txt"
  while IFS='|' read -r name lists top seed extra; do
    name=$(echo $name); lists=$(echo $lists); top=$(echo $top)
    printf 'run/%s/verdict: obj/%s.verdict\n\t@cd "$$root" && run_one %s\n' \
      "$name" "$(build_key "$lists" "$top")" "$name"
  done < "$out/tests.txt"
} > "$out/schedule.mk"

echo "building $(wc -l < "$out/builds.txt") testbenches, running $(wc -l < "$out/tests.txt") tests"
make -s -k -j "$jobs" -C "$out" -f schedule.mk all

# A build or test that left no verdict counts as failed.
cut -d'|' -f1 "$out/builds.txt" | while read -r key; do
  cat "$out/obj/$key.verdict" 2>/dev/null || echo "BUILD-FAILED $key"
done | sort > "$out/builds.result"
sort "$out/builds.result"
while read -r name; do
  cat "$out/run/$name/verdict" 2>/dev/null || echo "FAIL $name"
done < "$out/names.txt" | sort -k2 > "$out/runs.result"
cat "$out"/obj/*.time > "$out/build_times.txt" 2>/dev/null
cat "$out"/run/*/time.txt > "$out/run_times.txt" 2>/dev/null

mkdir -p "$out/run/design"
if [ -x "$out/obj/design/sim" ] \
   && (cd "$out/run/design" && timeout 60 "$root/$out/obj/design/sim" \
         +verilator+coverage+file+coverage.dat > sim.log 2>&1) \
   && [ -s "$out/run/design/coverage.dat" ]; then
  sed -E "s/' [0-9]+$/' 0/" "$out/run/design/coverage.dat" > "$out/design.dat"
else
  echo "design points not written (log $out/run/design/sim.log)"
  failed=1
fi

while read -r verdict key; do
  [ "$verdict" = BUILT ] && continue
  echo "build failed: $key (log $out/obj/$key.log)"
  failed=1
done < "$out/builds.result"
# A test listed in dv/known_failures.list is reported and adds no coverage,
# but does not fail the run.
known=dv/known_failures.list
while read -r verdict name; do
  [ "$verdict" = PASS ] && continue
  if [ -f "$known" ] && grep -qx "$name" <(sed -e 's/#.*//' -e 's/[[:space:]]*$//' "$known"); then
    echo "known issue: $(echo "$verdict" | tr 'A-Z-' 'a-z ') test $name (log $out/run/$name/sim.log)"
    continue
  fi
  echo "$(echo "$verdict" | tr 'A-Z-' 'a-z ') test: $name (log $out/run/$name/sim.log)"
  failed=1
done < "$out/runs.result"
echo "$(grep -c '^PASS' "$out/runs.result") of $(wc -l < "$out/tests.txt") tests passed"

# -----------------------------------------------------------------------------
# Merge, annotate and summarize
# -----------------------------------------------------------------------------
# Only passing tests count towards coverage.
if ! ls "$out"/dat/*.dat >/dev/null 2>&1 || [ ! -s "$out/design.dat" ]; then
  echo "no passing test or no design points, so no coverage"
  exit 1
fi

verilator_coverage --write "$out/merged.dat" "$out/design.dat" "$out"/dat/*.dat \
  || { echo "merge failed"; exit 1; }
verilator_coverage --annotate "$out/annotated" --annotate-min 1 "$out/merged.dat" \
  > "$out/annotate.log" 2>&1 || { echo "annotation failed"; exit 1; }

python3 dv/coverage/summary.py --dat "$out/merged.dat" --design rtl/brg_top.f \
  --exclusions dv/coverage/exclusions.txt --threshold "$threshold" \
  --uncovered "$out/uncovered.txt"
summary=$?

python3 dv/coverage/cover.py --dat "$out/merged.dat" --points dv/coverage/cover_points.txt
cover=$?

echo "run time $(( $(date +%s) - start )) s"
[ $failed -eq 0 ] && [ $summary -eq 0 ] && [ $cover -eq 0 ]
