#!/usr/bin/env bash
# usage: syn/syn_unit.sh TOP FILE...
# a FILE ending in .f is a file list with paths from the repository root
# SYN_DIR sets the build folder (default build/syn_unit/TOP), CLOCK_PS the clock period (default 3125),
# SYN_PARAMS top parameter overrides (NAME=VALUE ...), SYN_BLACKBOX modules left as black boxes,
# SYN_NETLISTS netlists of those modules from earlier runs, timed together with this one,
# SYN_TIMING=0 stops after the netlist
set -euo pipefail

if [ "$#" -lt 2 ]; then
  echo "usage: $0 TOP FILE..." >&2
  exit 2
fi

top=$1
shift
here=$(cd "$(dirname "$0")" && pwd)
root=$(dirname "$here")
build=$(realpath -m "${SYN_DIR:-build/syn_unit/$top}")
period=${CLOCK_PS:-3125}
lib_dir=${FLOW_HOME:?FLOW_HOME must point at OpenROAD-flow-scripts}/platforms/asap7/lib/NLDM
export TMPDIR=/tmp
rm -rf "$build/lib"
mkdir -p "$build/lib"

# slow corner, RVT
for name in AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 SIMPLE_RVT_SS_nldm_211120; do
  gunzip -c "$lib_dir/asap7sc7p5t_$name.lib.gz" >"$build/lib/$name.lib"
done
cp "$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib" "$build/lib/SEQ_RVT_SS_nldm_220123.lib"

sources=()
for file in "$@"; do
  case $file in
    *.f) sources+=(-f "$(realpath "$file")") ;;
    *) sources+=("$(realpath "$file")") ;;
  esac
done
for param in ${SYN_PARAMS:-}; do
  sources+=(-G "$param")
done
for module in ${SYN_BLACKBOX:-}; do
  sources+=(--blackboxed-module "$module")
done

# the constraints make abc buffer high fanout nets and size cells
cat >"$build/abc.constr" <<CONSTR
set_driving_cell BUFx2_ASAP7_75t_R
set_load 4.0
CONSTR

start=$(date +%s)
cd "$root"
if ! yosys -q -l "$build/yosys.log" -c "$here/synth.tcl" -- "$top" "$build" "$period" "${sources[@]}" >/dev/null; then
  grep -E "ERROR|error:" "$build/yosys.log" | head -n 10
  echo "$top: synthesis failed, see $build/yosys.log"
  exit 1
fi

{
  echo "top: $top"
  echo "cells: $(awk '/ cells$/ {count = $1} END {print count}' "$build/stat.txt")"
  echo "area_um2: $(sed -n 's/^ *Chip area for .*: *\([0-9.]*\)$/\1/p' "$build/stat.txt" | tail -n 1)"
  echo "flops: $(awk '/ DFF[A-Z0-9]*x[0-9]+_ASAP7/ {count += $1} END {print count + 0}' "$build/stat.txt")"
  echo "blackboxes: $(cut -d' ' -f1 "$build/blackboxes.txt" | sort | uniq -c | awk '{printf "%s%s (%s)", sep, $2, $1; sep=", "}')"
  echo "synth_s: $(($(date +%s) - start))"
} >"$build/summary.txt"

if [ "${SYN_TIMING:-1}" = 0 ]; then
  cat "$build/summary.txt"
  exit 0
fi

# timing before placement, data pins only, ideal clock and no wire load
SYN_TOP=$top SYN_BUILD=$build sta -no_init -exit "$here/sta.tcl" >"$build/sta.log" 2>&1 || {
  tail -n 20 "$build/sta.log"
  echo "$top: timing failed, see $build/sta.log"
  exit 1
}
cat "$build/summary.txt"
