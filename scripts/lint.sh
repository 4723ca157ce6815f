#!/usr/bin/env bash
# verilator -Wall and slang on one build
set -euo pipefail

filelist=$1
top=$2
build=$3
mkdir -p "$build"

verilator --lint-only -Wall --top-module "$top" rtl/lint/verilator.vlt -f "$filelist" \
  > "$build/lint_verilator_$top.log" 2>&1 || {
  head -n 60 "$build/lint_verilator_$top.log"
  echo "lint: verilator found problems in $top"
  exit 1
}
if grep -q "%Warning" "$build/lint_verilator_$top.log"; then
  head -n 60 "$build/lint_verilator_$top.log"
  echo "lint: verilator warnings in $top"
  exit 1
fi
echo "lint: verilator clean on $top"

slang --top "$top" -f "$filelist" --error-limit 50 > "$build/lint_slang_$top.log" 2>&1 || {
  tail -n 60 "$build/lint_slang_$top.log"
  echo "lint: slang found errors in $top"
  exit 1
}
if grep -q "warning:" "$build/lint_slang_$top.log"; then
  grep -A3 "warning:" "$build/lint_slang_$top.log" | head -n 60
  echo "lint: slang warnings in $top"
  exit 1
fi
echo "lint: slang clean on $top"
