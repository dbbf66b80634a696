#!/usr/bin/env bash
# Equivalence proof of a surviving mutant
# Usage: dv/mutants/prove.sh <id> <module> <depth> [reset port]
# Builds a miter of the module and its mutated copy (made by run.sh) and proves by temporal
# induction that the outputs never differ after <depth> cycles.
set -u
cd "$(dirname "$0")/../.."
id=$1
top=$2
depth=$3
reset=${4:-}
out=${BUILD:-build}/mutants
copy=$out/$id/rtl
[ -d "$copy" ] || { echo "[prove] FAIL: $copy is missing, run dv/mutants/run.sh first"; exit 1; }
script=$out/$id/prove.ys
read_design() {
  echo "read_slang --allow-toplevel-iface-ports -F $1/l1c.f --top $top"
  echo "hierarchy -top $top"
  echo "proc; flatten; opt_clean; memory_map; opt -fast"
  echo "rename $top $2"
  echo "design -stash $2"
}
{
  read_design rtl gold
  read_design "$copy" gate
  echo "design -copy-from gold -as gold gold"
  echo "design -copy-from gate -as gate gate"
  echo "miter -equiv -flatten -make_outputs -ignore_gold_x gold gate miter"
  echo "hierarchy -top miter"
  echo "opt -fast"
  set_reset=""
  [ -n "$reset" ] && set_reset="-set-at 1 in_$reset 0"
  echo "sat -verify -prove trigger 0 -tempinduct -seq $depth $set_reset -maxsteps 40 miter"
} > "$script"
echo "[prove] mutant $id in $top, depth $depth"
if TMPDIR=/tmp yosys -q -l "$out/$id/prove.log" "$script" > /dev/null 2>&1; then
  echo "[prove] mutant $id PROVED equivalent"
else
  echo "[prove] mutant $id NOT proved, see $out/$id/prove.log"
  exit 1
fi
