#!/bin/sh
# usage: run.sh <build folder>
build=${1:?build folder}
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
mkdir -p "$build"
verilator --binary --timing --assert ${PNF_COVERAGE:-} -Wno-fatal -Wno-lint -Wno-style --build-jobs 2 \
  --top-module tb_pnf_ram -Mdir "$build/obj" -o tb \
  "$root/rtl/common/pnf_ram_1p.sv" \
  "$root/rtl/common/pnf_ram_1r1w.sv" \
  "$root/rtl/common/pnf_ram_1p_macro.sv" \
  "$root/rtl/common/pnf_ram_1r1w_macro.sv" \
  "$root/syn/macros/fakeram7_256x256.sv" \
  "$root/syn/macros/fakeram7_256x32.sv" \
  "$root/syn/macros/fakeregfile_128x64.sv" \
  "$here/tb_pnf_ram.sv" > "$build/build.log" 2>&1 || { cat "$build/build.log"; echo "build failed"; exit 2; }
"$build/obj/tb" +verilator+coverage+file+"$build/sim.dat" > "$build/sim.log" 2>&1
grep -E "^(PASS|FAIL)|^  " "$build/sim.log"
if ! grep -qE '^[0-9]+ passed, [0-9]+ failed$' "$build/sim.log"; then
  tail -5 "$build/sim.log"
  echo "0 passed, 1 failed"
  exit 1
fi
grep -E '^[0-9]+ passed, [0-9]+ failed$' "$build/sim.log"
grep -q '^PASS pnf_ram' "$build/sim.log"
