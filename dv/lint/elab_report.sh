#!/usr/bin/env bash
# Elaboration report from the Yosys log
set -u
dir=$1
log=$dir/yosys.log

if [ ! -s "$log" ] || ! grep -q 'End of script' "$log"; then
  echo "[elab] FAIL: Yosys did not finish, see $log"
  grep -m5 -iE 'error' "$log" 2>/dev/null
  exit 1
fi
if ! grep -q 'Found and reported' "$log"; then
  echo "[elab] FAIL: no check report in $log"
  exit 1
fi

problems=$(grep 'Found and reported' "$log" | tail -n1 | awk '{print $4}')
latches=$(grep -c 'Latch inferred' "$log")
loops=$(grep -c 'found logic loop' "$log")
drivers=$(grep -c 'multiple conflicting drivers' "$log")
undriven=$(grep -cE 'is used but has no driver' "$log")
echo "[elab] problems $problems: latches $latches, loops $loops, multiple drivers $drivers, undriven $undriven"
if [ "$problems" != 0 ] || [ "$latches" != 0 ]; then
  grep -E 'Latch inferred|found logic loop|conflicting drivers|has no driver|Warning' "$log" | head -30
  echo "[elab] FAIL"
  exit 1
fi
echo "[elab] PASS"
