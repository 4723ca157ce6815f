#!/bin/sh
# usage: run.sh [build folder] [long] [back_to_back] [back_pressure] [resets]
# every run of the bench, or the runs named after the build folder and mode
set -e
build=${1:-build/ldpc_dec}
if [ $# -gt 0 ]; then
  shift
fi
mode=default
if [ "${1:-}" = long ]; then
  mode=long
  shift
fi
root=$(cd "$(dirname "$0")/../../.." && pwd)
here="$root/dv/unit/ldpc_dec"
mkdir -p "$build"

runs=""
for name in "$@"; do
  case $name in
    back_to_back | back_pressure | resets) runs="$runs +run_$name" ;;
    *)
      echo "unknown test: $name"
      exit 2
      ;;
  esac
done

if [ "$mode" = long ]; then
  seed=7
else
  seed=1
fi

python3 "$here/gen_vectors.py" --seed $seed --mode "$mode" --out "$build/vectors.txt" > "$build/gen.log" 2>&1 &
gen_pid=$!

status=0
verilator --binary --timing --assert ${PNF_COVERAGE:-} -Wno-fatal -Wno-lint -Wno-style --unroll-count 4 \
  -j "${PNF_BUILD_JOBS:-2}" -MAKEFLAGS "OPT_FAST=${PNF_OPT_FAST:--O0} OPT_SLOW=-O0" -Mdir "$build/obj" \
  --top-module tb_pnf_ldpc_dec \
  "$here/tb.vlt" \
  "$root/rtl/common/pnf_pkg.sv" \
  "$root/rtl/ldpc/pnf_ldpc_code_pkg.sv" \
  "$root/rtl/ldpc/pnf_ldpc_dec_pkg.sv" \
  "$root/rtl/common/pnf_ram_1r1w.sv" \
  "$root/rtl/ldpc/pnf_ldpc_dec_rot.sv" \
  "$root/rtl/ldpc/pnf_ldpc_dec_cnu.sv" \
  "$root/rtl/ldpc/pnf_ldpc_dec_core.sv" \
  "$root/rtl/ldpc/pnf_ldpc_dec_store.sv" \
  "$root/rtl/ldpc/pnf_ldpc_dec_rd.sv" \
  "$root/rtl/ldpc/pnf_ldpc_dec_llr.sv" \
  "$root/rtl/ldpc/pnf_ldpc_dec_soft.sv" \
  "$root/rtl/ldpc/pnf_ldpc_dec_fill.sv" \
  "$root/rtl/ldpc/pnf_ldpc_dec_wb.sv" \
  "$root/rtl/ldpc/pnf_ldpc_dec.sv" \
  "$root/rtl/ldpc/pnf_ldpc_dec_chk.sv" \
  "$here/tb_pnf_ldpc_dec.sv" > "$build/build.log" 2>&1 || status=1
wait "$gen_pid" || status=1
cat "$build/gen.log"
if [ $status -ne 0 ]; then
  tail -n 20 "$build/build.log" "$build/gen.log"
  echo "build failed: testbench or vector generation"
  exit 2
fi

"$build/obj/Vtb_pnf_ldpc_dec" +vectors="$build/vectors.txt" +seed=$seed $runs \
  +verilator+coverage+file+"$build/sim.dat" > "$build/sim.log" 2>&1 || true
grep -v '^- ' "$build/sim.log" | grep -v ' passed, .* failed$' || true
line=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$build/sim.log" | tail -n 1)
if [ -z "$line" ]; then
  echo "FAIL ldpc_dec: no result line"
  echo "0 passed, 1 failed"
  exit 1
fi
echo "$line"
[ "${line#* passed, }" = "0 failed" ]
