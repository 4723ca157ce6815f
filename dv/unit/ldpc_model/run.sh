#!/bin/sh
# usage: run.sh [build folder] [long]
build=${1:-build/ldpc_model}
mode=${2:-default}
root=$(cd "$(dirname "$0")/../../.." && pwd)
model="$root/dv/refmodel/pnf_ldpc_ref.py"
mkdir -p "$build"

passed=0
failed=0
pass() {
  echo "PASS $1"
  passed=$((passed + 1))
}
fail() {
  echo "FAIL $1 (see $build/$1.log)"
  failed=$((failed + 1))
}
step() {
  name=$1
  shift
  if python3 "$model" "$@" > "$build/$name.log" 2>&1; then
    pass "$name"
  else
    fail "$name"
  fi
  cat "$build/$name.log"
}

if [ "$mode" = long ]; then
  step agreement agree --slots 1000 --seed 1
  step soft_agreement agree --soft --slots 1000 --seed 1
  step sizing sizing --slots 2000 --seed 1
  step magnitudes sizing --slots 600 --seed 9 --loads 36 54 --magnitudes 1 2 3 4 5 6 7
else
  # the self-checks report one line each
  status=0
  python3 "$model" check > "$build/checks.log" 2>&1 || status=$?
  grep -E "^(PASS|FAIL) " "$build/checks.log"
  passed=$((passed + $(grep -c "^PASS " "$build/checks.log")))
  failed=$((failed + $(grep -c "^FAIL " "$build/checks.log")))
  if [ "$status" -ne 0 ] && ! grep -q "^FAIL " "$build/checks.log"; then
    fail checks
  fi

  step agreement agree --slots 100 --seed 2
  step soft_agreement agree --soft --slots 100 --seed 2

  # job file round trip through the command line, as a testbench uses it
  python3 "$model" jobs "$build/jobs.txt" --count 8 --errors 36 --seed 4 > "$build/command_line.log" 2>&1 &&
    python3 "$model" decode "$build/jobs.txt" "$build/results.txt" >> "$build/command_line.log" 2>&1
  if [ "$(grep -c '^ok ' "$build/results.txt" 2> /dev/null)" = 8 ]; then
    pass command_line
  else
    fail command_line
  fi

  # soft jobs of six strobes, each written as words 0 to 32
  python3 "$model" softjobs "$build/soft_jobs.txt" --count 8 --errors 40 --seed 4 > "$build/soft_command_line.log" 2>&1 &&
    python3 "$model" decode "$build/soft_jobs.txt" "$build/soft_results.txt" >> "$build/soft_command_line.log" 2>&1
  if [ "$(grep -c '^ok [0-9]* [0-9]* 1ffffffff ' "$build/soft_results.txt" 2> /dev/null)" = 8 ]; then
    pass soft_command_line
  else
    fail soft_command_line
  fi
fi

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
