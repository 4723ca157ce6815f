#!/usr/bin/env bash
# usage: dv/plant_epoch.sh [build folder]
# Runs the commit test with +PLANT_EPOCH, which flips the epoch that channel 6's PHY model sees in
# the middle of a data-out, and passes only when the epoch checks of the PHY and NAND models fail it.
set -u

root=$(cd "$(dirname "$0")/.." && pwd)
build=${1:-build/top}
bash "$root/dv/run_top.sh" --build-only "$build" || exit 1

log="$build/plant_epoch.log"
timeout 3600 "$build/obj/tb_top" +TEST=commit +WATCHDOG=600000 +PLANT_EPOCH=40000 \
  +verilator+seed+7 +verilator+rand+reset+2 +verilator+error+limit+1000 > "$log" 2>&1
if grep -q "^TEST commit PASS" "$log"; then
  echo "FAIL plant_epoch: the commit test passed with a planted epoch change"
  exit 1
fi
# the run stops at the error limit, so the epoch errors of the models are taken as they are reported
if grep -Eq "ch6 phy at [0-9]+: .* carries epoch [0-9]+ inside a sequence of epoch" "$log" \
    && grep -Eq "ch6\.ce[0-9]: .* carries epoch [0-9]+, its op started in epoch" "$log"; then
  grep -m 2 -E "carries epoch" "$log"
  echo "PASS plant_epoch: the planted epoch change was caught"
  exit 0
fi
echo "FAIL plant_epoch: the commit test did not fail on the epoch checks, see $log"
exit 1
