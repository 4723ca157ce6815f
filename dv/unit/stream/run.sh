#!/bin/sh
# usage: run.sh <build folder>
set -e
build=${1:?build folder}
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
mkdir -p "$build"
verilator --binary --timing --assert ${PNF_COVERAGE:-} -Wno-fatal -Wno-lint -Wno-style --build-jobs 2 \
  --top-module tb_pnf_stream_if -Mdir "$build/obj" -o tb \
  "$root/rtl/common/pnf_pkg.sv" \
  "$root/rtl/dmover/pnf_dmover_pkg.sv" \
  "$root/rtl/dmover/pnf_dmover_fifo.sv" \
  "$root/rtl/fe/pnf_stream_wdata.sv" \
  "$root/rtl/fe/pnf_stream_rdata.sv" \
  "$root/rtl/fe/pnf_stream_if.sv" \
  "$root/rtl/fe/pnf_stream_if_chk.sv" \
  "$here/tb_pnf_stream_if.sv" > "$build/build.log" 2>&1 || { cat "$build/build.log"; echo "build failed"; exit 2; }
passed=0
failed=0
for seed in ${SEEDS:-1 2 3 4}; do
  "$build/obj/tb" "+seed=$seed" +verilator+coverage+file+"$build/seed_$seed.dat" > "$build/seed_$seed.log" 2>&1 || true
  grep -E "^(PASS|FAIL)" "$build/seed_$seed.log" | sed "s/^/seed $seed: /" || true
  p=$(sed -n 's/^\([0-9]*\) passed, \([0-9]*\) failed$/\1/p' "$build/seed_$seed.log")
  f=$(sed -n 's/^\([0-9]*\) passed, \([0-9]*\) failed$/\2/p' "$build/seed_$seed.log")
  if [ -z "$p" ]; then
    tail -5 "$build/seed_$seed.log"
    p=0
    f=1
  fi
  if grep -q "Assertion failed" "$build/seed_$seed.log"; then
    grep -m 3 "Assertion failed" "$build/seed_$seed.log"
    f=$((f + 1))
  fi
  passed=$((passed + p))
  failed=$((failed + f))
done
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
