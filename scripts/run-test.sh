#!/usr/bin/env bash
# Run one test and record its result
#
# usage: scripts/run-test.sh NAME DIR TIMEOUT COMMAND...
# A test passes when COMMAND exits with status 0 and prints a line that
# begins with PASS. DIR/result receives PASS, or FAIL and a reason,
# DIR/run.time the user, system and wall seconds of the run and DIR/command
# the command, one word a line.
set -uo pipefail

name=$1
dir=$2
limit=$3
shift 3
mkdir -p "$dir"
rm -f "$dir/result" "$dir/coverage.dat" "$dir/run.time"
printf '%s\n' "$@" >"$dir/command"

TIMEFORMAT='user %3U system %3S wall %3R'
{ time timeout --kill-after=10 "$limit" "$@" >"$dir/run.log" 2>&1; } 2>"$dir/run.time"
status=$?

# Judge the run, counting error lines that carry a simulation time
error_line='^(\[ *[0-9]+\] )?(%Error|FAIL)'
if [[ $status -eq 124 || $status -eq 137 ]]; then
  verdict="FAIL timeout after ${limit} s"
elif [[ $status -ne 0 ]]; then
  verdict="FAIL exit status $status"
elif grep -qE "$error_line" "$dir/run.log"; then
  verdict="FAIL error line in log"
elif ! grep -qE '^PASS' "$dir/run.log"; then
  verdict="FAIL no PASS line"
else
  verdict=PASS
fi

echo "$verdict" >"$dir/result"
cpu=$(awk '{ printf "%.1f", $2 + $4 }' "$dir/run.time")
if [[ $verdict == PASS ]]; then
  echo "PASS $name ($cpu s CPU)"
else
  echo "${verdict%% *} $name: ${verdict#FAIL } after $cpu s CPU (log in $dir/run.log)"
  grep -E "$error_line" "$dir/run.log" | head -n 5 | sed 's/^/  /'
fi
exit 0
