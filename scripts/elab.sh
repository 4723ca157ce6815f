#!/usr/bin/env bash
# elaborate every unit of a build in yosys, then the top with the units as black boxes;
# fails on latches, logic loops, conflicting drivers and undriven nets
set -euo pipefail

filelist=$1
top=$2
build=$3
units=${4:-syn/elab_units.txt}
jobs=${ELAB_JOBS:-$(nproc)}
mkdir -p "$build"

elab_one() {
  local module=$1
  shift
  local log=$build/elab_$module.log
  local dump=$build/elab_$module.il
  if ! TMPDIR=/tmp yosys -c syn/elab.tcl -- "$filelist" "$module" "$dump" "$@" > "$log" 2>&1; then
    tail -n 30 "$log"
    echo "elab: $module failed, see $log"
    return 1
  fi
  # slang drives an undriven variable with x, which shows as a module-level connection to an x
  # constant; x inputs inside cells are the don't-care arms of nested conditionals
  if grep -nE "^  connect .*[0-9]+'x+" "$dump" > "$build/elab_${module}_undriven.txt"; then
    head -n 20 "$build/elab_${module}_undriven.txt"
    echo "elab: $module has undriven nets"
    return 1
  fi
  echo "elab: $module clean"
}
export -f elab_one
export filelist build

# one unit a line, with its parameters as the top sets them (NAME=VALUE) where they differ from
# the defaults
mapfile -t lines < <(grep -vE '^\s*(#|$)' "$units")
mapfile -t modules < <(printf '%s\n' "${lines[@]}" | awk '{print $1}')
status=0
printf '%s\n' "${lines[@]}" | xargs -P "$jobs" -I{} bash -c 'elab_one {}' || status=1
elab_one "$top" "${modules[@]}" || status=1
[ "$status" -eq 0 ] && echo "elab: $top and its units clean"
exit "$status"
