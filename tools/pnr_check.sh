#!/usr/bin/env bash
# usage: pnr_check.sh UNIT DIR -- reads the reports of one unit's run, writes DIR/row.txt, fails on any gap
set -uo pipefail

unit=$1
dir=$2
status=0
fail() {
  echo "pnr $unit: $*"
  status=1
}
# a figure that no report gives is written as none and fails the unit
need() {
  local -n figure_ref=$1
  [[ -n $figure_ref ]] || { fail "no $2"; figure_ref=none; }
}

results=$dir/flow/results/asap7/$unit/base
reports=$dir/flow/reports/asap7/$unit/base
logs=$dir/flow/logs/asap7/$unit/base
summary=$reports/unit_summary.rpt

# every step ran and ended well
for name in synthesis layout equivalence; do
  line=$(awk -v name=$name '$1 == name' "$dir/times.txt" 2>/dev/null)
  if [[ -z $line ]]; then
    fail "step $name did not run"
  elif [[ $(awk '{ print $3 }' <<<"$line") != 0 ]]; then
    fail "step $name failed"
  fi
done
gate=$(awk '$1 == "gate" { print ($3 == 0 ? "pass" : "FAIL") }' "$dir/times.txt" 2>/dev/null)
gate=${gate:--}
[[ $gate != FAIL ]] || fail "the gate-level test failed"
wall=$(awk '{ total += $2 } END { print total + 0 }' "$dir/times.txt" 2>/dev/null)

# synthesis
cells=$(grep -o 'synth: cells [0-9]*' "$dir/synth.log" 2>/dev/null | awk '{ print $3 }')
[[ -n $cells ]] || cells=$(awk '/^#### section cells/ { inside = 1; next } /^#### section/ { inside = 0 }
  inside && $3 == "cells" { print $1; exit }' "$dir/synth.log" 2>/dev/null)
need cells "cell count"

# layout area and utilization from the last report
area=$(grep -o 'Design area [0-9.]* um^2 [0-9.]*% utilization' "$logs/6_report.log" 2>/dev/null | tail -n 1 |
  awk '{ print $3 " " $5 }')
need area "layout area"

# slack at each corner, never negative
declare -A slack
for corner in WC BC; do
  for check in setup hold; do
    value=$(awk -v c=$corner -v k=$check '$1 == "slack" && $2 == c && $3 == k { print $5 }' "$summary" 2>/dev/null)
    need value "$check slack at $corner"
    slack[$corner.$check]=$value
    if [[ $value != none ]] && awk -v v="$value" 'BEGIN { exit !(v < 0) }'; then
      fail "$check slack at $corner is $value ps"
    fi
  done
done
grep -qx end "$summary" 2>/dev/null || fail "the layout summary is incomplete"

# routing
unrouted=$(awk '$1 == "nets" { print $4 }' "$summary" 2>/dev/null)
need unrouted "unrouted net count"
[[ $unrouted == none || $unrouted == 0 ]] || fail "$unrouted nets are not routed"
drc=$(grep -o 'DRT-0199\]  *Number of violations = [0-9]*' "$logs/5_2_route.log" 2>/dev/null | tail -n 1 |
  awk '{ print $NF }')
need drc "router DRC count"
[[ $drc == none || $drc == 0 ]] || fail "$drc router DRC violations"
[[ ! -s $reports/5_route_drc.rpt ]] || fail "the router's DRC report is not empty"
[[ -s $results/6_final.gds ]] || fail "no GDS"

# equivalence of the routed netlist
verdict=$(grep -o 'Verdict: [A-Z-]*' "$dir/equiv/verdict.txt" 2>/dev/null | awk '{ print $2 }')
need verdict "equivalence verdict"
[[ $verdict == EQUIVALENT ]] || fail "equivalence is $verdict"

outcome=$([[ $status -eq 0 ]] && echo pass || echo FAIL)
printf '%-14s %8s %10s %8s %7s %8s %7s %8s %9s %4s %-12s %4s %6s %s\n' "$unit" "$cells" "${area% *}" "${area##* }" \
  "${slack[WC.setup]}" "${slack[WC.hold]}" "${slack[BC.setup]}" "${slack[BC.hold]}" "$unrouted" "$drc" "$verdict" \
  "$gate" "${wall}s" "$outcome" > "$dir/row.txt"
cat "$dir/row.txt"
exit $status
