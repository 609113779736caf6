#!/usr/bin/env bash
# usage: synth_check.sh LOG
set -uo pipefail

log=$1
status=0

fail() {
  echo "synth: $*"
  status=1
}

section() {
  awk -v name="$1" '
    /^#### section / { inside = ($3 == name); next }
    inside' "$log"
}

[[ -s $log ]] || { echo "synth: no log at $log"; exit 1; }
grep -q '^#### section end$' "$log" || fail "the run stopped before its last report"

# every report must be there and hold its figure
declare -A expected=(
  [cells]='^ +[0-9]+ +[0-9.]+ cells$'
  [memories]=''
  [results]='^worst slack '
  [worst]='^worst slack '
  [estimate]='.'
  [paths]='^Endpoint '
  [endpoints]='^Endpoint '
  [registers]='^Endpoint '
)
for name in "${!expected[@]}"; do
  grep -q "^#### section $name\$" "$log" || { fail "report '$name' is missing"; continue; }
  pattern=${expected[$name]}
  text=$(section "$name")
  if [[ -n $pattern ]] && ! grep -Eq "$pattern" <<<"$text"; then
    fail "report '$name' is empty"
  fi
done

# latches, from the reader's warnings and from the mapped cells
latch_warnings=$(grep -E '\[SV-22[67]\]' "$log")
[[ -z $latch_warnings ]] || fail "latches inferred:"$'\n'"$latch_warnings"
latch_cells=$(section cells | grep -E '^ +[0-9]+ +[0-9.]+ +(DHL|DLL)')
[[ -z $latch_cells ]] || fail "latch cells in the netlist:"$'\n'"$latch_cells"

cells=$(section cells | awk '$3 == "cells" { print $1; exit }')
area=$(section cells | awk '$3 == "cells" { print $2; exit }')
macros=$(section cells | awk '$3 ~ /^fake(ram|regfile)/ { count += $1 } END { print count + 0 }')
slack=$(section worst | awk '$1 == "worst" { print $3; exit }')
register_slack=$(section registers | awk '$1 == "Endpoint" { print $NF; exit }')
estimate=$(grep -o '\[FLOW-04[02]\].*' "$log" | head -n 1)

echo "synth: cells ${cells:-none}, macros $macros, area ${area:-none} um2, worst setup slack ${slack:-none} ps"
echo "synth: worst setup slack at register inputs ${register_slack:-none} ps"
[[ -n $estimate ]] && echo "synth: layout estimate $estimate"
if [[ $status -ne 0 ]]; then
  echo "synth: FAILED (log $log)"
fi
exit $status
