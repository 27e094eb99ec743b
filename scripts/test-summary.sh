#!/usr/bin/env bash
# Summarize test results against the known-issues list
#
# usage: scripts/test-summary.sh BUILD_DIR KNOWN_ISSUES NAME...
set -uo pipefail

dir=$1
known_file=$2
shift 2

declare -A known=()
if [[ -f $known_file ]]; then
  while read -r name reason; do
    [[ -z $name || $name == \#* ]] && continue
    known[$name]=$reason
  done <"$known_file"
fi

passed=0
failed=0
known_failed=0
echo "Test results"
for name in "$@"; do
  if [[ -f $dir/$name/result ]]; then
    verdict=$(head -n 1 "$dir/$name/result")
  elif [[ -f $dir/$name/build.log ]]; then
    verdict="FAIL did not build (log in $dir/$name/build.log)"
  else
    verdict="FAIL did not build or run"
  fi

  # Count a listed failure as known, and point out a listed test that passes
  if [[ $verdict == PASS ]]; then
    passed=$((passed + 1))
    if [[ -v known[$name] ]]; then
      echo "  PASS  $name (listed in $known_file, remove it from the list)"
    else
      echo "  PASS  $name"
    fi
  elif [[ -v known[$name] ]]; then
    known_failed=$((known_failed + 1))
    echo "  KNOWN $name: ${known[$name]}"
  else
    failed=$((failed + 1))
    echo "  FAIL  $name: ${verdict#FAIL }"
  fi
done

if [[ $# -eq 0 ]]; then
  echo "  FAIL  no tests found"
  failed=1
fi
echo "$known_failed failed as known issues"
echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
