#!/usr/bin/env bash
# verilator -Wall and slang on one build, or with --format the layout of every rtl file
set -euo pipefail

if [ "${1:-}" = "--format" ]; then
  command -v verible-verilog-format > /dev/null || {
    echo "lint: verible-verilog-format is not on PATH, so the rtl layout cannot be checked"
    exit 1
  }

  # the formatter exits 0 on a file it cannot parse, so anything it prints is a failure too
  unformatted=0
  for file in $(find rtl -name '*.sv' | sort); do
    if ! report=$(verible-verilog-format --flagfile=scripts/verible_format.flags --verify "$file" 2>&1 > /dev/null) ||
      [ -n "$report" ]; then
      echo "${report:-$file: formatter failed}"
      unformatted=$((unformatted + 1))
    fi
  done
  if [ "$unformatted" -ne 0 ]; then
    echo "lint: verible-verilog-format would change or cannot read $unformatted rtl files, run make format"
    exit 1
  fi
  echo "lint: verible-verilog-format leaves every rtl file unchanged"
  exit 0
fi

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
