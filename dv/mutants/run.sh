#!/usr/bin/env bash
# =============================================================================
# run.sh : applies each mutant to a copy and runs its test
# =============================================================================
# usage: dv/mutants/run.sh [ID...]   (all rows whose test is named when no ID)
#        dv/mutants/run.sh --rows   (only checks that each row's line is there)
# JOBS sets how many mutants run at once, every core unless given.
# A mutant is killed when its test fails at run time, the cycle watchdog
# included. A build error is no kill and is reported as such. A row whose test
# is "equivalent" is proved equal to the original by dv/mutants/prove.sh, and
# a survivor listed in waivers.tsv (two at most, each with its reason) does
# not fail the run.
set -uo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
work=build/mutants
mkdir -p "$work"

rows=$(grep -v "^#" "$table" | tail -n +2)

# --rows: checks only that every row's line still holds its text (make lint)
if [ "${1:-}" = --rows ]; then
  bad=0
  while IFS=$'\t' read -r id file line class old new test; do
    python3 dv/mutants/apply.py "$file" /dev/null "$line" "$old" "$new" \
      || { echo "$id line gone: $file:$line"; bad=1; }
  done <<< "$rows"
  [ $bad = 0 ] && echo "mutants: $(printf '%s\n' "$rows" | wc -l) rows apply"
  exit $bad
fi
if [ $# -gt 0 ]; then
  rows=$(printf '%s\n' "$rows" | grep -E "^($(IFS='|'; echo "$*"))	")
fi

one() {
  local id file line class old new test copy list
  IFS=$'\t' read -r id file line class old new test <<< "$1"
  [ "$test" != "-" ] || { echo "$id untested (no test named)"; return; }
  if [ "$test" = equivalent ]; then
    if dv/mutants/prove.sh "$id" > /dev/null 2>&1; then
      echo "$id equivalent (proved)"
    else
      echo "$id SURVIVED (equivalence not proved)"
    fi
    return
  fi
  copy=$work/$id
  rm -rf "$copy"; mkdir -p "$copy"
  tar -C "$root" --exclude=./build --exclude=./.git -cf - . | tar -C "$copy" -xf -
  if ! python3 dv/mutants/apply.py "$copy/$file" "$copy/$file" "$line" "$old" "$new"; then
    echo "$id line gone"; return
  fi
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

printf '%s\n' "$rows" | tr '\n' '\0' | xargs -0 -P "${JOBS:-$(nproc)}" -I{} bash -c 'one "$1"' _ {} | sort > "$work/results.txt"

waivers=dv/mutants/waivers.tsv
status=0
if [ "$(grep -vc '^#' "$waivers")" -gt 2 ]; then
  echo "more than two waivers in $waivers"
  status=1
fi
while read -r id verdict rest; do
  if [ "$verdict" = SURVIVED ] && grep -qP "^$id\t" "$waivers"; then
    echo "$id waived: $(grep -P "^$id\t" "$waivers" | cut -f2)"
  else
    echo "$id $verdict $rest"
    case "$verdict" in SURVIVED|untested|test|build|line) status=1 ;; esac
  fi
done < "$work/results.txt"
killed=$(grep -c ' killed\| equivalent' "$work/results.txt")
echo "mutants: $killed killed or proved equivalent of $(wc -l < "$work/results.txt") run"
exit $status
