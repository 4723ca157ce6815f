#!/bin/sh
# usage: run.sh <build folder> [bench and geometry, as pnf_ldpc_soft_data_4ch_2dec] ...
# every tb_*.sv of this folder, in both geometries, with the store's checker bound, or the runs
# named after the build folder
set -e
build=${1:?build folder}
shift
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
mkdir -p "$build"

runs=""
for bench in "$here"/tb_*.sv; do
  top=$(basename "$bench" .sv)
  runs="$runs ${top#tb_}_8ch_4dec ${top#tb_}_4ch_2dec"
done
for name in "$@"; do
  case " $runs " in
    *" $name "*) ;;
    *)
      echo "unknown test: $name"
      exit 2
      ;;
  esac
done
selected="$*"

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
    case " ${selected:-$runs} " in
      *" $name "*) ;;
      *) continue ;;
    esac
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
