#!/usr/bin/env bash
# usage: elab_check.sh LOG COMMAND...
set -uo pipefail

log=$1
shift
mkdir -p "$(dirname "$log")"

"$@" >"$log" 2>&1
status=$?

# lines that carry no finding; anything else fails the check
findings=$(grep -vE '^generated-by: gatesyn |^Note: \[BASE-008\] inputs generated-by: unknown$' "$log")

if [[ $status -ne 0 || -n $findings ]]; then
  cat "$log"
  echo "elab: FAILED (exit $status, findings above, log $log)"
  exit 1
fi
echo "elab: clean ($log)"
