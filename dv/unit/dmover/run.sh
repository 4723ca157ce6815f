#!/bin/sh
# usage: run.sh <build folder> [run ...], a run named by its last plusarg (seed=1, throughput)
set -e
build=${1:?build folder}
shift
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
mkdir -p "$build"
verilator --binary --timing --assert ${PNF_COVERAGE:-} -Wno-fatal -Wno-lint -Wno-style \
  -j "${PNF_BUILD_JOBS:-2}" --output-groups 0 --output-split-cfuncs 2000 \
  -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0" \
  --top-module tb_pnf_dmover -Mdir "$build/obj" -o tb \
  "$root/rtl/common/pnf_pkg.sv" \
  "$root/rtl/common/pnf_ram_1p.sv" \
  "$root/rtl/chan/pnf_pbuf.sv" \
  "$root/rtl/chan/pnf_pbuf_chk.sv" \
  "$root/rtl/dmover/pnf_dmover_pkg.sv" \
  "$root/rtl/dmover/pnf_dmover_fifo.sv" \
  "$root/rtl/dmover/pnf_dmover_arb.sv" \
  "$root/rtl/dmover/pnf_dmover_merge.sv" \
  "$root/rtl/dmover/pnf_dmover_age.sv" \
  "$root/rtl/dmover/pnf_dmover_buf.sv" \
  "$root/rtl/dmover/pnf_dmover_rd.sv" \
  "$root/rtl/dmover/pnf_dmover_wr.sv" \
  "$root/rtl/dmover/pnf_dmover.sv" \
  "$root/rtl/dmover/pnf_dmover_chk.sv" \
  "$here/tb_pnf_dmover.sv" > "$build/build.log" 2>&1 || { cat "$build/build.log"; echo "build failed"; exit 2; }
. "$root/dv/unit/count_log.sh"
passed=0
failed=0
chosen=0
for run in "+seed=1" "+seed=2" "+seed=3" "+seed=4 +throughput" "+seed=5 +capacity" "+seed=6 +reset" \
    "+seed=7 +directed" "+seed=8 +decoder_stall" "+seed=9 +assign_wait" "+seed=10 +ldpc" \
    "+seed=11 +soft"; do
  key=${run##*+}
  if [ $# -gt 0 ]; then
    case " $* " in
      *" $key "*) ;;
      *) continue ;;
    esac
    chosen=$((chosen + 1))
  fi
  name=$(echo "$run" | tr -c 'a-z0-9\n' '_')
  "$build/obj/tb" $run +verilator+coverage+file+"$build/$name.dat" > "$build/$name.log" 2>&1 || true
  grep -E "^(PASS|FAIL)|write beats" "$build/$name.log" || true
  count_log "$build/$name.log"
done
if [ $# -gt 0 ] && [ "$chosen" -ne $# ]; then
  echo "unknown test among: $*"
  exit 2
fi
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
