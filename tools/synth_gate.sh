#!/usr/bin/env bash
# usage: synth_gate.sh NETLIST TEST SEED DIR -- runs a top-level test on the synthesized netlist from unknown values
# environment: CELL_MODELS
set -uo pipefail

netlist=$1
test=$2
seed=$3
work=$4
rm -rf "$work"
mkdir -p "$work"

[[ -s $netlist ]] || { echo "gate: no netlist at $netlist"; exit 1; }

# the wrapper in dv/gate takes the top's name, so the netlist's top is renamed
sed -E 's/^module kntb_top([ (]|$)/module kntb_top_netlist\1/' "$netlist" > "$work/kntb_top_netlist.v" || exit 1
grep -q '^module kntb_top_netlist' "$work/kntb_top_netlist.v" || { echo "gate: no module kntb_top in $netlist"; exit 1; }

# four-state from the start, with no random start values
/usr/bin/time -v poppy sim -f dv/gate/gate.f "$work/kntb_top_netlist.v" $CELL_MODELS -nospecify --top kntb_tb \
  --seed "$seed" --timescale 1ns/1ps "+TEST=$test" > "$work/$test.log" 2> "$work/$test.time"
result=$?

status=0
[[ $result -eq 0 ]] || { echo "gate: the simulator exited $result"; status=1; }
grep -q 'TEST PASSED' "$work/$test.log" || { echo "gate: no TEST PASSED"; status=1; }
grep -Eq 'TEST FAILED|Error|ERROR|Assertion' "$work/$test.log" && { echo "gate: failures in $work/$test.log"; status=1; }
checked=$(grep -o 'known outputs checked on [0-9]* cycles' "$work/$test.log" | awk '{ print $5 }')
[[ -n $checked && $checked -gt 0 ]] || { echo "gate: no output was checked after reset"; status=1; }
peak=$(awk -F': ' '/Maximum resident set size/ { printf "%.1f GB", $2 / 1048576 }' "$work/$test.time")
wall=$(awk -F': ' '/Elapsed \(wall clock\)/ { print $2 }' "$work/$test.time")
echo "gate: $test on the synthesized netlist from unknown values, ${checked:-no} cycles checked, peak ${peak:-unknown}, wall ${wall:-unknown}, $([[ $status -eq 0 ]] && echo passed || echo FAILED)"
exit $status
