#!/bin/sh
# usage: run.sh <build folder>
set -e
build=${1:?build folder}
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
mkdir -p "$build"
verilator --binary --timing --assert ${PNF_COVERAGE:-} -Wno-fatal -Wno-lint -Wno-style --build-jobs 2 \
  --top-module tb_pnf_stream_if -Mdir "$build/obj" -o tb \
  "$root/rtl/common/pnf_pkg.sv" \
  "$root/rtl/dmover/pnf_dmover_pkg.sv" \
  "$root/rtl/dmover/pnf_dmover_fifo.sv" \
  "$root/rtl/fe/pnf_stream_wdata.sv" \
  "$root/rtl/fe/pnf_stream_rdata.sv" \
  "$root/rtl/fe/pnf_stream_if.sv" \
  "$root/rtl/fe/pnf_stream_if_chk.sv" \
  "$here/tb_pnf_stream_if.sv" > "$build/build.log" 2>&1 || { cat "$build/build.log"; echo "build failed"; exit 2; }
. "$root/dv/unit/count_log.sh"
passed=0
failed=0
for seed in ${SEEDS:-1 2 3 4}; do
  "$build/obj/tb" "+seed=$seed" +verilator+coverage+file+"$build/seed_$seed.dat" > "$build/seed_$seed.log" 2>&1 || true
  grep -E "^(PASS|FAIL)" "$build/seed_$seed.log" | sed "s/^/seed $seed: /" || true
  count_log "$build/seed_$seed.log"
done
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
