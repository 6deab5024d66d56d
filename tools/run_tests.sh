#!/usr/bin/env bash
# =============================================================================
# run_tests.sh : runs test lists on Poppy, prints the tally
# =============================================================================
# usage: tools/run_tests.sh LIST... ; a test line is
#   name | file lists | top | seed | extra arguments
# A test passes when Poppy exits 0 and its log holds "TEST PASSED".
# Tests named in dv/known_failures.list may fail without failing the run.
# The plusarg +RANDOM_STATE=M gives module M a random start state.
# TEST_ARGS, when set, is added to the arguments of every test, with each
# {name} in it replaced by the test's name, for example
#   TEST_ARGS='+PORT_TRACE=/tmp/traces/{name}.trace'
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
out=build/tests
mkdir -p "$out"
known=dv/known_failures.list
jobs=${JOBS:-$(nproc)}

command -v poppy >/dev/null || { echo "poppy not found"; exit 2; }
[ $# -gt 0 ] || { echo "no test list given"; exit 2; }

run_one() {
  local line=$1 name lists top seed extra args log test_args
  IFS='|' read -r name lists top seed extra <<< "$line"
  name=$(echo $name); top=$(echo $top); seed=$(echo $seed)
  args=()
  for f in $lists; do args+=(-f "$f"); done
  # +RANDOM_STATE=M starts every flop of module M from a value drawn from the seed
  if [[ "$extra" =~ \+RANDOM_STATE=([A-Za-z0-9_]+) ]]; then
    args+=("--two-state=random:$seed" --two-state-module "${BASH_REMATCH[1]}")
  fi
  test_args=${TEST_ARGS:-}
  extra="$extra ${test_args//\{name\}/$name}"
  log=build/tests/$name.log
  if timeout 900 poppy sim "${args[@]}" $extra --top "$top" --seed "$seed" > "$log" 2>&1 \
     && grep -q '^TEST PASSED' "$log"; then
    echo "PASS $name"
  else
    echo "FAIL $name"
  fi
}
export -f run_one

lines=$(cat "$@" | sed -e 's/#.*//' -e '/^[[:space:]]*$/d')
[ -n "$lines" ] || { echo "no tests in $*"; exit 2; }
results=$(printf '%s\n' "$lines" | tr '\n' '\0' | xargs -0 -P "$jobs" -I{} bash -c 'run_one "$1"' _ {} | sort -k2)
printf '%s\n' "$results"

pass=0; fail=0; kfail=0
while read -r verdict name; do
  if [ "$verdict" = PASS ]; then
    pass=$((pass + 1))
  elif [ -f "$known" ] && grep -qx "$name" <(sed -e 's/#.*//' -e 's/[[:space:]]*$//' "$known"); then
    kfail=$((kfail + 1))
    echo "known issue: $name (log build/tests/$name.log)"
  else
    fail=$((fail + 1))
    echo "failed: $name (log build/tests/$name.log)"
  fi
done <<< "$results"
echo "known issues failing as listed: $kfail"
echo "$pass passed, $fail failed"
[ "$fail" -eq 0 ]
