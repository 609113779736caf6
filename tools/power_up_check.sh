#!/usr/bin/env bash
# usage: power_up_check.sh LOG WAIVERS
# Fails on every SV-295 place of the log that the waiver file does not name.
# A waiver line is "<file>:<line> <register> <reason>", with # for comments.
set -uo pipefail

log=$1
waivers=$2

[[ -s $log ]] || { echo "power-up: no log at $log"; exit 1; }
[[ -f $waivers ]] || { echo "power-up: no waiver file at $waivers"; exit 1; }

status=0
while IFS= read -r line; do
  place=$(sed -nE 's/.*\[SV-295\] ([^: ]+:[0-9]+):.*/\1/p' <<<"$line")
  register=$(sed -nE 's/.* by way of ([^ ]+) \(.*/\1/p' <<<"$line")
  register=${register%%[*}
  if ! grep -Eq "^${place//./\\.} +${register:-none} +[^ ]" "$waivers"; then
    echo "power-up: unwaived: $line"
    status=1
  fi
  # the tool names only the first place of a message, so the rest cannot be matched
  if grep -q 'more places)' <<<"$line"; then
    echo "power-up: further places are counted but not named, fix the first and run again"
    status=1
  fi
done < <(grep '\[SV-295\]' "$log")

# every waiver carries its reason
while read -r place register reason; do
  [[ -z $place || $place == \#* ]] && continue
  if [[ -z $reason ]]; then
    echo "power-up: waiver without a reason: $place $register"
    status=1
  fi
done <"$waivers"

if [[ $status -ne 0 ]]; then
  echo "power-up: FAILED (log $log)"
else
  echo "power-up: no unwaived power-up value reaches a decision ($log)"
fi
exit $status
