#!/usr/bin/env bash
# usage: pnr_gate.sh UNIT DIR TEST TOP LIST SEED -- runs a unit testbench on the routed netlist from unknown values
# environment: CELL_MODELS
set -uo pipefail

unit=$1
dir=$2
test=$3
top=$4
list=$5
seed=$6
work=$dir/gate
rm -rf "$work"
mkdir -p "$work"

# the netlist has no parameters, so a wrapper of the unit's name instantiates it under a new name
sed -E "s/^module $unit([ (])/module ${unit}_netlist\\1/" "$dir/flow/results/asap7/$unit/base/6_final.v" \
  > "$work/${unit}_netlist.v" || exit 1
grep -q "^module ${unit}_netlist" "$work/${unit}_netlist.v" || { echo "gate: no module $unit in the netlist"; exit 1; }

# four-state from the start, with no random start values
poppy sim -f "$list" "$work/${unit}_netlist.v" $CELL_MODELS -nospecify --top "$top" --seed "$seed" \
  --timescale 1ns/1ps "+TEST=$test" > "$work/$test.log" 2>&1
result=$?

status=0
[[ $result -eq 0 ]] || { echo "gate: the simulator exited $result"; status=1; }
grep -q 'TEST PASSED' "$work/$test.log" || { echo "gate: no TEST PASSED"; status=1; }
grep -Eq 'TEST FAILED|Error|ERROR|Assertion' "$work/$test.log" && { echo "gate: failures in $work/$test.log"; status=1; }
checked=$(grep -o 'known outputs checked on [0-9]* cycles' "$work/$test.log" | awk '{ print $5 }')
[[ -n $checked && $checked -gt 0 ]] || { echo "gate: no output was checked after reset"; status=1; }
echo "gate: $test on the routed netlist of $unit from unknown values, ${checked:-no} cycles checked, $([[ $status -eq 0 ]] && echo passed || echo FAILED)"
exit $status
