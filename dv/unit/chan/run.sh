#!/bin/sh
build=${1:?build folder}
root=$(cd "$(dirname "$0")/../../.." && pwd)
src="$root/rtl/common/pnf_pkg.sv
  $root/rtl/common/pnf_seq_default_pkg.sv
  $root/rtl/chan/pnf_seq_pkg.sv
  $root/rtl/common/pnf_ram_1p.sv
  $root/rtl/common/pnf_ram_1r1w.sv
  $root/rtl/chan/pnf_scram.sv
  $root/rtl/chan/pnf_seq_rr.sv
  $root/rtl/chan/pnf_seq_ctx.sv
  $root/rtl/chan/pnf_seq_dec.sv
  $root/rtl/chan/pnf_seq_dp.sv
  $root/rtl/chan/pnf_seq_exec.sv
  $root/rtl/chan/pnf_seq.sv
  $root/rtl/chan/pnf_phy_if.sv
  $root/rtl/chan/pnf_phy_if_chk.sv
  $root/rtl/chan/pnf_pbuf.sv
  $root/rtl/chan/pnf_pbuf_chk.sv
  $root/rtl/chan/pnf_chan.sv
  $root/dv/models/pnf_nand_model_pkg.sv
  $root/dv/models/pnf_phy_model.sv"
tests="tb_pnf_chan tb_pnf_chan_perf"
mkdir -p "$build"

for tb in $tests; do
  verilator --binary --timing --assert ${PNF_COVERAGE:-} -Wno-fatal -Wno-lint -Wno-style \
    -j "${PNF_BUILD_JOBS:-2}" --output-groups 0 --output-split-cfuncs 2000 \
    -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0" \
    -Mdir "$build/$tb" --top-module "$tb" -I"$root/dv/unit/chan" $src "$root/dv/unit/chan/$tb.sv" \
    > "$build/$tb.build.log" 2>&1 &
done
wait

# a build error is not a test result, so it ends the run without a count line
for tb in $tests; do
  if [ ! -x "$build/$tb/V$tb" ]; then
    cat "$build/$tb.build.log"
    echo "build of $tb failed"
    exit 2
  fi
done

for tb in $tests; do
  "$build/$tb/V$tb" +verilator+error+limit+1000 +verilator+coverage+file+"$build/$tb.dat" > "$build/$tb.log" 2>&1 &
done
wait

passed=0
failed=0
for tb in $tests; do
  grep -vE '^[0-9]+ passed, [0-9]+ failed|^- ' "$build/$tb.log"
  counts=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$build/$tb.log" | tail -1)
  if [ -z "$counts" ]; then
    echo "FAIL $tb ended without a count"
    counts="0 passed, 1 failed"
  fi
  passed=$((passed + $(echo "$counts" | cut -d' ' -f1)))
  failed=$((failed + $(echo "$counts" | cut -d' ' -f3)))
  # the error limit lets a run go on past a failed assertion, which still fails the suite
  errors=$(grep -c '%Error' "$build/$tb.log")
  if [ "$errors" -gt 0 ]; then
    echo "FAIL $tb reported $errors assertion or model errors"
    failed=$((failed + 1))
  fi
done
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]
