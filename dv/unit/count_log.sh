# adds the counts of one run's log to passed and failed; a log without a count line is one
# failure, and a failed assertion is one more
count_log() {
  p=$(sed -n 's/^\([0-9]*\) passed, \([0-9]*\) failed$/\1/p' "$1")
  f=$(sed -n 's/^\([0-9]*\) passed, \([0-9]*\) failed$/\2/p' "$1")
  if [ -z "$p" ]; then
    tail -5 "$1"
    p=0
    f=1
  fi
  if grep -q "Assertion failed" "$1"; then
    grep -m 3 "Assertion failed" "$1"
    f=$((f + 1))
  fi
  passed=$((passed + p))
  failed=$((failed + f))
}
