#!/usr/bin/env bash
# usage: syn/pnr/run.sh BUILD [UNIT...]
# every unit of syn/pnr/units.txt when none is named; NUM_CORES sets the flow's threads of one unit
# (default 2) and PNR_JOBS the units run side by side (default 1), taken in the order given
set -euo pipefail

if [ "$#" -lt 1 ]; then
  echo "usage: $0 BUILD [UNIT...]" >&2
  exit 2
fi

here=$(cd "$(dirname "$0")" && pwd)
root=$(dirname "$(dirname "$here")")
build=$(realpath -m "$1")
shift
: "${FLOW_HOME:?FLOW_HOME must point at OpenROAD-flow-scripts}"
export TMPDIR=/tmp
export NUM_CORES=${NUM_CORES:-2}

units=("$@")
if [ "${#units[@]}" -eq 0 ]; then
  mapfile -t units < <(awk '!/^#/ && NF {print $1}' "$here/units.txt")
fi

# side by side: one child per unit, each with its own folder and summary
jobs=${PNR_JOBS:-1}
if [ "$jobs" -gt 1 ] && [ "${#units[@]}" -gt 1 ]; then
  status=0
  printf '%s\n' "${units[@]}" | PNR_JOBS=1 xargs -P "$jobs" -n 1 bash "$0" "$build" || status=1
  exit "$status"
fi

status=0
for unit in "${units[@]}"; do
  line=$(awk -v unit="$unit" '$1 == unit' "$here/units.txt")
  if [ -z "$line" ]; then
    echo "$unit: not in $here/units.txt"
    status=1
    continue
  fi
  read -r _ top build_name utilization params <<<"$line"
  filelist=$root/rtl/pnf_$build_name.f
  if [ ! -f "$filelist" ]; then
    echo "$unit: no file list $filelist"
    status=1
    continue
  fi
  work=$build/$unit
  mkdir -p "$work"

  flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$here/config.mk" PNR_UNIT="$unit" PNR_TOP="$top"
    PNR_FILELIST="$filelist" PNR_UTILIZATION="$utilization" PNR_PARAMS="${params:-}")

  start=$(date +%s)
  if ! (cd "$work" && "${flow[@]}" >flow.log 2>&1); then
    tail -n 20 "$work/flow.log"
    echo "$unit: flow failed, see $work/flow.log"
    status=1
    continue
  fi
  elapsed=$(($(date +%s) - start))

  rm -f "$work/check.txt"
  (cd "$work" && "${flow[@]}" run RUN_SCRIPT="$here/check.tcl" PNR_CHECK_FILE="$work/check.txt" \
    >check.log 2>&1) || true
  if ! grep -q "^status: pass$" "$work/check.txt" 2>/dev/null; then
    tail -n 5 "$work/check.log"
    echo "$unit: check failed, see $work/check.log"
    status=1
  fi
  {
    echo "unit: $unit"
    [ -f "$work/check.txt" ] && cat "$work/check.txt"
    echo "run_s: $elapsed"
  } >"$work/summary.txt"
  cat "$work/summary.txt"
done
exit "$status"
