#!/bin/sh
# usage: model/run.sh [build folder]
set -e
here=$(cd "$(dirname "$0")" && pwd)
out=${1:-build/model}
threads=${MODEL_THREADS:-8}
mkdir -p "$out"

# name, source, sed script applied to the constants
run() {
  name=$1
  src=$2
  sed "$3" "$here/$src.m" > "$out/$name.m"
  rumur "$out/$name.m" -o "$out/$name.c"
  cc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread
  if timeout 300 "$out/$name" -t "$threads" > "$out/$name.log" 2>&1; then
    echo "$name: $(grep -E 'states, ' "$out/$name.log" | sed 's/^[[:space:]]*//')"
  else
    echo "$name: FAILED, see $out/$name.log"
    grep -A2 'error trace for' "$out/$name.log" | tail -1
    status=1
  fi
}

status=0
run msg_faults sched_msg ''
run msg_three sched_msg 's/^  BUDGET: 2;/  BUDGET: 3;/; s/^  TIMEOUTS: true;/  TIMEOUTS: false;/; s/^  HOST_ERRORS: true;/  HOST_ERRORS: false;/'
run pipe sched_pipe 's/^  BUDGET: 4;/  BUDGET: 3;/'
run pipe_fair sched_pipe 's/^  TARGET: true;/  TARGET: false;/; s/^  ABORTS: true;/  ABORTS: false;/'
exit $status
