#!/bin/sh
# usage: run_top.sh [--build-only] <build folder>
# smoke program and read through pnf_stream_top with the PHY and NAND models
build_only=0
if [ "${1:-}" = "--build-only" ]; then
  build_only=1
  shift
fi
build=${1:?build folder}
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
mkdir -p "$build"
cd "$root"
verilator --binary --timing --assert ${PNF_COVERAGE:-} -j "${PNF_BUILD_JOBS:-2}" --output-groups 64 \
  --output-split 20000 --output-split-cfuncs 2000 \
  --timescale 1ns/1ps --x-assign unique --x-initial unique \
  -Wno-fatal -Wno-lint -Wno-style \
  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0" \
  --Mdir "$build/obj" -o tb --top-module tb_pnf_stream_top \
  dv/tb/pnf_chip_cover.vlt -f rtl/pnf_stream.f -f rtl/pnf_stream_chk.f \
  dv/models/pnf_nand_model_pkg.sv dv/models/pnf_phy_model.sv dv/tb/pnf_stream_cover.sv \
  "$here/tb_pnf_stream_top.sv" > "$build/build.log" 2>&1 || {
  grep -E "%Error" "$build/build.log" | head -20
  echo "build failed"
  echo "0 passed, 1 failed"
  exit 1
}
[ "$build_only" -eq 1 ] && exit 0
"$build/obj/tb" +verilator+seed+1 +verilator+rand+reset+2 +verilator+coverage+file+"$build/run.dat" > "$build/run.log" 2>&1
grep -E "^(PASS|FAIL|THROUGHPUT)" "$build/run.log"
result=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$build/run.log" | tail -n 1)
if [ -z "$result" ] || grep -q "%Error" "$build/run.log"; then
  grep -m 5 "%Error" "$build/run.log"
  echo "0 passed, 1 failed"
  exit 1
fi
echo "$result"
[ "$(echo "$result" | cut -d' ' -f3)" -eq 0 ]
