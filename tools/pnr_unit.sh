#!/usr/bin/env bash
# usage: pnr_unit.sh UNIT DIR "PARAMS" "LIBS" ["TEST TOP LIST SEED"]
#   runs synthesis, layout, the equivalence check and, when a test is given, the gate-level test of one unit
# environment: SYNTH_LIST, SDC, CONFIG, FLOW_HOME, NUM_CORES, DONT_USE, CELL_MODELS, CTS_ARGS, PNR_RESUME
set -uo pipefail
set -f

unit=$1
dir=$(realpath -m "$2")
params=$3
libs=$4
gate_test=${5:-}
resume=${PNR_RESUME:-0}
status=0
mkdir -p "$dir"

# a resumed unit keeps its netlist, the time of its synthesis and every flow stage still in place
if [[ $resume == 1 && -s $dir/synth/$unit.v ]]; then
  grep '^synthesis ' "$dir/times.txt" > "$dir/times.kept" 2>/dev/null
  mv "$dir/times.kept" "$dir/times.txt"
else
  resume=0
  : > "$dir/times.txt"
fi

step() {
  local name=$1
  shift
  local start=$SECONDS
  "$@"
  local result=$?
  echo "$name $((SECONDS - start)) $result" >> "$dir/times.txt"
  return $result
}

# synthesis with the stages and the reference that the equivalence checker reads
synthesize() {
  rm -rf "$dir/synth"
  mkdir -p "$dir/synth"
  gatesyn tools/synth.tcl -top "$unit" -list "$SYNTH_LIST" -sdc "$SDC" -out "$dir/synth" \
    -threads "$NUM_CORES" $(for p in $params; do echo "-param $p"; done) \
    $(for d in $DONT_USE; do echo "-dont_use $d"; done) \
    -stages "$dir/synth/stages" -reference "$dir/synth/reference.v" \
    $(for l in $libs; do echo "-lib $l"; done) > "$dir/synth.log" 2>&1 \
    && tools/synth_check.sh "$dir/synth.log"
}

# layout under the stock flow with laypnr in place of openroad
layout() {
  [[ $resume == 1 ]] || rm -rf "$dir/flow"
  mkdir -p "$dir/flow"
  local command=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$CONFIG" DESIGN_NAME="$unit"
    SYNTH_NETLIST_FILES="$dir/synth/$unit.v" WORK_HOME="$dir/flow"
    OPENROAD_EXE="$(command -v laypnr)" NUM_CORES="$NUM_CORES" CTS_ARGS="$CTS_ARGS")
  # the flow remakes every stage after the netlist copy unless make takes the copy as old
  local results=$dir/flow/results/asap7/$unit/base
  if [[ $resume == 1 && -s $results/1_2_yosys.v && -s $results/1_2_yosys.sdc ]]; then
    command+=(-o "$results/1_2_yosys.v" -o "$results/1_2_yosys.sdc")
  fi
  echo "${command[*]} finish" > "$dir/layout.log"
  "${command[@]}" finish >> "$dir/layout.log" 2>&1
  local result=$?
  [[ $result -eq 0 ]] || tail -n 20 "$dir/layout.log"
  return $result
}

# eqcheck refuses inputs in its working folder, so they sit one folder below
equivalence() {
  local work=$dir/equiv
  rm -rf "$work"
  mkdir -p "$work/in"
  cp "$dir/synth/reference.v" "$dir/synth/reference.v.boxes" "$work/in/" || return 5
  cp -r "$dir/synth/stages" "$work/in/stages" || return 5
  cp "$dir/flow/results/asap7/$unit/base/6_final.v" "$work/in/routed.v" || return 5
  {
    echo "input_paths:"
    echo "  - ['in/reference.v', 'in/reference.v.boxes']"
    echo "  - ['in/routed.v', 'in/reference.v.boxes']"
    echo "verilog_design1_top: '$unit'"
    echo "verilog_design2_top: '$unit'"
    echo "liberty_files: [$(for l in $libs; do printf "'%s', " "$l"; done | sed 's/, $//')]"
    echo "mode: replace"
    echo "golden_x: free"
    echo "coarse_cells: true"
    echo "clock: ['clk']"
    echo "hints: ['in/stages']"
    echo "threads: $NUM_CORES"
    echo "budget_wall_s: 3600"
    echo "report_json: report.json"
    echo "log_file: eqcheck.log"
  } > "$work/job.yaml"
  (cd "$work" && eqcheck --config job.yaml > verdict.txt 2>&1)
  local result=$?
  grep -o 'Verdict: .*' "$work/verdict.txt" | cut -c1-200
  return $result
}

if [[ $resume == 1 ]]; then
  grep -q '^synthesis .* 0$' "$dir/times.txt" || status=1
else
  step synthesis synthesize || status=1
fi
if [[ $status -eq 0 ]]; then
  step layout layout || status=1
fi
if [[ $status -eq 0 ]]; then
  step equivalence equivalence || status=1
fi
if [[ -n $gate_test ]]; then
  if [[ -s $dir/flow/results/asap7/$unit/base/6_final.v ]]; then
    step gate tools/pnr_gate.sh "$unit" "$dir" $gate_test || status=1
  else
    echo "gate 0 1" >> "$dir/times.txt"
  fi
fi
tools/pnr_check.sh "$unit" "$dir" || status=1
exit $status
