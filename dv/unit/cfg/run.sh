#!/bin/sh
build=${1:?build folder}
root=$(cd "$(dirname "$0")/../../.." && pwd)
mkdir -p "$build"
# its test tasks become coroutines of about 20,000 lines of C++ each, compiled at -O0
verilator --binary --timing --assert ${PNF_COVERAGE:-} -Wno-fatal -Wno-lint -Wno-style \
  -j "${PNF_BUILD_JOBS:-2}" --output-groups 0 --output-split-cfuncs 2000 \
  -MAKEFLAGS "OPT_FAST=${PNF_OPT_FAST:--O0} OPT_SLOW=-O0" \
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
