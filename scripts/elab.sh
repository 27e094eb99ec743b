#!/usr/bin/env bash
# Elaborate one build in Yosys and check its netlist
#
# usage: scripts/elab.sh TOP FILELIST OUTDIR [read_slang options]
set -euo pipefail

top=$1
filelist=$2
out=$3
shift 3
mkdir -p "$out"

# Keep abc temporary files on a short path
export TMPDIR=/tmp

echo "elab $top: reading $filelist"
status=0
yosys -q -l "$out/yosys.log" -p "
  read_slang -D SYNTHESIS --top $top -f $filelist $*
  hierarchy -check -top $top
  proc
  opt_clean
  write_rtlil $out/hierarchy.il
  select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
  flatten
  opt_clean
  check -assert
" >/dev/null 2>&1 || status=$?

# Report reader errors, latches, loops and conflicting drivers from the log
grep -E '^(Warning|ERROR):|^error:|: error:|^ +cell .* source:' "$out/yosys.log" | awk '!seen[$0]++' | head -n 40 || true
if grep -q 'selection is not empty' "$out/yosys.log"; then
  echo "elab $top: latch found"
  grep -A20 'selection is not empty' "$out/yosys.log" | grep -E '/\$' | head -n 20 || true
fi

# Find signals left undriven, which the reader ties to x
undriven=$(awk '/^module /{module=$2} /^  connect \\[^ ]+( \[[0-9:]+\])? [0-9]+'"'"'[01x]*x/{print module ": " $2 " " $3}' \
  "$out/hierarchy.il" 2>/dev/null | sort -u || true)
if [[ -n $undriven ]]; then
  echo "elab $top: undriven signals"
  echo "$undriven" | head -n 40
  status=1
fi

if [[ $status -ne 0 ]]; then
  echo "FAIL elab $top (log in $out/yosys.log)"
  exit 1
fi
echo "PASS elab $top"
