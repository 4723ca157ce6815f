#!/bin/sh
set -e
build=${1:?build folder}
root=$(cd "$(dirname "$0")/../../.." && pwd)
mkdir -p "$build"
verilator --binary --timing --assert ${PNF_COVERAGE:-} -Wno-fatal -Wno-lint -Wno-style \
  -Mdir "$build/obj" --top-module tb_pnf_phy_if \
  "$root/rtl/common/pnf_pkg.sv" \
  "$root/rtl/common/pnf_seq_default_pkg.sv" \
  "$root/rtl/chan/pnf_phy_if.sv" \
  "$root/rtl/chan/pnf_phy_if_chk.sv" \
  "$root/dv/unit/phy_if/tb_pnf_phy_if.sv" > "$build/build.log" 2>&1 || { cat "$build/build.log"; echo "build failed"; exit 2; }
"$build/obj/Vtb_pnf_phy_if" +verilator+coverage+file+"$build/sim.dat" | tee "$build/sim.log"
grep -q '^PASS pnf_phy_if' "$build/sim.log"
