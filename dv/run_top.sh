#!/usr/bin/env bash
# usage: dv/run_top.sh [--build-only | --long] [build folder] [test ...]
set -u

root=$(cd "$(dirname "$0")/.." && pwd)
mode=default
case ${1:-} in
  --build-only | --long)
    mode=${1#--}
    shift
    ;;
esac
build=${1:-build/top}
shift || true

# name, seed, watchdog in clocks and extra plusargs of every test in the default suite
# (a name such as random@11 runs the test random under a log name of its own)
suite=(
  "smoke 1 100000"
  "main_path 2 300000"
  "random 3 700000"
  "reset 4 300000"
  "review 6 300000"
  "throughput 5 300000"
  "invalid_pointers 7 100000"
  "suspend 7 600000"
  "fair_pick 12 400000"
  "commit 7 400000"
  "commit_tables 8 400000"
  "commit_cost 9 400000"
  "recovery 7 400000"
  "ecc_levels 8 400000"
  "die_reset 9 500000"
  "abort 10 500000"
  "status 11 150000"
  "pairs 12 600000"
  "pair_faults 14 900000"
  "throughput_latency 15 400000"
  "all_features 17 600000"
  "owed_restore 15 400000"
  "restore_intake 16 300000"
  "closure_picks 17 600000"
  "closure_epochs 18 600000"
  "suspend_retry_mate 19 400000"
  "suspend_chain 20 300000"
  "ecc_miscorrect 21 600000"
  "suspend_sweep 22 900000"
  "timeout_poll 23 300000"
  "bypass_limit 24 200000"
  "timeout_retry 25 300000"
  "outstanding_bursts 26 150000"
  "tag_exhaust 27 800000"
  "ce_enable 28 400000"
  "lun_failed 29 250000"
  "erase_block_read 30 200000"
  "trr_twb 31 150000"
  "port_timing 32 300000"
  "ldpc_main_path 40 600000"
  "ldpc_mixed 41 500000"
  "ldpc_wrong_code 42 500000"
  "ldpc_retry 43 500000"
  "ldpc_throughput 44 400000"
  "ldpc_erased_load 45 1500000"
  "soft_recover 50 1000000"
  "soft_partial 51 1000000"
  "soft_commit 52 1000000"
  "soft_reset_step 53 800000"
  "soft_timeout_step 54 800000"
  "soft_three_channels 55 1500000"
  "soft_len 56 1200000"
  "soft_pair 57 1200000"
  "soft_offline 58 1000000"
  "soft_ld1 59 1000000"
  "soft_ld2 60 2000000"
  "soft_ld3 61 2000000"
  "soft_stop_info 63 1200000"
  "soft_store_queue 64 1500000"
)

# long seeds and long measurements, run by make test-long and never in CI
long=(
  "random@8 8 700000"
  "random@9 9 700000"
  "random 11 3000000 +COMMANDS=60"
  "random 12 3000000 +COMMANDS=60"
  "suspend_latency 21 4000000 +ROUNDS=8"
  "commit_cost_long 9 1500000"
  "pairs_throughput 13 1500000"
  "commit_cost_programs 16 3000000"
  "soft_latency 62 2000000"
)

[ "$mode" = long ] && suite=("${long[@]}")
if [ $# -gt 0 ]; then
  selected=()
  for name in "$@"; do
    for entry in "${suite[@]}"; do
      label=${entry%% *}
      if [ "$label" = "$name" ] || [ "${label%%@*}" = "$name" ]; then
        selected+=("$entry")
      fi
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
rtl_f=${PNF_RTL_F:-$root/rtl/pnf_ring.f}
chk_f=${PNF_CHK_F:-$root/rtl/pnf_ring_chk.f}

# LDPC reads are checked where the core has the LDPC decoder pool, and the job monitor is bound
# where its bind file exists; an LDPC test fails without the monitor
ldpc=()
if grep -q "pnf_ldpc_dec_pool" "$root/rtl/top/pnf_core.sv"; then
  ldpc=(+define+PNF_LDPC)
  if [ -e "$root/dv/tb/pnf_ldpc_job_bind.sv" ]; then
    ldpc+=("$root/dv/tb/pnf_ldpc_job_mon.sv" "$root/dv/tb/pnf_ldpc_job_bind.sv")
  fi
fi

# the soft tests need the NAND model's soft bits, and fail without them
soft=()
if grep -q "function void add_soft_error" "$root/dv/models/pnf_nand_model_pkg.sv"; then
  soft=(+define+PNF_SOFT_MODEL)
fi

# the build is skipped when its sources and options match the last good build, so that CI can
# build the chip early, beside the other checks, and the suite run reuses it
stamp=$( (
  echo "$rtl_f ${PNF_COVERAGE:-} ${PNF_COVER_SKIP:-} ${PNF_OPT_FAST:-}"
  cat "$0" "$rtl_f" "$chk_f"
  find "$root/rtl" "$root/dv/tb" "$root/dv/tests" "$root/dv/models" "$root/dv/refmodel" \
    -type f \( -name '*.sv' -o -name '*.svh' -o -name '*.f' -o -name '*.vlt' \) | sort | xargs cat
) | sha256sum | cut -d' ' -f1)
# a cover bound into a unit that is taken as a netlist is left out, named in PNF_COVER_SKIP
covers=()
for name in pnf_core_cover pnf_soft_cover pnf_cfg_chan_cover pnf_sched_lun_cover pnf_sched_cover pnf_ring_if_cover; do
  case " ${PNF_COVER_SKIP:-} " in
    *" $name "*) ;;
    *) covers+=("$root/dv/tb/$name.sv") ;;
  esac
done

if [ -x "$build/obj/tb_top" ] && [ "$(cat "$build/obj/stamp" 2> /dev/null)" = "$stamp" ]; then
  echo "build of tb_top is up to date"
else
  rm -f "$build/obj/stamp"
  # Verilator joins its C++ into as many files as build jobs unless told otherwise, which gave
  # two files of 36 MB each at -j 2, each compiled alone for most of the build in 2.5 GB
  verilator --binary --timing --assert -j "${PNF_BUILD_JOBS:-6}" ${PNF_COVERAGE:-} \
    --output-split 20000 --output-split-cfuncs 2000 --output-groups 64 \
    --timescale 1ns/1ps --x-assign unique --x-initial unique \
    -Wno-fatal -Wno-lint -Wno-style \
    -MAKEFLAGS "OPT_FAST=${PNF_OPT_FAST:--O1}" \
    --Mdir "$build/obj" -o tb_top --top-module tb_top \
    "$root/dv/tb/pnf_chip_cover.vlt" \
    -f "$rtl_f" \
    -f "$chk_f" \
    -I"$root/dv/tests" \
    "$root/dv/models/pnf_host_mem_pkg.sv" \
    "$root/dv/models/pnf_nand_model_pkg.sv" \
    "$root/dv/refmodel/pnf_ref_pkg.sv" \
    "$root/dv/tests/pnf_top_regs_pkg.sv" \
    "$root/dv/tb/pnf_ldpc_job_pkg.sv" \
    "${ldpc[@]}" \
    "${soft[@]}" \
    "$root/dv/models/pnf_axi_mem_model.sv" \
    "$root/dv/models/pnf_axil_master.sv" \
    "$root/dv/models/pnf_phy_model.sv" \
    "$root/dv/tb/pnf_port_skew.sv" \
    "${covers[@]}" \
    "$root/dv/tests/pnf_top_test.sv" \
    "$root/dv/tb/tb_top.sv" > "$log" 2>&1
  if [ $? -ne 0 ]; then
    grep -E "%Error" "$log" | head -20
    echo "build failed, see $log"
    echo "0 passed, ${#selected[@]} failed"
    exit 1
  fi
  echo "$stamp" > "$build/obj/stamp"
fi
if [ "$mode" = build-only ]; then
  echo "build of tb_top done"
  exit 0
fi

# A test of the default suite gets 15 minutes of wall-clock time, so that three rounds of eight
# tests fit in the suite runner's hour: a test gets a second for every 300 clocks of its watchdog,
# from 900 to 2,400, a long run a second for every 200. The cycle watchdog is the test's own limit.
run_one() {
  local label=$1 seed=$2 watchdog=$3 extra=${4:-}
  local name=${label%%@*}
  local log="$build/$label.log" limit=$((watchdog / 300)) coverage="$build/$label.dat"
  [ "$limit" -lt 900 ] && limit=900
  [ "$limit" -gt 2400 ] && limit=2400
  if [ "$mode" = long ]; then
    log="$build/$label.$seed.log"
    coverage="$build/$label.$seed.dat"
    limit=$((watchdog / 200))
  fi
  # a build with unit netlists runs slower, so PNF_TIME_SCALE multiplies the limit
  limit=$((limit * ${PNF_TIME_SCALE:-1}))
  local dump="${log%.log}"
  if [ "${name#soft_}" != "$name" ] && [ "$soft_cases" != ok ]; then
    echo "FAIL $label (seed $seed), the soft patterns differ from the bit-exact model, see $build/soft_cases.log"
    return
  fi
  rm -f "$dump.ldpc_jobs" "$dump.ldpc_programs" "$dump.ldpc_check"
  timeout "$limit" "$build/obj/tb_top" +TEST="$name" +WATCHDOG="$watchdog" \
    +verilator+seed+"$seed" +verilator+rand+reset+2 \
    +verilator+error+limit+1000 +verilator+coverage+file+"$coverage" +OUTDIR="$build" +LDPC_DUMP="$dump" \
    $extra > "$log" 2>&1
  if grep -q "^TEST $name PASS" "$log" && ! grep -q "%Error" "$log"; then
    # every ldpc decoder job and programmed ldpc page against the bit-exact model
    if [ -e "$dump.ldpc_jobs" ] || [ -e "$dump.ldpc_programs" ] || [ "${name#ldpc_}" != "$name" ]; then
      if python3 dv/tests/ldpc_jobs_check.py "$dump" > "$dump.ldpc_check" 2>&1; then
        echo "PASS $label (seed $seed)"
      else
        echo "FAIL $label (seed $seed), LDPC jobs differ from the model, see $dump.ldpc_check"
      fi
      return
    fi
    echo "PASS $label (seed $seed)"
  else
    echo "FAIL $label (seed $seed), see $log"
  fi
}
export -f run_one

# the slot patterns of the soft tests are checked against the bit-exact model first
soft_cases=ok
if printf '%s\n' "${selected[@]}" | grep -q "^soft_"; then
  python3 dv/tests/soft_cases.py > "$build/soft_cases.log" 2>&1 || soft_cases=failed
  grep "^SOFT_CASE" "$build/soft_cases.log"
fi
export build mode soft_cases

# Tests start longest first, by their wall-clock times in the last CI run, so that no long test
# starts in the last round. Tests not named here start last, in the order of the suite.
longest_first="pair_faults ldpc_erased_load ldpc_throughput suspend tag_exhaust random suspend_sweep
throughput pairs commit soft_stop_info closure_picks ldpc_mixed soft_ld2 all_features die_reset
fair_pick commit_cost abort throughput_latency ldpc_wrong_code soft_ld3 commit_tables
soft_three_channels recovery ldpc_main_path ecc_miscorrect main_path soft_recover ecc_levels
soft_pair ldpc_retry suspend_chain closure_epochs ce_enable reset suspend_retry_mate review
port_timing soft_timeout_step soft_partial soft_offline soft_commit lun_failed soft_len
soft_reset_step owed_restore soft_ld1 erase_block_read timeout_retry trr_twb bypass_limit status
outstanding_bursts restore_intake timeout_poll invalid_pointers smoke"
ordered=()
for name in $longest_first; do
  for entry in "${selected[@]}"; do
    [ "${entry%% *}" = "$name" ] && ordered+=("$entry")
  done
done
for entry in "${selected[@]}"; do
  case " $(echo $longest_first) " in
    *" ${entry%% *} "*) ;;
    *) ordered+=("$entry") ;;
  esac
done
results=$(printf '%s\n' "${ordered[@]}" | xargs -P 8 -L 1 bash -c 'run_one $0 $1 $2 $3')
echo "$results" | sort
for entry in "${selected[@]}"; do
  read -r name seed _ <<< "$entry"
  log="$build/$name.log"
  [ "$mode" = long ] && log="$build/$name.$seed.log"
  grep -E "^(THROUGHPUT|TAIL|SUSPEND_LATENCY|COMMIT_COST|OUTSTANDING|SOFT_LATENCY)" "$log" 2>/dev/null
  grep -E "^LDPC_JOBS" "${log%.log}.ldpc_check" 2>/dev/null
done

passed=$(echo "$results" | grep -c "^PASS")
failed=$(echo "$results" | grep -c "^FAIL")
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
