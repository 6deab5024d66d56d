#!/usr/bin/env bash
# =============================================================================
# draw.sh : draws one-line RTL faults into the mutant table
# =============================================================================
# usage: dv/mutants/draw.sh COUNT SEED UNIT...   (appends rows to mutants.tsv)
# Half of each draw comes from control lines and half from data lines, or all
# of it from one class when DRAW_CLASS is control or data, so that rows drawn
# in place of ones that left keep the table's halves. DRAW_SINCE=COMMIT keeps
# only lines added or changed since that commit, to draw over one feature. Each
# line takes the first operator of the fixed list, counted from a place set by
# its line number, that changes it. These are deliberate test bugs, applied
# to a copy of the tree only.
set -euo pipefail
cd "$(dirname "$0")/../.."
table=dv/mutants/mutants.tsv
count=$1
seed=$2
shift 2

# fixed operator list, "from => to"
operators='
 == => != 
 != => == 
 < => <= 
 > => >= 
 >= => > 
 && => || 
 || => && 
 + => - 
 - => + 
 & => | 
 | => & 
1'"'"'b1=>1'"'"'b0
1'"'"'b0=>1'"'"'b1
(!=>(
'

# candidate lines: statements of unit RTL, not checkers, comments or declarations
candidates() {
  for unit in "$@"; do
    for file in rtl/"$unit"/*.sv; do
      case "$file" in *_checker.sv|*_gen.*|*recip_seed.sv) continue ;; esac
      grep -nE '(<=|=|if \(|\?)' "$file" \
        | grep -vE '^[0-9]+:\s*(//|logic|input|output|localparam|parameter|typedef|module|\.|assert|a_|cover)' \
        | sed "s|^|$file:|"
    done
  done
}

control_re='(if \(|else|case|valid|ready|full|empty|state|enable|_en\b|busy|stall|count|ptr|armed|pending|stale|idle)'
rand_src() { openssl enc -aes-256-ctr -pass pass:"$seed" -nosalt </dev/zero 2>/dev/null; }

# line numbers of the working tree that differ from COMMIT, one file:line a row
changed_lines() {
  local file
  for unit in "$@"; do
    for file in rtl/"$unit"/*.sv; do
      git diff -U0 -w "$DRAW_SINCE" -- "$file" \
        | sed -nE 's/^@@ -[0-9,]+ \+([0-9]+)(,([0-9]+))? @@.*/\1 \3/p' \
        | awk -v f="$file" '{n = ($2 == "") ? 1 : $2; for (i = 0; i < n; i++) print f ":" $1 + i}'
    done
  done
}

all=$(candidates "$@")
if [ -n "${DRAW_SINCE:-}" ]; then
  git rev-parse --verify -q "$DRAW_SINCE^{commit}" > /dev/null \
    || { echo "DRAW_SINCE names no commit: $DRAW_SINCE"; exit 1; }
  all=$(printf '%s\n' "$all" | awk -F: 'NR == FNR {keep[$1 ":" $2]; next} ($1 ":" $2) in keep' \
    <(changed_lines "$@") - || true)
fi
control=$(printf '%s\n' "$all" | grep -E "$control_re" || true)
data=$(printf '%s\n' "$all" | grep -vE "$control_re" || true)

[ -f "$table" ] || printf 'id\tfile\tline\tclass\told\tnew\ttest\n' > "$table"
# ids continue after the highest one, so a row that left keeps its id unused
next=$(( $(awk -F'\t' '$1 ~ /^M[0-9]+$/ {n = substr($1, 2) + 0; if (n > max) max = n} END {print max + 0}' "$table") + 1 ))

emit() {
  local class=$1 want=$2 pool=$3 made=0 entry file line text new unit test
  while read -r entry; do
    [ "$made" -lt "$want" ] || break
    file=${entry%%:*}; entry=${entry#*:}
    line=${entry%%:*}; text=${entry#*:}
    grep -qP "^[^\t]*\t$file\t$line\t" "$table" && continue
    new=$(OPERATORS="$operators" python3 -c '
import os, sys
ops = [o.split("=>") for o in os.environ["OPERATORS"].split("\n") if "=>" in o]
line, text = int(sys.argv[1]), sys.argv[2]
for k in range(len(ops)):
    old, new = ops[(line + k) % len(ops)]
    if old in text:
        print(text.replace(old, new, 1))
        break
' "$line" "$text")
    [ -n "$new" ] && [ "$new" != "$text" ] || continue
    unit=${file#rtl/}; unit=${unit%%/*}
    test=$(awk -v u="$unit" '$1 == u {print $2}' dv/mutants/tests.map)
    printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next" "$file" "$line" "$class" \
      "$(echo "$text" | sed 's/^\s*//')" "$(echo "$new" | sed 's/^\s*//')" "${test:--}" >> "$table"
    next=$((next + 1)); made=$((made + 1))
  done < <(printf '%s\n' "$pool" | shuf --random-source=<(rand_src))
}

case "${DRAW_CLASS:-}" in
  control) emit control "$count" "$control" ;;
  data)    emit data "$count" "$data" ;;
  '')      emit control $(( (count + 1) / 2 )) "$control"
           emit data $(( count / 2 )) "$data" ;;
  *)       echo "DRAW_CLASS must be control or data"; exit 1 ;;
esac
echo "table now has $(( $(grep -vc "^#" "$table") - 1 )) rows"
