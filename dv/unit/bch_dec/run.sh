#!/bin/sh
# usage: run.sh [build folder] [long]
set -e
build=${1:-build/bch_dec}
mode=${2:-default}
root=$(cd "$(dirname "$0")/../../.." && pwd)
here="$root/dv/unit/bch_dec"
mkdir -p "$build"

if [ "$mode" = long ]; then
  sets="9:48 1:16 2:16 3:16 4:16 5:16 6:16 7:16 8:16"
  seed=7
else
  sets="9:12 1:9 5:9 2,4,7:6 3,6,8:6"
  seed=1
fi

# galois takes about a second per codeword, so each set of levels gets its own process beside
# the builds. Six cases of a level reach the t + 1 and t + 8 error cases of the generator.
pids=""
for set in $sets; do
  levels=${set%%:*}
  cases=${set##*:}
  first=${levels%%,*}
  python3 "$here/gen_vectors.py" --seed $((seed + first)) --levels "$levels" --cases "$cases" \
    --out "$build/vectors_$first.txt" > "$build/gen_$first.log" 2>&1 &
  pids="$pids $!"
done

# ring and stream geometry
compile() {
  name=$1
  shift
  verilator --binary --timing --assert ${PNF_COVERAGE:-} -Wno-fatal -Wno-lint -Wno-style --unroll-count 4 -j 4 \
    -Mdir "$build/$name" --top-module tb_pnf_bch_dec_pool "$@" \
    "$here/tb.vlt" \
    "$root/rtl/common/pnf_pkg.sv" \
    "$root/rtl/common/pnf_ram_1r1w.sv" \
    "$root/rtl/bch/pnf_bch_gf_pkg.sv" \
    "$root/rtl/bch/pnf_bch_dec_tables_pkg.sv" \
    "$root/rtl/bch/pnf_bch_dec_pkg.sv" \
    "$root/rtl/bch/pnf_bch_dec_syn.sv" \
    "$root/rtl/bch/pnf_bch_dec_bm.sv" \
    "$root/rtl/bch/pnf_bch_dec_chien.sv" \
    "$root/rtl/bch/pnf_bch_dec_fix.sv" \
    "$root/rtl/bch/pnf_bch_dec.sv" \
    "$root/rtl/bch/pnf_bch_dec_pool.sv" \
    "$root/rtl/bch/pnf_bch_dec_chk.sv" \
    "$here/tb_pnf_bch_dec_pool.sv" > "$build/build_$name.log" 2>&1
}
compile ring &
ring_pid=$!
compile stream -GNUM_CH=4 -GNUM_DECODERS=2 &
stream_pid=$!

status=0
for pid in $pids $ring_pid $stream_pid; do
  wait "$pid" || status=1
done
cat "$build"/gen_*.log
if [ $status -ne 0 ]; then
  tail -n 20 "$build"/build_*.log "$build"/gen_*.log
  echo "build failed: testbench or vector generation"
  exit 2
fi

cat "$build"/vectors_*.txt > "$build/vectors.txt"
passed=0
failed=0
for name in ring stream; do
  echo "bch_dec: $name build"
  "$build/$name/Vtb_pnf_bch_dec_pool" +vectors="$build/vectors.txt" +seed=$seed +verilator+coverage+file+"$build/sim_$name.dat" > "$build/sim_$name.log" 2>&1 || true
  grep -v '^- ' "$build/sim_$name.log" | grep -v ' passed, .* failed$' || true
  line=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$build/sim_$name.log" | tail -n 1)
  if [ -z "$line" ]; then
    echo "FAIL bch_dec $name: no result line"
    failed=$((failed + 1))
  else
    passed=$((passed + ${line%% passed*}))
    rest=${line#*passed, }
    failed=$((failed + ${rest%% failed*}))
  fi
done
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
