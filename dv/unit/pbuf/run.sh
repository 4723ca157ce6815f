#!/bin/sh
set -e
build=${1:?build folder}
root=$(cd "$(dirname "$0")/../../.." && pwd)
mkdir -p "$build"
verilator --binary --timing --assert ${PNF_COVERAGE:-} -Wno-fatal -Wno-lint -Wno-style \
  -Mdir "$build/obj" --top-module tb_pnf_pbuf \
  "$root/rtl/common/pnf_pkg.sv" \
  "$root/rtl/common/pnf_ram_1p.sv" \
  "$root/rtl/chan/pnf_pbuf.sv" \
  "$root/rtl/chan/pnf_pbuf_chk.sv" \
  "$root/dv/unit/pbuf/tb_pnf_pbuf.sv" > "$build/build.log" 2>&1 || { cat "$build/build.log"; echo "build failed"; exit 2; }
"$build/obj/Vtb_pnf_pbuf" +verilator+coverage+file+"$build/sim.dat" | tee "$build/sim.log"
grep -q '^PASS pnf_pbuf' "$build/sim.log"
