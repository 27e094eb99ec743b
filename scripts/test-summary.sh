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

# CPU seconds in a time file of user, system and wall seconds
cpu_seconds() {
  awk '{ printf "%.1f", $2 + $4 }' "$1"
}

passed=0
failed=0
known_failed=0
run_total=0
echo "Test results"
for name in "$@"; do
  cost=""
  if [[ -f $dir/$name/run.time ]]; then
    run=$(cpu_seconds "$dir/$name/run.time")
    run_total=$(awk -v a="$run_total" -v b="$run" 'BEGIN { print a + b }')
    cost="run $run s"
  fi
  if [[ -f $dir/$name/build.time ]]; then
    cost="${cost:+$cost, }build $(cpu_seconds "$dir/$name/build.time") s"
  fi
  cost=${cost:+ ($cost CPU)}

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
      echo "  PASS  $name$cost (listed in $known_file, remove it from the list)"
    else
      echo "  PASS  $name$cost"
    fi
  elif [[ -v known[$name] ]]; then
    known_failed=$((known_failed + 1))
    echo "  KNOWN $name$cost: ${known[$name]}"
  else
    failed=$((failed + 1))
    echo "  FAIL  $name$cost: ${verdict#FAIL }"
  fi
done

# Add up the runs above and every build in the build folder but the mutants
build_total=$(find "$(dirname "$dir")" -path '*/mutants' -prune -o -name build.time -print0 |
  xargs -0 -r cat | awk '{ total += $2 + $4 } END { printf "%.0f", total }')
printf 'CPU seconds: %.0f in the runs above, %s in the builds under %s\n' "$run_total" "${build_total:-0}" \
  "$(dirname "$dir")"

if [[ $# -eq 0 ]]; then
  echo "  FAIL  no tests found"
  failed=1
fi
echo "$known_failed failed as known issues"
echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
