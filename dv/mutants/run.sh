#!/usr/bin/env bash
# =============================================================================
# run.sh : applies each mutant to a copy and runs its test
# =============================================================================
# usage: dv/mutants/run.sh [ID...]   (all rows whose test is named when no ID)
# A mutant is killed when its test fails at run time, the cycle watchdog
# included. A build error is no kill and is reported as such.
set -uo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
work=build/mutants
mkdir -p "$work"

rows=$(grep -v "^#" "$table" | tail -n +2)
if [ $# -gt 0 ]; then
  rows=$(printf '%s\n' "$rows" | grep -E "^($(IFS='|'; echo "$*"))	")
fi

one() {
  local id file line class old new test copy text list
  IFS=$'\t' read -r id file line class old new test <<< "$1"
  [ "$test" != "-" ] || { echo "$id untested (no test named)"; return; }
  copy=$work/$id
  rm -rf "$copy"; mkdir -p "$copy"
  tar -C "$root" --exclude=./build --exclude=./.git -cf - . | tar -C "$copy" -xf -
  text=$(sed -n "${line}p" "$copy/$file")
  if [[ "$text" != *"$old"* ]]; then
    echo "$id line gone"; return
  fi
  python3 - "$copy/$file" "$line" "$old" "$new" <<'PY'
import sys
path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split('\n')
lines[line - 1] = lines[line - 1].replace(old, new, 1)
open(path, 'w').write('\n'.join(lines))
PY
  list=$copy/build/mutant.list
  mkdir -p "$copy/build"
  cat "$copy"/dv/*/tests.list "$copy"/dv/*/long.list 2>/dev/null \
    | grep -E "^\s*$test\s*\|" | head -n 1 > "$list"
  [ -s "$list" ] || { echo "$id test $test not found"; return; }
  if (cd "$copy" && JOBS=1 tools/run_tests.sh build/mutant.list > build/mutant.out 2>&1); then
    echo "$id SURVIVED ($test)"
  elif grep -qE '^[^ ]+:[0-9]+: error:' "$copy/build/tests/$test.log"; then
    echo "$id build error"
  else
    echo "$id killed ($test)"
  fi
}
export -f one
export root work

printf '%s\n' "$rows" | tr '\n' '\0' | xargs -0 -P "$(nproc)" -I{} bash -c 'one "$1"' _ {} | sort | tee "$work/results.txt"
! grep -qE 'SURVIVED|not found' "$work/results.txt"
