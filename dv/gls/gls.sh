#!/usr/bin/env bash
# Gate-level simulation of the synthesized top
#
# Usage: gls.sh verilator|icarus|all
#
# GLS_RTL_UNITS names units to take from the top's elaboration instead of
# their netlists, for runs that do not fit in memory at full size. The
# Verilator flags and model sources come from the environment, as set by the
# make target. GLS_BUILD_JOBS sets the compile jobs of the Verilator build.

set -euo pipefail

mode=${1:?verilator, icarus or all}
root=$(cd "$(dirname "$0")/../.." && pwd)
top=$root/build/syn/l1c_top
work=$root/build/gls
test_name=${GLS_TEST:-jet_single}
read -r -a rtl_units <<<"${GLS_RTL_UNITS:-}"
mkdir -p "$work"
cd "$root"

fail() {
  echo "[gls] FAIL: $*"
  exit 1
}

[[ -x /usr/bin/time ]] || fail "/usr/bin/time is missing"
[[ -f $top/glue.v && -f $top/elab.v ]] || fail "no glue netlist in $top, run make synth first"

# Take each unit's netlist, or its elaborated RTL where asked
netlists=("$top/glue.v")
: >"$work/rtl_units.v"
for unit in $(grep -oE '^  l1c_[a-z0-9_]+ ' "$top/glue.v" | sort -u); do
  if [[ " ${rtl_units[*]} " == *" $unit "* ]]; then
    instance=$(grep -m1 -oE "^  $unit u_[a-z0-9_]+ " "$top/glue.v" | cut -d' ' -f4)
    awk -v unit="$unit" -v name="$unit\$l1c_top.$instance" -v scope="\$l1c_top.$instance." '
      $1 == "module" {
        module = substr($2, 2)
        keep = (module == name || index(module, scope) > 0)
        if (module == name) $2 = unit
      }
      keep' "$top/elab.v" >>"$work/rtl_units.v"
    echo "[gls] $unit is taken from the elaborated RTL"
  else
    netlist=$root/build/syn/$unit/results/asap7/$unit/base/1_2_yosys.v
    [[ -f $netlist ]] || fail "netlist $netlist is missing, run make synth first"
    netlists+=("$netlist")
  fi
done
[[ -s $work/rtl_units.v ]] && netlists+=("$work/rtl_units.v")

# Cap the memory of every step so that 8 GB stay free for other work
available_kb=$(awk '/MemAvailable/ { print $2 }' /proc/meminfo)
limit_kb=${GLS_MEMORY_KB:-$((available_kb - 8 * 1024 * 1024))}
if ((limit_kb <= 0)); then
  fail "only $((available_kb / 1024)) MB free, 8 GB must stay free for other work"
fi
echo "[gls] each step is limited to $((limit_kb / 1024)) MB"

# Run a step under /usr/bin/time, its output in a log
measured() {
  local name=$1
  shift
  echo "[gls] $name, log in $work/$name.log"
  if ! (
    ulimit -v "$limit_kb"
    /usr/bin/time -f "%e s, %M KB" -o "$work/$name.time" "$@" >"$work/$name.log" 2>&1
  ); then
    tail -n 20 "$work/$name.log"
    echo "[gls] $name took $(tail -n 1 "$work/$name.time")"
    return 1
  fi
  echo "[gls] $name took $(cat "$work/$name.time")"
}

# Generate the cell models from the Liberty functions
libs=$(make -s -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" DESIGN_NAME=l1c_top \
  WORK_HOME="$work/flow" print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')
cell_libs=()
for lib in $libs; do
  [[ $lib == */fake* ]] || cell_libs+=("$lib")
done
[[ ${#cell_libs[@]} -gt 0 ]] || fail "no standard cell library found"
yosys -q -l "$work/cells.log" -p "read_liberty -ignore_miss_func ${cell_libs[*]}; opt_clean -purge; write_verilog -noattr $work/cells.v" >/dev/null ||
  fail "cell models, see $work/cells.log"

# Check that every cell the netlists use has a model that drives its outputs
used=$(grep -ohE '^ +[A-Za-z0-9_]+_ASAP7_75t_[RLS] ' "${netlists[@]}" | tr -d ' ' | sort -u)
[[ -n $used ]] || fail "no standard cell in the netlists"
for cell in $used; do
  grep -q "^module $cell(" "$work/cells.v" || fail "no model for $cell"
done
yosys -q -l "$work/cells_check.log" -p "read_verilog $work/cells.v; check -assert $(echo $used)" >/dev/null ||
  fail "a cell model leaves an output undriven, see $work/cells_check.log"
echo "[gls] $(wc -w <<<"$used") cell types modelled"

sources=("$root/rtl/l1c_pkg.sv" "$work/cells.v" "$root/rtl/mem/fakeram7_256x256.sv"
  "$root/rtl/mem/fakeram7_64x256.sv" "$root/rtl/mem/fakeregfile_32x46.sv" "${netlists[@]}")
status=0

# Run the top-level test on the netlist in Verilator
if [[ $mode == verilator || $mode == all ]]; then
  args=$(awk -v name="$test_name" '$1 == name { $1 = ""; print }' dv/tests/top_tests.txt)
  [[ -n $args ]] || fail "test $test_name is not in dv/tests/top_tests.txt"
  read -r -a verilator_flags <<<"${GLS_VFLAGS:?GLS_VFLAGS not set}"
  read -r -a model_sources <<<"${GLS_MODEL_SRC:?GLS_MODEL_SRC not set}"
  read -r -a runtime_flags <<<"${GLS_RUNTIME_FLAGS:-}"
  if measured verilator_build verilator "${verilator_flags[@]}" --build-jobs "${GLS_BUILD_JOBS:-4}" \
    --timescale 1ns/1ps \
    "${sources[@]}" -F dv/tb/tb.f --top-module tb_l1c_top -CFLAGS "-I$root/dv/model" \
    "${model_sources[@]/#/$root/}" -Mdir "$work/obj" -o ../tb_gls; then
    echo "[gls] $test_name start:$args"
    read -r -a test_args <<<"$args"
    measured verilator_run timeout 3600 "$work/tb_gls" "${runtime_flags[@]}" +TEST="$test_name" \
      "${test_args[@]}" || true
    if grep -q '^\[tb\] PASS' "$work/verilator_run.log"; then
      echo "[gls] $test_name PASS on the netlist"
    else
      echo "[gls] $test_name FAIL on the netlist: $(grep -m1 -E '^\[tb\] (PASS|FAIL)' \
        "$work/verilator_run.log" || echo 'no verdict line')"
      status=1
    fi
  else
    echo "[gls] FAIL: Verilator build of the netlist"
    status=1
  fi
fi

# Start the netlist from X in Icarus and leave reset
if [[ $mode == icarus || $mode == all ]]; then
  if measured icarus_build iverilog -g2012 -s tb_gls_reset -I dv/tb -o "$work/reset.vvp" \
    "${sources[@]}" dv/tb/l1c_tb_if.sv dv/gls/tb_gls_reset.sv; then
    measured icarus_run vvp -n "$work/reset.vvp" || true
    cat "$work/icarus_run.log" | grep '^\[gls\]' || true
    grep -q '^\[gls\] PASS' "$work/icarus_run.log" || status=1
  else
    echo "[gls] FAIL: Icarus build of the netlist"
    status=1
  fi
fi

if [[ $status == 0 ]]; then
  echo "[gls] PASS"
else
  echo "[gls] FAIL"
fi
exit $status
