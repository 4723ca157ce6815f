#!/usr/bin/env bash
# usage: syn/syn_top.sh BUILD [FILELIST]
# SYN_JOBS sets how many units are synthesized at once (default 4)
set -euo pipefail

if [ "$#" -lt 1 ]; then
  echo "usage: $0 BUILD [FILELIST]" >&2
  exit 2
fi

here=$(cd "$(dirname "$0")" && pwd)
build=$(realpath -m "$1")
filelist=$(realpath "${2:-$here/../rtl/pnf_ring.f}")
jobs=${SYN_JOBS:-4}
top=pnf_ring_top
units="pnf_bch_dec pnf_bch_enc_pool pnf_sched pnf_dmover pnf_chan pnf_cfg pnf_fe pnf_cmpl pnf_rrm pnf_axi_master pnf_ring_if"
mkdir -p "$build"

# Every unit is synthesized once and the top with the units as black boxes, because the flat
# design is too large for one Yosys run. The channel and the decoder are synthesized once and
# their netlists serve every instance.
printf '%s\n' $units | xargs -P "$jobs" -I UNIT sh -c \
  'SYN_DIR="$1/$4" "$2/syn_unit.sh" "$4" "$3" >"$1/$4.log" 2>&1 || { tail -n 5 "$1/$4.log"; exit 1; }' \
  sh "$build" "$here" "$filelist" UNIT

netlists=""
for unit in $units; do
  netlists+=" $build/$unit/$unit.v"
done
SYN_BLACKBOX="$units" SYN_NETLISTS="$netlists" SYN_DIR="$build/$top" "$here/syn_unit.sh" "$top" "$filelist" \
  >"$build/$top.log" 2>&1 || {
  tail -n 5 "$build/$top.log"
  exit 1
}

# cells and area of every unit times its instance count in the top
{
  for unit in $units; do
    count=$(awk -v unit="$unit" '$NF == unit {print $1}' "$build/$top/stat.txt")
    cells=$(sed -n 's/^cells: //p' "$build/$unit/summary.txt")
    area=$(sed -n 's/^area_um2: //p' "$build/$unit/summary.txt")
    echo "$unit ${count:-0} $cells $area"
  done
  echo "glue 1 $(sed -n 's/^cells: //p' "$build/$top/summary.txt") $(sed -n 's/^area_um2: //p' "$build/$top/summary.txt")"
} | awk '{printf "%-18s %2d x %8d cells %10.1f um2\n", $1, $2, $3, $4; cells += $2 * $3; area += $2 * $4}
     END {printf "total: %d cells, %.1f um2\n", cells, area}' | tee "$build/total.txt"
grep -E "^(wns|tns|hold|reg2reg|in2reg|reg2out|in2out)" "$build/$top/summary.txt"
