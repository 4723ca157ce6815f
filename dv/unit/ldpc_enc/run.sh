#!/usr/bin/env bash
# Vector file (vectors.hex), one 256-bit hex word per line: the vector count, then per vector
# its t_level (10 for ldpc), slot words 0 to 32 of the message and the expected slot words
# 32 to 35. Slot byte b of a word is held at bits 8 * (b mod 32) + 7 down to 8 * (b mod 32).
set -u

build=${1:-build/ldpc_enc}
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
mkdir -p "$build"

python3 "$here/gen_vectors.py" --seed 1 --table "$root/doc/units/ldpc_table.rst" \
  --out "$build/vectors.hex" >"$build/vectors.log" 2>&1 &
vectors_pid=$!

# the generated model is large and runs briefly, so it is compiled without optimization
verilator --binary --timing --assert ${PNF_COVERAGE:-} -Wno-fatal -j "${PNF_BUILD_JOBS:-0}" \
  --x-assign unique --x-initial unique \
  -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
  --top-module tb_ldpc_enc -Mdir "$build/obj" \
  "$root/rtl/common/pnf_pkg.sv" \
  "$root/rtl/bch/pnf_bch_enc_tables_pkg.sv" \
  "$root/rtl/ldpc/pnf_ldpc_code_pkg.sv" \
  "$root/rtl/bch/pnf_bch_enc_stage.sv" \
  "$root/rtl/bch/pnf_bch_enc_mul.sv" \
  "$root/rtl/bch/pnf_bch_enc_core.sv" \
  "$root/rtl/ldpc/pnf_ldpc_enc.sv" \
  "$root/rtl/bch/pnf_bch_enc_pool.sv" \
  "$root/rtl/bch/pnf_bch_enc_chk.sv" \
  "$root/rtl/ldpc/pnf_ldpc_enc_chk.sv" \
  "$here/tb_ldpc_enc.sv" >"$build/build.log" 2>&1
build_status=$?

wait "$vectors_pid"
vectors_status=$?

if [ "$build_status" -ne 0 ] || [ "$vectors_status" -ne 0 ]; then
  tail -n 20 "$build/build.log" "$build/vectors.log"
  echo "build failed"
  echo "0 passed, 1 failed"
  exit 2
fi

"$build/obj/Vtb_ldpc_enc" +vectors="$build/vectors.hex" +verilator+rand+reset+2 +verilator+seed+11 \
  +verilator+coverage+file+"$build/sim.dat" >"$build/sim.log" 2>&1
sim_status=$?
grep -E '^(PASS|FAIL)' "$build/sim.log"

passed=$(grep -c '^PASS' "$build/sim.log")
failed=$(grep -c '^FAIL' "$build/sim.log")
if [ "$sim_status" -ne 0 ] || ! grep -qE '^[0-9]+ passed, [0-9]+ failed$' "$build/sim.log"; then
  tail -n 20 "$build/sim.log"
  failed=$((failed + 1))
fi
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
