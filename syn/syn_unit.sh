#!/usr/bin/env bash
# usage: syn/syn_unit.sh TOP FILE...
# SYN_DIR sets the build folder (default /tmp/syn_unit/TOP), CLOCK_PS the clock period (default 3125)
set -euo pipefail

if [ "$#" -lt 2 ]; then
  echo "usage: $0 TOP FILE..." >&2
  exit 2
fi

top=$1
shift
build=${SYN_DIR:-/tmp/syn_unit/$top}
period=${CLOCK_PS:-3125}
lib_dir=${FLOW_HOME:?FLOW_HOME must point at OpenROAD-flow-scripts}/platforms/asap7/lib/NLDM
export TMPDIR=${TMPDIR:-/tmp}
mkdir -p "$build"

# slow corner, RVT
libs=()
for name in AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 SIMPLE_RVT_SS_nldm_211120; do
  gunzip -c "$lib_dir/asap7sc7p5t_$name.lib.gz" >"$build/$name.lib"
  libs+=("$build/$name.lib")
done
seq_lib=$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
libs+=("$seq_lib")

files=()
for file in "$@"; do
  files+=("$(realpath "$file")")
done

abc_libs=""
stat_libs=""
for lib in "${libs[@]}"; do
  abc_libs+=" -liberty $lib"
  stat_libs+=" -liberty $lib"
done
dont_use="-dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*"

read_libs=""
for lib in "${libs[@]}"; do
  read_libs+="read_liberty -lib $lib"$'\n'
done

# the constraints make abc buffer high fanout nets and size cells
cat >"$build/abc.constr" <<CONSTR
set_driving_cell BUFx2_ASAP7_75t_R
set_load 4.0
CONSTR

cat >"$build/synth.ys" <<YS
$read_libs
read_slang ${files[*]} --top $top
hierarchy -check -top $top
synth -top $top -flatten -noabc
dfflibmap -liberty $seq_lib $dont_use
abc -D $period -constr $build/abc.constr$abc_libs $dont_use
opt_clean -purge
check -assert
tee -o $build/stat.txt stat$stat_libs
write_verilog -noattr $build/$top.v
YS
yosys -q -l "$build/yosys.log" -s "$build/synth.ys" >/dev/null
grep -E "cells$|Chip area" "$build/stat.txt" | head -n 4

# timing before placement, data pins only, ideal clock and no wire load
if command -v sta >/dev/null 2>&1; then
  {
    for lib in "${libs[@]}"; do
      echo "read_liberty $lib"
    done
    echo "read_verilog $build/$top.v"
    echo "link_design $top"
    echo "create_clock -name clk -period $period [get_ports clk]"
    echo "set_input_delay 0 -clock clk [delete_from_list [all_inputs] [get_ports {clk rst_n}]]"
    echo "set_output_delay 0 -clock clk [all_outputs]"
    echo "set_false_path -from [get_ports rst_n]"
    echo "report_checks -path_delay max -digits 1"
    echo "report_wns -digits 1"
    echo "exit"
  } >"$build/sta.tcl"
  sta -no_init -exit "$build/sta.tcl" >"$build/sta.txt" 2>&1 || true
  grep -E "^wns|slack" "$build/sta.txt" | tail -n 2
else
  echo "timing not run: sta not found"
fi
