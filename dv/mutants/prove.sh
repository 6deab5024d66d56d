#!/usr/bin/env bash
# =============================================================================
# prove.sh : proves a surviving mutant equivalent with eqy
# =============================================================================
# usage: dv/mutants/prove.sh ID...
# The mutated module is compared with the original, module against module,
# with the packages it imports. Only a passing proof counts as equivalent.
set -uo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
status=0

for id in "$@"; do
  row=$(grep -P "^$id\t" "$table") || { echo "$id not in the table"; status=1; continue; }
  IFS=$'\t' read -r _ file line _ old new _ <<< "$row"
  module=$(basename "$file" .sv)
  work=build/mutants/prove/$id
  rm -rf "$work"; mkdir -p "$work"
  cp "$file" "$work/gold.sv"
  python3 dv/mutants/apply.py "$work/gold.sv" "$work/gate.sv" "$line" "$old" "$new" \
    || { echo "$id line gone"; status=1; continue; }
  # packages, interfaces, common blocks, cell declarations and the unit's other modules
  packages="$root/rtl/common/brg_pkg.sv $root/rtl/common/brg_reg_pkg.sv"
  packages+=" $(ls "$root/$(dirname "$file")"/*_pkg.sv 2>/dev/null | tr '\n' ' ')"
  packages+=" $(ls "$root"/rtl/if/*.sv | tr '\n' ' ')"
  packages+=" $root/rtl/common/brg_sync.sv $root/rtl/common/brg_clock_gate.sv"
  packages+=" $root/rtl/common/brg_fifo.sv $root/rtl/common/brg_ram_sp.sv $root/syn/brg_cells.sv"
  for other in "$root/$(dirname "$file")"/*.sv; do
    case "$other" in *_checker.sv|*_pkg.sv|*/"$module".sv) continue ;; esac
    packages+=" $other"
  done
  cat > "$work/$id.eqy" <<EQY
[gold]
read_slang $packages gold.sv --top $module
prep -top $module

[gate]
read_slang $packages gate.sv --top $module
prep -top $module

[strategy sby]
use sby
depth 8
engine smtbmc bitwuzla
EQY
  if (cd "$work" && timeout 600 eqy -f "$id.eqy" > eqy.log 2>&1) \
     && grep -q "Successfully proved designs equivalent" "$work/eqy.log"; then
    echo "$id equivalent ($module)"
  else
    echo "$id not proved (log $work/eqy.log)"
    status=1
  fi
done
exit $status
