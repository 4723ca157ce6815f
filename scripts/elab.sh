#!/usr/bin/env bash
# elaborate one build with yosys and fail on latches, loops, conflicting or missing drivers
set -euo pipefail

filelist=$1
top=$2
build=$3
mkdir -p "$build"
log=$build/elab_$top.log
dump=$build/elab_$top.il

if ! TMPDIR=/tmp yosys -c syn/elab.tcl -- "$filelist" "$top" "$dump" > "$log" 2>&1; then
  tail -n 30 "$log"
  echo "elab: $top failed, see $log"
  exit 1
fi

# slang drives an undriven variable with x, which shows as a module-level connection to an x
# constant; x inputs inside cells are the don't-care arms of nested conditionals
if grep -nE "^  connect .*[0-9]+'x+" "$dump" > "$build/elab_${top}_undriven.txt"; then
  head -n 20 "$build/elab_${top}_undriven.txt"
  echo "elab: $top has undriven nets"
  exit 1
fi

grep -E "Found and reported" "$log" | tail -n 1
echo "elab: $top clean"
