#!/bin/sh
# usage: run.sh <build folder>
set -e
build=${1:?build folder}
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
mkdir -p "$build"
verilator --binary --timing --assert ${PNF_COVERAGE:-} -Wno-fatal -Wno-lint -Wno-style \
  --top-module tb_pnf_axi_master -Mdir "$build/obj" -o tb \
  "$root/rtl/common/pnf_pkg.sv" \
  "$root/rtl/dmover/pnf_dmover_fifo.sv" \
  "$root/rtl/dmover/pnf_dmover_arb.sv" \
  "$root/rtl/dmover/pnf_axi_master.sv" \
  "$root/rtl/dmover/pnf_axi_master_chk.sv" \
  "$here/tb_pnf_axi_master.sv" > "$build/build.log" 2>&1 || { cat "$build/build.log"; echo "build failed"; exit 2; }
. "$root/dv/unit/count_log.sh"
passed=0
failed=0
for seed in 1 2 3; do
  "$build/obj/tb" +seed=$seed +verilator+coverage+file+"$build/seed$seed.dat" > "$build/seed$seed.log" 2>&1 || true
  grep -E "^(PASS|FAIL)" "$build/seed$seed.log" || true
  count_log "$build/seed$seed.log"
done
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
