#!/usr/bin/env bash
# usage: dv/formal/run.sh [build folder], with FORMAL_TASKS to run other tasks than those of make formal
# every task must end PASS; a failed, undecided or missing run counts as a failure
root=$(cd "$(dirname "$0")/../.." && pwd)
out=${1:-build/formal}
jobs=${FORMAL_JOBS:-2}
export TMPDIR=/tmp

tasks=${FORMAL_TASKS:-"sched_whole:dispatch sched_table:prove sched_table:cover sched_whole:retire sched_whole:pick sched_whole:live sched_whole:cover
sched_wide:bounded sched_wide:cover cfg_epoch:banks cfg_epoch:transfers cfg_epoch:cover
ldpc_soft_grant:prove ldpc_soft_grant:cover"}

for tool in sby yosys yosys-abc yices-smt2; do
  if ! command -v "$tool" > /dev/null; then
    echo "missing tool: $tool"
    echo "0 passed, $(echo $tasks | wc -w) failed"
    exit 1
  fi
done

one() {
  local file=${1%%:*} task=${1##*:}
  local dir="$out/${file}_$task"
  local begin=$(date +%s)
  # an hour of wall-clock time per task, because the dispatch proof took 30 minutes beside the
  # other CI steps on a loaded machine
  (cd "$root" && timeout 3600 sby -f -d "$dir" "dv/formal/$file.sby" "$task") > "$dir.log" 2>&1
  local verdict
  verdict=$(awk '{print $1; exit}' "$dir/status" 2> /dev/null)
  if [ "$verdict" = "PASS" ]; then
    echo "PASS $file $task ($(($(date +%s) - begin)) s)"
  else
    echo "FAIL $file $task: ${verdict:-no result} (see $dir.log)"
  fi
}
case $out in
  /*) ;;
  *) out="$PWD/$out" ;;
esac
mkdir -p "$out"
export root out
export -f one

results=$(printf '%s\n' $tasks | xargs -P "$jobs" -I{} bash -c 'one "$1"' _ {})
echo "$results"
passed=$(grep -c "^PASS" <<< "$results")
failed=$(grep -c "^FAIL" <<< "$results")
echo "formal: $passed passed, $failed failed"
[ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]
