#!/usr/bin/env bash
# usage: syn/syn_top.sh BUILD [FILELIST] [MODULE]
# MODULE is pnf_ring_top (default), pnf_stream_top or one unit with its own parts, such as
# pnf_sched; the stream top's units are synthesized with the stream build's parameters.
# SYN_JOBS sets how many modules are synthesized at once (default 1), SYN_TIMEOUT the wall-clock
# limit of one synthesis in seconds (default 5400), SYN_REUSE=1 keeps every module that already
# has a timed result in BUILD.
set -euo pipefail

if [ "$#" -lt 1 ]; then
  echo "usage: $0 BUILD [FILELIST] [MODULE]" >&2
  exit 2
fi

here=$(cd "$(dirname "$0")" && pwd)
build=$(realpath -m "$1")
filelist=$(realpath "${2:-$here/../rtl/pnf_ring.f}")
goal=${3:-pnf_ring_top}
jobs=${SYN_JOBS:-1}
limit=${SYN_TIMEOUT:-5400}
mkdir -p "$build"

# parts synthesized on their own and read as black boxes by their parent
declare -A parts
parts[pnf_ring_top]="pnf_cfg pnf_sched pnf_chan pnf_fe pnf_cmpl pnf_rrm pnf_axi_master pnf_ring_if pnf_dmover pnf_bch_enc_pool pnf_bch_dec pnf_ldpc_dec pnf_ldpc_soft"
parts[pnf_stream_top]="pnf_cfg pnf_sched pnf_chan pnf_fe pnf_cmpl pnf_rrm pnf_stream_if pnf_dmover pnf_bch_enc_pool pnf_bch_dec pnf_ldpc_dec pnf_ldpc_soft"
parts[pnf_sched]="pnf_sched_table pnf_sched_lun pnf_sched_chan pnf_sched_pick pnf_sched_event"

# parameters of each part as its parent sets them, where they differ from the defaults
declare -A params
if [ "$goal" = pnf_stream_top ]; then
  package=$(dirname "$filelist")/common/pnf_pkg.sv
  stream_value() {
    sed -n "s/^ *localparam int unsigned STREAM_$1 = \([0-9]*\);.*/\1/p" "$package"
  }
  channels="NUM_CH=$(stream_value NUM_CH)"
  ces="NUM_CE=$(stream_value NUM_CE)"
  for module in pnf_cfg pnf_fe pnf_sched; do
    params[$module]="$channels $ces"
  done
  for module in pnf_rrm pnf_cmpl pnf_bch_enc_pool pnf_sched_table pnf_sched_pick pnf_sched_event; do
    params[$module]="$channels"
  done
  params[pnf_chan]="$ces"
  params[pnf_dmover]="$channels HOST_STREAM=1"
  params[pnf_ldpc_soft]="$channels NUM_DECODERS=$(stream_value NUM_DEC)"
  # half of the scheduler's LUN slots are disabled with four CEs, so the LUN logic is synthesized
  # inside the scheduler, where the disabled slots are optimized away
  parts[pnf_sched]="pnf_sched_table pnf_sched_chan pnf_sched_pick pnf_sched_event"
fi

# the entry table is mapped with the fast abc script, because the default script did not finish
# it within an hour
fast_abc=" pnf_sched_table "

# modules in build order, parts before their parent
order=()
leaves=()
visit() {
  local module=$1 part
  for part in ${parts[$module]:-}; do
    visit "$part"
  done
  if [ -n "${parts[$module]:-}" ]; then
    order+=("$module")
  else
    leaves+=("$module")
  fi
}
visit "$goal"

# netlists below a module, its own last
netlists_of() {
  local module=$1 part
  for part in ${parts[$module]:-}; do
    netlists_of "$part"
  done
  echo "$build/$module/$module.v"
}

done_before() {
  [ "${SYN_REUSE:-0}" = 1 ] && grep -q "^wns_ps:" "$build/$1/summary.txt" 2>/dev/null
}

synth_one() {
  local module=$1
  if done_before "$module"; then
    echo "$module: kept from an earlier run"
    return 0
  fi
  local blackboxes=${parts[$module]:-} netlists=""
  if [ -n "$blackboxes" ]; then
    local part
    for part in $blackboxes; do
      netlists+=" $(netlists_of "$part" | tr '\n' ' ')"
    done
  fi
  local fast=0
  case $fast_abc in *" $module "*) fast=1 ;; esac
  if ! SYN_PARAMS="${params[$module]:-}" SYN_ABC_FAST=$fast SYN_BLACKBOX="$blackboxes" SYN_NETLISTS="$netlists" SYN_DIR="$build/$module" \
    timeout "$limit" "$here/syn_unit.sh" "$module" "$filelist" >"$build/$module.log" 2>&1; then
    tail -n 5 "$build/$module.log"
    echo "$module: synthesis or timing failed or passed ${limit} s, see $build/$module.log"
    return 1
  fi
  echo "$module: $(grep -E '^(cells|wns_ps|hold_ps):' "$build/$module/summary.txt" | tr '\n' ' ')"
}
export -f synth_one done_before netlists_of
export build filelist here limit fast_abc

status=0
tables=$(declare -p parts params)
printf '%s\n' "${leaves[@]}" | xargs -P "$jobs" -I MODULE bash -c "$tables; synth_one MODULE" || status=1
if [ "$status" -ne 0 ]; then
  echo "synth: a part failed, so ${order[*]} were not synthesized"
  exit 1
fi
for module in "${order[@]}"; do
  synth_one "$module" || exit 1
done

# cells, flip-flops and area summed over every instance
totals() {
  local module=$1 part count
  local summary=$build/$module/summary.txt
  local cells flops area instances=0
  cells=$(sed -n 's/^cells: //p' "$summary")
  flops=$(sed -n 's/^flops: //p' "$summary")
  area=$(sed -n 's/^area_um2: //p' "$summary")
  for part in ${parts[$module]:-}; do
    count=$(awk -v part="$part" '$NF == part {print $1; exit}' "$build/$module/stat.txt")
    count=${count:-0}
    instances=$((instances + count))
    read -r part_cells part_flops part_area < <(totals "$part")
    cells=$((cells + count * part_cells))
    flops=$((flops + count * part_flops))
    area=$(awk -v a="$area" -v b="$part_area" -v n="$count" 'BEGIN {printf "%.1f", a + n * b}')
  done
  echo "$((cells - instances)) $flops $area"
}

{
  printf '%-18s %9s %9s %9s %12s %12s %12s\n' module instances cells flops area_um2 setup_ps hold_ps
  for module in "${leaves[@]}" "${order[@]}"; do
    parent=""
    for candidate in "${order[@]}"; do
      case " ${parts[$candidate]} " in *" $module "*) parent=$candidate ;; esac
    done
    count=1
    [ -n "$parent" ] && count=$(awk -v part="$module" '$NF == part {print $1; exit}' "$build/$parent/stat.txt")
    read -r cells flops area < <(totals "$module")
    printf '%-18s %9s %9s %9s %12s %12s %12s\n' "$module" "${count:-0}" "$cells" "$flops" "$area" \
      "$(sed -n 's/^wns_ps: //p' "$build/$module/summary.txt")" \
      "$(sed -n 's/^hold_ps: //p' "$build/$module/summary.txt")"
  done
} | tee "$build/total.txt"
grep -E "^(wns|tns|hold|reg2reg|in2reg|reg2out|in2out)" "$build/$goal/summary.txt"
