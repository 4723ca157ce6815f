#!/bin/sh
build=${1:?build folder}
shift
root=$(cd "$(dirname "$0")/../../.." && pwd)
mkdir -p "$build"

# benches named after the build folder run alone
benches="fe_ring fe_stream ring_if cmpl"
for name in "$@"; do
  case " $benches " in
    *" $name "*) ;;
    *)
      echo "unknown test: $name"
      exit 2
      ;;
  esac
done
selected="$*"
total_passed=0
total_failed=0

# front end in the ring and stream geometries, the ring interface and the completion unit
run_bench() {
  name=$1
  top=$2
  shift 2
  case " ${selected:-$benches} " in
    *" $name "*) ;;
    *) return ;;
  esac
  verilator --binary --timing --assert ${PNF_COVERAGE:-} -Wno-fatal -Wno-lint -Wno-style \
    -j "${PNF_BUILD_JOBS:-2}" --output-groups 0 --output-split-cfuncs 2000 \
    -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0" \
    -Mdir "$build/$name" --top-module "$top" -I"$root/dv/unit" "$@" > "$build/$name.build.log" 2>&1 || {
    cat "$build/$name.build.log"
    echo "build failed: $name"
    exit 2
  }
  "$build/$name/V$top" +verilator+coverage+file+"$build/$name.dat" > "$build/$name.log" 2>&1
  cat "$build/$name.log"
  result=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$build/$name.log" | tail -n 1)
  if [ -z "$result" ]; then
    total_failed=$((total_failed + 1))
    echo "FAIL $name no result"
    return
  fi
  total_passed=$((total_passed + $(echo "$result" | cut -d' ' -f1)))
  total_failed=$((total_failed + $(echo "$result" | cut -d' ' -f3)))
}

common="$root/rtl/common/pnf_pkg.sv $root/rtl/common/pnf_ram_1r1w.sv"
fe="$root/rtl/fe/pnf_fe.sv $root/rtl/fe/pnf_fe_chk.sv $root/dv/unit/fe/tb_pnf_fe.sv"
run_bench fe_ring tb_pnf_fe $common $fe
run_bench fe_stream tb_pnf_fe -GNUM_CH=4 -GNUM_CE=4 -GSEED=7 $common $fe
run_bench ring_if tb_pnf_ring_if $common "$root/rtl/fe/pnf_ring_if.sv" \
  "$root/rtl/fe/pnf_ring_if_chk.sv" "$root/dv/unit/fe/tb_pnf_ring_if.sv"
run_bench cmpl tb_pnf_cmpl $common "$root/rtl/cmpl/pnf_cmpl.sv" \
  "$root/rtl/cmpl/pnf_cmpl_chk.sv" "$root/dv/unit/fe/tb_pnf_cmpl.sv"

echo "$total_passed passed, $total_failed failed"
[ "$total_failed" -eq 0 ]
