#!/usr/bin/env bash
# Bottom-up synthesis of the top
#
# Usage: top.sh UNIT...

set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
work=$root/build/syn/l1c_top
: "${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow}"
mkdir -p "$work"

if [[ ! -x /usr/bin/time ]]; then
  echo "top.sh: FAIL, /usr/bin/time is missing" >&2
  exit 1
fi
steps=$work/steps.txt
: >"$steps"

# Run one step under /usr/bin/time and keep its wall time and peak memory
measured() {
  local name=$1
  shift
  local stamp=$work/$name.time
  local status=0
  /usr/bin/time -q -f "%e s, %M KB" -o "$stamp" "$@" || status=$?
  if ((status != 0)); then
    echo "top.sh: step $name ended with status $status" >&2
    return "$status"
  fi
  echo "$name: $(cat "$stamp")" | tee -a "$steps" >&2
}

unit_netlist() {
  echo "$root/build/syn/$1/results/asap7/$1/base/1_2_yosys.v"
}

# Copy a unit result from another checkout whose inputs hash the same
copy_unit() {
  local unit=$1
  local want=$2
  local source=$SYN_REUSE_FROM/build/syn/$unit
  local netlist=$source/results/asap7/$unit/base/1_2_yosys.v
  [[ -f $netlist && -f $source/report.txt ]] || return 1
  [[ $("$root/syn/synth.sh" hash "$unit" "$SYN_REUSE_FROM") == "$want" ]] || return 1

  # Refuse a netlist older than any of its inputs there
  local file
  for file in $("$root/syn/flist.sh" "$SYN_REUSE_FROM/rtl/l1c.f" "$unit") \
    "$SYN_REUSE_FROM/syn/config.mk" "$SYN_REUSE_FROM/syn/constraints.sdc"; do
    [[ $netlist -nt $file ]] || return 1
  done

  rm -rf "$root/build/syn/$unit"
  mkdir -p "$root/build/syn/$unit"
  cp -r "$source/results" "$source/logs" "$source/reports" "$source/report.txt" \
    "$root/build/syn/$unit/"
  echo "$want" >"$root/build/syn/$unit/inputs.sha256"
}

# Synthesize every unit whose netlist is missing or stale
for unit in "$@"; do
  want=$("$root/syn/synth.sh" hash "$unit")
  have=$(cat "$root/build/syn/$unit/inputs.sha256" 2>/dev/null || true)
  if [[ $have == "$want" && -f $(unit_netlist "$unit") && -f $root/build/syn/$unit/report.txt ]]; then
    echo "top.sh: $unit is up to date"
    echo "synth $unit: reused" >>"$steps"
  elif [[ -n ${SYN_REUSE_FROM:-} ]] && copy_unit "$unit" "$want"; then
    echo "top.sh: $unit copied from $SYN_REUSE_FROM, same inputs"
    echo "synth $unit: copied" >>"$steps"
  else
    # Go on past a unit that misses timing, so that the top is still linked and timed
    status=0
    measured "synth_$unit" "$root/syn/synth.sh" synth "$unit" || status=$?
    if ((status != 0 && status != 2)); then
      exit 1
    fi
  fi
done

# Collect the units that miss timing, reused ones included
missed=()
for unit in "$@"; do
  unit_slack=$(sed -nE 's/^worst setup slack: (-?[0-9.]+) ps$/\1/p' "$root/build/syn/$unit/report.txt")
  if [[ -z $unit_slack ]]; then
    echo "top.sh: FAIL, no worst setup slack in the report of $unit" >&2
    exit 1
  fi
  if awk -v s="$unit_slack" 'BEGIN { exit !(s < 0) }'; then
    missed+=("$unit")
  fi
done

# Elaborate the top with the units kept as modules
#
# Keeping the hierarchy flattens each interface port into one port per signal,
# named as in the unit runs, so the glue instances match the unit netlists.
echo "top.sh: elaborating the top, log in $work/glue.log"
macro_libs=$(make -s -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
  DESIGN_NAME=l1c_top WORK_HOME="$work/flow" print-ADDITIONAL_LIBS | sed -n 's/^ADDITIONAL_LIBS: //p')
if [[ -z $macro_libs ]]; then
  echo "top.sh: FAIL, the flow config lists no macro libraries" >&2
  exit 1
fi
files=$("$root/syn/flist.sh" "$root/rtl/l1c.f" l1c_top | tr '\n' ' ')
measured glue yosys -l "$work/glue.log" -q -p "
  read_liberty -lib $macro_libs
  read_slang --top l1c_top --keep-hierarchy $files
  hierarchy -top l1c_top
  proc
  bmuxmap
  demuxmap
  bwmuxmap
  opt_clean
  select -assert-none l1c_top/t:\$*
  write_verilog -noattr $work/elab.v"

# Keep only the top and give each instance its unit's module name
#
# The gate-level runs can take a unit from elab.v in place of its netlist.
sed -n '/^module l1c_top(/,/^endmodule/p' "$work/elab.v" |
  sed -E 's/^(  )\\(l1c_[a-z0-9_]+)\$l1c_top\.u_[a-z0-9_]+ +/\1\2 /' >"$work/glue.v"
if grep -q '\$l1c_top' "$work/glue.v"; then
  echo "top.sh: FAIL, an instance in $work/glue.v kept its elaborated name" >&2
  exit 1
fi

# Check that every instance has exactly the ports of its unit netlist
#
# Skip function bodies, whose arguments are also declared as inputs.
ports() {
  awk '/^ *function / { inside = 1 } /^ *endfunction/ { inside = 0; next }
    !inside && /^ *(input|output|inout) /' | tr -s ' ' | sed 's/^ //' | sort
}
netlists=()
for module in $(grep -oE '^  l1c_[a-z0-9_]+ ' "$work/glue.v" | sort -u); do
  netlist=$(unit_netlist "$module")
  if [[ ! -f $netlist ]]; then
    echo "top.sh: FAIL, the top instantiates $module, which has no netlist" >&2
    exit 1
  fi
  netlists+=("$netlist")
  ports <"$netlist" >"$work/$module.ports"
  for elaborated in $(grep -oE "^module \\\\$module\\\$l1c_top\.u_[a-z0-9_]+ " "$work/elab.v" | cut -d' ' -f2); do
    instance=${elaborated##*.}
    awk -v name="$elaborated" '$1 == "module" { keep = ($2 == name) } keep' "$work/elab.v" |
      ports >"$work/$instance.ports"
    if ! diff -q "$work/$module.ports" "$work/$instance.ports" >/dev/null; then
      echo "top.sh: FAIL, ports of $instance differ from the $module netlist:" >&2
      diff "$work/$module.ports" "$work/$instance.ports" | head -n 10 >&2
      exit 1
    fi
  done
done
echo "top.sh: glue netlist links ${#netlists[@]} unit netlists"

# Time the linked top at both corners
report=$work/report.txt
rm -f "$report"
libs() {
  make -s -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" DESIGN_NAME=l1c_top \
    WORK_HOME="$work/flow" "print-$1" | sed -n "s/^$1: //p"
}
echo "top.sh: timing the top, log in $work/timing.log"
L1C_WC_LIBS=$(libs WC_LIB_FILES) L1C_BC_LIBS=$(libs BC_LIB_FILES) \
  L1C_NETLISTS="${netlists[*]} $work/glue.v" L1C_SDC=$root/syn/constraints.sdc \
  L1C_REPORT=$report \
  measured timing sta -no_splash -exit "$root/syn/top_timing.tcl" >"$work/timing.log" 2>&1 ||
  {
    tail -n 30 "$work/timing.log" >&2
    exit 1
  }

# Check the link and the report
grep -E '^(Error|Warning)' "$work/timing.log" >"$work/timing.problems" || true
if [[ -s $work/timing.problems ]]; then
  head -n 10 "$work/timing.problems" >&2
  echo "top.sh: FAIL, OpenSTA reported problems, listed in $work/timing.problems" >&2
  exit 1
fi
slack=$(sed -nE 's/^worst setup slack: (-?[0-9.]+) ps$/\1/p' "$report" 2>/dev/null || true)
if [[ -z $slack ]]; then
  echo "top.sh: FAIL, no worst setup slack in $report" >&2
  exit 1
fi
{
  echo ""
  echo "run time and peak memory"
  cat "$steps"
} >>"$report"
sed -n '1,/^macros:/p' "$report"
if ((${#missed[@]} > 0)); then
  echo "top.sh: FAIL, units missing timing: ${missed[*]}"
  exit 2
fi
if awk -v s="$slack" 'BEGIN { exit !(s < 0) }'; then
  echo "top.sh: FAIL, l1c_top misses timing, worst setup slack $slack ps"
  exit 2
fi
echo "top.sh: l1c_top meets timing, worst setup slack $slack ps"
