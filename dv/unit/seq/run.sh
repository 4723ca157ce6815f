#!/bin/sh
build=${1:?build folder}
shift
root=$(cd "$(dirname "$0")/../../.." && pwd)
rtl="$root/rtl/common/pnf_pkg.sv
  $root/rtl/common/pnf_seq_default_pkg.sv
  $root/rtl/common/pnf_ram_1p.sv
  $root/rtl/chan/pnf_seq_pkg.sv
  $root/rtl/chan/pnf_scram.sv
  $root/rtl/chan/pnf_seq_rr.sv
  $root/rtl/chan/pnf_seq_ctx.sv
  $root/rtl/chan/pnf_seq_dec.sv
  $root/rtl/chan/pnf_seq_exec.sv
  $root/rtl/chan/pnf_seq_dp.sv
  $root/rtl/chan/pnf_seq.sv
  $root/rtl/chan/pnf_seq_chk.sv"
chan="$root/rtl/chan/pnf_phy_if.sv
  $root/rtl/chan/pnf_pbuf.sv
  $root/rtl/chan/pnf_chan.sv
  $root/dv/models/pnf_nand_model_pkg.sv
  $root/dv/models/pnf_phy_model.sv"
mkdir -p "$build"

# the unit alone, then the channel with the nand and phy models twice (the second with R/B#
# dropped late in every t_wb gap), or the benches named after the build folder
benches=${*:-tb_pnf_seq tb_pnf_seq_chan tb_pnf_seq_twb}
for tb in $benches; do
  case $tb in
    tb_pnf_seq | tb_pnf_seq_chan | tb_pnf_seq_twb) ;;
    *)
      echo "unknown test: $tb"
      exit 2
      ;;
  esac
done
build_one() {
  verilator --binary --timing --assert ${PNF_COVERAGE:-} -Wno-fatal -Wno-lint -Wno-style \
    -j "${PNF_BUILD_JOBS:-2}" --output-groups 0 --output-split-cfuncs 2000 \
    -MAKEFLAGS "OPT_FAST=${PNF_OPT_FAST:--O0} OPT_SLOW=-O0" \
    -Mdir "$build/$1" --top-module "$1" $2 > "$build/$1.build.log" 2>&1
}
for tb in $benches; do
  if [ "$tb" = tb_pnf_seq ]; then
    build_one tb_pnf_seq "$rtl $root/dv/unit/seq/tb_pnf_seq.sv" &
  else
    build_one "$tb" "$rtl $chan $root/dv/unit/seq/$tb.sv" &
  fi
done
wait

# a build error is not a test result, so it ends the run without a count line
for tb in $benches; do
  if [ ! -x "$build/$tb/V$tb" ]; then
    cat "$build/$tb.build.log"
    echo "build of $tb failed"
    exit 2
  fi
done

for tb in $benches; do
  "$build/$tb/V$tb" +verilator+coverage+file+"$build/$tb.dat" > "$build/$tb.log" 2>&1 &
done
wait

passed=0
failed=0
for tb in $benches; do
  grep -E '^(PASS|FAIL)' "$build/$tb.log"
  counts=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$build/$tb.log" | tail -1)
  if [ -z "$counts" ]; then
    echo "FAIL $tb ended without a count"
    counts="0 passed, 1 failed"
  fi
  passed=$((passed + $(echo "$counts" | cut -d' ' -f1)))
  failed=$((failed + $(echo "$counts" | cut -d' ' -f3)))
done
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]
