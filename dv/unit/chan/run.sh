#!/bin/sh
set -e
build=${1:?build folder}
root=$(cd "$(dirname "$0")/../../.." && pwd)
mkdir -p "$build"
verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  -Mdir "$build/obj" --top-module tb_pnf_chan \
  "$root/rtl/common/pnf_pkg.sv" \
  "$root/rtl/common/pnf_seq_default_pkg.sv" \
  "$root/rtl/chan/pnf_seq_pkg.sv" \
  "$root/rtl/common/pnf_ram_1p.sv" \
  "$root/rtl/common/pnf_ram_1r1w.sv" \
  "$root/rtl/chan/pnf_scram.sv" \
  "$root/rtl/chan/pnf_seq_rr.sv" \
  "$root/rtl/chan/pnf_seq_ctx.sv" \
  "$root/rtl/chan/pnf_seq_dp.sv" \
  "$root/rtl/chan/pnf_seq_exec.sv" \
  "$root/rtl/chan/pnf_seq.sv" \
  "$root/rtl/chan/pnf_phy_if.sv" \
  "$root/rtl/chan/pnf_phy_if_chk.sv" \
  "$root/rtl/chan/pnf_pbuf.sv" \
  "$root/rtl/chan/pnf_pbuf_chk.sv" \
  "$root/rtl/chan/pnf_chan.sv" \
  "$root/dv/models/pnf_nand_model_pkg.sv" \
  "$root/dv/models/pnf_phy_model.sv" \
  "$root/dv/unit/chan/tb_pnf_chan.sv" > "$build/build.log" 2>&1 || { cat "$build/build.log"; echo "0 passed, 1 failed"; exit 1; }
"$build/obj/Vtb_pnf_chan" +verilator+error+limit+1000 | tee "$build/sim.log"
grep -q '^PASS pnf_chan' "$build/sim.log"
