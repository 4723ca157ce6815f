#!/bin/sh
# usage: run.sh <build folder>
# every tb_*.sv of this folder, in both geometries, with the store's checker bound
set -e
build=${1:?build folder}
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
mkdir -p "$build"

files="$root/rtl/common/pnf_pkg.sv $root/rtl/common/pnf_ram_1p.sv $root/rtl/common/pnf_ram_1p_macro.sv
  $(ls "$root"/rtl/ldpc/pnf_ldpc_soft*.sv) $root/dv/models/pnf_nand_model_pkg.sv"

. "$root/dv/unit/count_log.sh"
passed=0
failed=0
for bench in "$here"/tb_*.sv; do
  top=$(basename "$bench" .sv)
  for geometry in "8 4" "4 2"; do
    set -- $geometry
    name=${top#tb_}_${1}ch_${2}dec
    verilator --binary --timing --assert ${PNF_COVERAGE:-} -Wno-fatal -Wno-lint -Wno-style \
      -j "${PNF_BUILD_JOBS:-2}" -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0" \
      --top-module "$top" -GNUM_CH="$1" -GNUM_DEC="$2" -I"$root/dv/unit" \
      -Mdir "$build/$name" -o tb $files "$bench" > "$build/$name.build.log" 2>&1 || {
      grep -m 20 "%Error" "$build/$name.build.log"
      echo "FAIL $name: the build failed"
      failed=$((failed + 1))
      continue
    }
    "$build/$name/tb" +seed=1 +verilator+coverage+file+"$build/$name.dat" > "$build/$name.log" 2>&1 || true
    echo "$name:"
    grep -E "^(PASS|FAIL)" "$build/$name.log" || true
    count_log "$build/$name.log"
  done
done
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
