#!/usr/bin/env bash
# usage: dv/unit/sched/run.sh [build folder] [test ...]
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
out=${1:-build/sched}
shift || true
mkdir -p "$out"

# Verilator inlines every test task into one coroutine of about 75,000 lines of C++, which gcc
# takes minutes to compile at -Os or -O1, so the bench is compiled at -O0.
verilator --binary --timing --assert ${PNF_COVERAGE:-} -Wno-fatal -Wno-lint -Wno-style -O1 \
  -j "${PNF_BUILD_JOBS:-2}" --output-groups 0 --output-split-cfuncs 2000 \
  -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0" \
  --top-module tb_sched -Mdir "$out/obj" -o tb_sched \
  -I"$here" \
  "$root/rtl/common/pnf_pkg.sv" \
  "$root/rtl/common/pnf_seq_default_pkg.sv" \
  "$root/rtl/common/pnf_ram_1r1w.sv" \
  "$root/rtl/sched/pnf_sched_pkg.sv" \
  "$root/rtl/sched/pnf_sched_rr.sv" \
  "$root/rtl/sched/pnf_sched_table.sv" \
  "$root/rtl/sched/pnf_sched_event.sv" \
  "$root/rtl/sched/pnf_sched_pick.sv" \
  "$root/rtl/sched/pnf_sched_lun.sv" \
  "$root/rtl/sched/pnf_sched_chan.sv" \
  "$root/rtl/sched/pnf_sched_commit.sv" \
  "$root/rtl/sched/pnf_sched_retire.sv" \
  "$root/rtl/sched/pnf_sched.sv" \
  "$root/rtl/sched/pnf_sched_chk.sv" \
  "$root/rtl/sched/pnf_sched_order_chk.sv" \
  "$root/rtl/sched/pnf_sched_progress_chk.sv" \
  "$here/tb_sched.sv" > "$out/build.log" 2>&1 || { cat "$out/build.log"; echo "build failed"; exit 2; }

tests="dr1_back_to_back dr1_retire_same_clock read_bypass no_bypass_same_block bypass_limit
target_scope_hold die_reset_at_once abort_stale_link epoch_latched timeout_reset_failed
op_waits_assign final_before_dout scope_failed_mate staged_failed_lun host_error
dr5_suspend_cap suspend_limit_third dr6_suspend_finds_done reset_while_parked
retry_steps r1_parked_retry r1_both_luns_fail retry_mate_busy r5_reset_in_retry r6_epoch_scope
sweep_offline_clear fair_pick suspend_next_buffer reads_beside_erase reset_between_steps suspend_meets_end
mp_erase_pair mp_pair_abort mp_pair_timeout mp_pair_suspend mp_read_pair mp_program_pair mp_pair_half_fails
mp_pair_staged_abort mp_pair_one_buffer final_before_restore restore_reset_commit restore_after_timeout
restore_mate_suspend retry_lun_scope_suspend retry_wait_suspend intake_during_restore pair_suspend_meets_end cr2_event_after_commit assign_wait_long
cr1_mate_commits cr2_suspend_write cr2_final_write cr3_offline_sweep cr5_epoch_between cancelled_pick
soft_after_retry soft_no_retry soft_grant_delayed soft_ce_mates_wait soft_pair_both soft_reset_waiting
soft_timeout_waiting soft_reset_in_step soft_commit_step2 soft_withdraw_race"

# name, log suffix and plusargs of every run; four runs at a time
runs=$(for t in $tests; do echo "$t - -"; done
  for s in 1 2 3 4; do echo "random _$s +SEED=$s"; done
  for s in 1 2 3; do echo "random_suspend _$s +SEED=$s"; done
  for s in 1 2; do echo "random_mp _$s +SEED=$s"; done
  for s in 1 2 3; do echo "random_mp_all _$s +SEED=$s"; done)

# runs named on the command line alone, by log name (random_2, epoch_latched)
if [ $# -gt 0 ]; then
  selected=""
  for name in "$@"; do
    entry=$(echo "$runs" | awk -v name="$name" '{suffix = ($2 == "-") ? "" : $2} $1 suffix == name')
    if [ -z "$entry" ]; then
      echo "unknown test: $name"
      exit 2
    fi
    selected+="$entry"$'\n'
  done
  runs=${selected%$'\n'}
fi

one() {
  local suffix=$2 args=$3
  [ "$suffix" = "-" ] && suffix=""
  [ "$args" = "-" ] && args=""
  local log="$out/$1$suffix.log"
  "$out/obj/tb_sched" +TEST="$1" $args +verilator+coverage+file+"$out/$1$suffix.dat" > "$log" 2>&1
  if grep -q "^PASS" "$log" && ! grep -q -E "^(ERROR|FAIL|%Error)|Assertion failed" "$log"; then
    echo "PASS $1$suffix"
  else
    echo "FAIL $1$suffix (see $log)"
  fi
}
export out
export -f one
results=$(echo "$runs" | xargs -P 4 -L 1 bash -c 'one "$@"' _)
echo "$results"
passed=$(echo "$results" | grep -c "^PASS")
failed=$(echo "$results" | grep -c "^FAIL")
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
