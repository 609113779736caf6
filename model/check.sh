#!/usr/bin/env bash
set -u

here=$(cd "$(dirname "$0")" && pwd)
build=${MODEL_BUILD:-$here/../build/model}
set_name=${1:-adopted}
passed=0
failed=0

mkdir -p "$build" || exit 1
for tool in rumur cc; do
  if ! command -v "$tool" > /dev/null; then
    echo "error: $tool not found" >&2
    exit 1
  fi
done

# run name model threads expect [constant=value ...]
# expect is "pass" or the error messages that must all appear, joined by '|'.
run() {
  local name=$1 model=$2 threads=$3 expect=$4
  shift 4
  local source=$build/$name.m
  local edits=(-e "")
  local setting
  for setting in "$@"; do
    edits+=(-e "s/^\\(  ${setting%%=*}: \\).*;/\\1${setting#*=};/")
  done
  sed "${edits[@]}" "$here/$model" > "$source"
  for setting in "$@"; do
    if ! grep -q "^  ${setting%%=*}: ${setting#*=};" "$source"; then
      echo "FAIL $name: constant ${setting%%=*} not found" >&2
      failed=$((failed + 1))
      return
    fi
  done

  # several expected messages need more than the first error
  local max_errors=1
  [[ $expect == *"|"* ]] && max_errors=400
  if ! rumur --quiet --deadlock-detection off --pack-state off --threads "$threads" \
      --max-errors "$max_errors" "$source" -o "$build/$name.c" ||
     ! cc -O2 -mcx16 -pthread -o "$build/$name" "$build/$name.c"; then
    echo "FAIL $name: does not build"
    failed=$((failed + 1))
    return
  fi

  local start=$SECONDS status
  "$build/$name" > "$build/$name.log" 2>&1
  status=$?
  local seconds=$((SECONDS - start))
  local states
  states=$(sed -n 's/^[[:space:]]*\([0-9]*\) states, .*/\1/p' "$build/$name.log" | tail -1)

  local ok=0
  if [ "$expect" = pass ]; then
    [ $status -eq 0 ] && [ "${states:-0}" -gt 0 ] && grep -q "No error found" "$build/$name.log" && ok=1
  else
    ok=1
    [ $status -ne 0 ] && grep -q "error(s) found" "$build/$name.log" || ok=0
    local message
    IFS='|' read -r -a messages <<< "$expect"
    for message in "${messages[@]}"; do
      grep -qF "$message" "$build/$name.log" || ok=0
    done
  fi

  if [ $ok -eq 1 ]; then
    echo "PASS $name: ${states:-?} states, ${seconds} s"
    passed=$((passed + 1))
  else
    echo "FAIL $name: expected $expect, see $build/$name.log"
    failed=$((failed + 1))
  fi
}

# A purge empties queues, so the drain property is checked once without purges and once
# with the purge of s alone, and the run with both purges checks safety only.
adopted() {
  run ordering_ids ordering.m 0 pass NUM_SUBS=1 PURGE_S=false PURGE_D=false
  run ordering_ids_purge_s ordering.m 0 pass NUM_SUBS=1 PURGE_D=false
  run ordering_ids_two_purges ordering.m 0 pass NUM_SUBS=1 CHECK_DRAIN=false
  run ordering_split ordering.m 0 pass NUM_IDS=1 MAX_PIECES=2 PURGE_S=false PURGE_D=false
  run ordering_split_purge_s ordering.m 0 pass NUM_IDS=1 MAX_PIECES=2 PURGE_D=false
  run ordering_split_two_purges ordering.m 0 pass NUM_IDS=1 MAX_PIECES=2 CHECK_DRAIN=false
  run egress_pipeline egress_pipeline.m 0 pass PURGE_S=false PURGE_D=false
  run egress_purge_s egress_pipeline.m 0 pass PURGE_D=false
  run egress_two_purges egress_pipeline.m 0 pass CHECK_DRAIN=false
}

variants() {
  # ordering model
  run plan_sub_error ordering.m 1 "completion delivered after the read was answered" \
    NUM_IDS=1 MAX_PIECES=2 PLAN_SUB_ERROR=true
  run plan_purge ordering.m 1 \
    "success completion behind a purged posted write|msi-x write behind a purged posted write|register completion behind a purged posted write" \
    NUM_SUBS=1 PLAN_PURGE=true
  run shared_internal_queue ordering.m 0 'liveness property "queues drain and reads are answered" violated' \
    NUM_IDS=1 MAX_PIECES=2 SHARED_INTERNAL_QUEUE=true PURGE_D=false
  run narrow_counter ordering.m 1 "read passed a posted write" NUM_SUBS=1 SEQ_MOD=2
  run plan_answer_purged ordering.m 1 'invariant "nothing is queued toward a contained host" failed' \
    NUM_IDS=1 PLAN_ANSWER_PURGED=true

  # egress pipeline
  run late_enqueued_count egress_pipeline.m 1 "read passed a posted write" ENQUEUED_DELAY=4
  run slowest_enqueued_count egress_pipeline.m 0 pass ENQUEUED_DELAY=3 CHECK_DRAIN=false
  run retire_at_grant egress_pipeline.m 0 pass RETIRE_AT_GRANT=true
  run retire_at_grant_bypass egress_pipeline.m 1 "read passed a posted write" \
    RETIRE_AT_GRANT=true DATALESS_BYPASS=true
  run dataless_bypass egress_pipeline.m 1 "completions out of order" DATALESS_BYPASS=true
  run purge_sets_retired egress_pipeline.m 1 'invariant "retired never passes enqueued" failed' \
    PURGE_SETS_RETIRED=true
  run purge_counts_shared_twice egress_pipeline.m 1 'invariant "retired never passes enqueued" failed' \
    PURGE_COUNTS_SHARED_TWICE=true
}

case $set_name in
  adopted) adopted ;;
  variants) variants ;;
  all) adopted; variants ;;
  *) echo "usage: $0 [adopted|variants|all]" >&2; exit 2 ;;
esac

echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
