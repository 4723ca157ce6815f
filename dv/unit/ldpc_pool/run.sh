#!/bin/sh
# usage: run.sh <build folder> [pool_8ch_4dec] [pool_4ch_2dec]
# the pool with its decoders in both geometries, on jobs and outcomes of the reference model,
# or in the geometries named after the build folder
set -e
build=${1:?build folder}
shift
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
mkdir -p "$build"

for name in "$@"; do
  case $name in
    pool_8ch_4dec | pool_4ch_2dec) ;;
    *)
      echo "unknown test: $name"
      exit 2
      ;;
  esac
done
selected="$*"

ref="$root/dv/refmodel/pnf_ldpc_ref.py"

# corrected, clean, failing at a low limit, at the design load, and soft decode jobs
python3 "$ref" jobs "$build/jobs_36.txt" --count 24 --errors 36 --magnitude 4 --limit 10 --seed 21 &&
  python3 "$ref" jobs "$build/jobs_0.txt" --count 6 --errors 0 --magnitude 5 --limit 10 --seed 22 &&
  python3 "$ref" jobs "$build/jobs_90.txt" --count 6 --errors 90 --magnitude 3 --limit 4 --seed 23 &&
  python3 "$ref" jobs "$build/jobs_10.txt" --count 12 --errors 10 --magnitude 7 --limit 63 --seed 24 &&
  python3 "$here/soft_vectors.py" "$build/soft_vectors.txt" 12 25 || {
  echo "reference model jobs failed"
  echo "0 passed, 1 failed"
  exit 1
}
cat "$build/jobs_36.txt" "$build/jobs_0.txt" "$build/jobs_90.txt" "$build/jobs_10.txt" > "$build/jobs.txt"
python3 "$ref" decode "$build/jobs.txt" "$build/results.txt" &&
  python3 "$here/vectors.py" "$build/jobs.txt" "$build/results.txt" "$build/vectors.txt" || {
  echo "reference model decode failed"
  echo "0 passed, 1 failed"
  exit 1
}

# the pool's files and the decoder core's, as the ring file list gives them
files=$(grep -E '^rtl/(common/pnf_(pkg|ram_[a-z0-9_]+)|ldpc/|dmover/pnf_dmover_(pkg|fifo))' "${PNF_RTL_F:-$root/rtl/pnf_ring.f}" | grep -v pnf_ldpc_enc | sed "s|^|$root/|")

. "$root/dv/unit/count_log.sh"
passed=0
failed=0
for geometry in "8 4" "4 2"; do
  set -- $geometry
  name=pool_${1}ch_${2}dec
  case " ${selected:-$name} " in
    *" $name "*) ;;
    *) continue ;;
  esac
  verilator --binary --timing --assert ${PNF_COVERAGE:-} -Wno-fatal -Wno-lint -Wno-style \
    -j "${PNF_BUILD_JOBS:-2}" --output-groups 0 --output-split-cfuncs 2000 \
    -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0" \
    --top-module tb_pnf_ldpc_pool -GNUM_CH="$1" -GNUM_DEC="$2" -I"$root/dv/unit" \
    -Mdir "$build/$name" -o tb \
    $files "$root/rtl/ldpc/pnf_ldpc_dec_pool_chk.sv" \
    "$here/tb_pnf_ldpc_pool.sv" > "$build/$name.build.log" 2>&1 || {
    grep -m 20 "%Error" "$build/$name.build.log"
    echo "FAIL $name: the build failed"
    failed=$((failed + 1))
    continue
  }
  "$build/$name/tb" +seed=1 +vectors="$build/vectors.txt" +soft_vectors="$build/soft_vectors.txt" \
    +verilator+coverage+file+"$build/$name.dat" > "$build/$name.log" 2>&1 || true
  grep -E "^(PASS|FAIL)|^jobs " "$build/$name.log" || true
  count_log "$build/$name.log"
done
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
