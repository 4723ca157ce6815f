#!/usr/bin/env bash
# usage: dv/run_stream.sh [--build-only | --long] [build folder] [test ...]
set -u

root=$(cd "$(dirname "$0")/.." && pwd)
mode=default
case ${1:-} in
  --build-only | --long)
    mode=${1#--}
    shift
    ;;
esac
build=${1:-build/stream}
shift || true

# name, seed and watchdog in clocks of every test of the stream build
suite=(
  # tests start in this order, longest first by their wall-clock times in the last CI run
  "stream_ldpc_throughput 37 1500000"
  "stream_random 23 3000000"
  "stream_throughput 25 1500000"
  "stream_all_features 26 1500000"
  "stream_soft_stop_info 39 1200000"
  "stream_die_reset 30 800000"
  "stream_port_timing 40 600000"
  "stream_commit_cost 32 600000"
  "stream_ldpc_main_path 36 600000"
  "stream_suspend_limit 29 800000"
  "stream_offline 31 800000"
  "stream_soft 38 1200000"
  "stream_main_path 21 600000"
  "stream_commit_dout 27 600000"
  "stream_status 34 600000"
  "stream_review 22 400000"
  "stream_abort_owed 35 200000"
  "stream_retry_swap 28 600000"
  "stream_reset 24 600000"
)

# long measurements, run by make test-long and never in CI
long=(
  "stream_commit_cost_long 33 3000000"
)

[ "$mode" = long ] && suite=("${long[@]}")

if [ $# -gt 0 ]; then
  selected=()
  for name in "$@"; do
    for entry in "${suite[@]}"; do
      [ "${entry%% *}" = "$name" ] && selected+=("$entry")
    done
  done
else
  selected=("${suite[@]}")
fi
if [ "${#selected[@]}" -eq 0 ] && [ "$mode" != build-only ]; then
  echo "no test selected"
  echo "0 passed, 1 failed"
  exit 1
fi

mkdir -p "$build"
cd "$root"
log="$build/build.log"
rtl_f=${PNF_RTL_F:-$root/rtl/pnf_stream.f}
chk_f=${PNF_CHK_F:-$root/rtl/pnf_stream_chk.f}

# LDPC reads are checked where the core has the LDPC decoder pool, and the job monitor is bound
# where its bind file exists; an LDPC test fails without the monitor
ldpc=()
if grep -q "pnf_ldpc_dec_pool" "$root/rtl/top/pnf_core.sv"; then
  ldpc=(+define+PNF_LDPC)
  if [ -e "$root/dv/tb/pnf_ldpc_job_bind.sv" ]; then
    ldpc+=("$root/dv/tb/pnf_ldpc_job_mon.sv" "$root/dv/tb/pnf_ldpc_job_bind.sv")
  fi
fi

# the soft test needs the NAND model's soft bits, and fails without them
soft=()
if grep -q "function void add_soft_error" "$root/dv/models/pnf_nand_model_pkg.sv"; then
  soft=(+define+PNF_SOFT_MODEL)
fi

# the build is skipped when its sources and options match the last good build
stamp=$( (
  echo "$rtl_f ${PNF_COVERAGE:-} ${PNF_OPT_FAST:-}"
  cat "$0" "$rtl_f" "$chk_f"
  find "$root/rtl" "$root/dv/tb" "$root/dv/tests" "$root/dv/models" "$root/dv/refmodel" \
    -type f \( -name '*.sv' -o -name '*.svh' -o -name '*.f' -o -name '*.vlt' \) | sort | xargs cat
) | sha256sum | cut -d' ' -f1)
if [ -x "$build/obj/tb_stream_top" ] && [ "$(cat "$build/obj/stamp" 2> /dev/null)" = "$stamp" ]; then
  echo "build of tb_stream_top is up to date"
else
  rm -f "$build/obj/stamp"
  verilator --binary --timing --assert -j "${PNF_BUILD_JOBS:-6}" ${PNF_COVERAGE:-} --output-groups 32 \
    --output-split 20000 --output-split-cfuncs 2000 \
    --timescale 1ns/1ps --x-assign unique --x-initial unique \
    -Wno-fatal -Wno-lint -Wno-style \
    -MAKEFLAGS "OPT_FAST=${PNF_OPT_FAST:--O1} OPT_SLOW=-O0" \
    --Mdir "$build/obj" -o tb_stream_top --top-module tb_stream_top \
    "$root/dv/tb/pnf_chip_cover.vlt" \
    -f "$rtl_f" \
    -f "$chk_f" \
    -I"$root/dv/tests" \
    "$root/dv/models/pnf_nand_model_pkg.sv" \
    "$root/dv/refmodel/pnf_ref_pkg.sv" \
    "$root/dv/tests/pnf_top_regs_pkg.sv" \
    "$root/dv/tb/pnf_ldpc_job_pkg.sv" \
    "${ldpc[@]}" \
    "${soft[@]}" \
    "$root/dv/models/pnf_axil_master.sv" \
    "$root/dv/models/pnf_phy_model.sv" \
    "$root/dv/tb/pnf_stream_cover.sv" \
    "$root/dv/tb/pnf_soft_cover.sv" \
    "$root/dv/tb/pnf_port_skew.sv" \
    "$root/dv/tests/pnf_stream_test.sv" \
    "$root/dv/tb/tb_stream_top.sv" > "$log" 2>&1
  if [ $? -ne 0 ]; then
    grep -E "%Error" "$log" | head -20
    echo "build failed, see $log"
    echo "0 passed, ${#selected[@]} failed"
    exit 1
  fi
  echo "$stamp" > "$build/obj/stamp"
fi
if [ "$mode" = build-only ]; then
  echo "build of tb_stream_top done"
  exit 0
fi

run_one() {
  local name=$1 seed=$2 watchdog=$3 limit=1800
  [ "$mode" = long ] && limit=$((watchdog / 200))
  # a build with unit netlists runs slower, so PNF_TIME_SCALE multiplies the limit
  local dump="$build/$name"
  if [ "${name#stream_soft}" != "$name" ] && [ "$soft_cases" != ok ]; then
    echo "FAIL $name (seed $seed), the soft patterns differ from the bit-exact model, see $build/soft_cases.log"
    return
  fi
  rm -f "$dump.ldpc_jobs" "$dump.ldpc_programs" "$dump.ldpc_check"
  timeout $((limit * ${PNF_TIME_SCALE:-1})) "$build/obj/tb_stream_top" +TEST="$name" +WATCHDOG="$watchdog" \
    +verilator+seed+"$seed" +verilator+rand+reset+2 \
    +verilator+error+limit+1000 +verilator+coverage+file+"$build/$name.dat" +LDPC_DUMP="$dump" > "$build/$name.log" 2>&1
  if grep -q "^TEST $name PASS" "$build/$name.log" && ! grep -q "%Error" "$build/$name.log"; then
    # every ldpc decoder job and programmed ldpc page against the bit-exact model
    if [ -e "$dump.ldpc_jobs" ] || [ -e "$dump.ldpc_programs" ] || [ "${name#stream_ldpc_}" != "$name" ]; then
      if python3 dv/tests/ldpc_jobs_check.py "$dump" > "$dump.ldpc_check" 2>&1; then
        echo "PASS $name (seed $seed)"
      else
        echo "FAIL $name (seed $seed), LDPC jobs differ from the model, see $dump.ldpc_check"
      fi
      return
    fi
    echo "PASS $name (seed $seed)"
  else
    echo "FAIL $name (seed $seed), see $build/$name.log"
  fi
}
export -f run_one

# the slot patterns of the soft test are checked against the bit-exact model first
soft_cases=ok
if printf '%s\n' "${selected[@]}" | grep -q "^stream_soft"; then
  python3 dv/tests/soft_cases.py > "$build/soft_cases.log" 2>&1 || soft_cases=failed
  grep "^SOFT_CASE" "$build/soft_cases.log"
fi
export build mode soft_cases

results=$(printf '%s\n' "${selected[@]}" | xargs -P 8 -L 1 bash -c 'run_one $0 $1 $2')
echo "$results" | sort
for entry in "${selected[@]}"; do
  name=${entry%% *}
  grep -E "^THROUGHPUT" "$build/$name.log" 2>/dev/null
  grep -E "^LDPC_JOBS" "$build/$name.ldpc_check" 2>/dev/null
done

passed=$(echo "$results" | grep -c "^PASS")
failed=$(echo "$results" | grep -c "^FAIL")
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
