#!/bin/sh
build=${1:?build folder}
root=$(cd "$(dirname "$0")/../../.." && pwd)
mkdir -p "$build"
verilator --binary --timing --assert ${PNF_COVERAGE:-} --build-jobs 4 -Wno-fatal -Wno-lint -Wno-style \
  -Mdir "$build/obj" --top-module tb_pnf_cfg -I"$root/dv/unit" \
  "$root/rtl/common/pnf_pkg.sv" \
  "$root/rtl/common/pnf_seq_default_pkg.sv" \
  "$root/rtl/common/pnf_ram_1p.sv" \
  "$root/rtl/common/pnf_ram_1r1w.sv" \
  "$root/rtl/cfg/pnf_cfg_pkg.sv" \
  "$root/rtl/cfg/pnf_cfg_chan.sv" \
  "$root/rtl/cfg/pnf_cfg.sv" \
  "$root/rtl/cfg/pnf_cfg_chk.sv" \
  "$root/rtl/cfg/pnf_cfg_epoch_chk.sv" \
  "$root/dv/unit/cfg/tb_pnf_cfg.sv" > "$build/build.log" 2>&1 || {
  cat "$build/build.log"
  echo "build failed"
  exit 2
}
"$build/obj/Vtb_pnf_cfg" +verilator+coverage+file+"$build/sim.dat" | tee "$build/sim.log"
grep -q '^PASS pnf_cfg' "$build/sim.log"
