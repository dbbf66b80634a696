#!/usr/bin/env bash
# Synthesis and layout runs
#
# Usage: [PARAMS="NAME VALUE ..."] synth.sh synth|report|pnr|hash DESIGN [FLOW_TARGET]
#
# synth and report exit with 2 when the netlist misses timing at the slow corner.
#
# PARAMS sets top parameters of a layout part. Each set of values gets a work
# folder of its own, named after the design and the values.

set -euo pipefail

step=${1:?step synth or pnr}
design=${2:?design name}
target=${3:-route}

root=$(cd "$(dirname "$0")/.." && pwd)

# Name the run after the design and its parameters
params=${PARAMS:-}
read -r -a words <<<"$params"
if ((${#words[@]} % 2)) || [[ $params =~ [^A-Za-z0-9_\ ] ]]; then
  echo "synth.sh: FAIL, PARAMS is '$params', expected names and values in pairs" >&2
  exit 1
fi
run=$design
for ((index = 0; index < ${#words[@]}; index += 2)); do
  run+=_${words[index]}${words[index + 1]}
done

geometry=${GEOMETRY:-full}
case $geometry in
  full) work=$root/build/syn/$run ;;
  reduced) work=$root/build/syn/reduced/$run ;;
  *)
    echo "synth.sh: FAIL, GEOMETRY is $geometry, expected full or reduced" >&2
    exit 1
    ;;
esac

# Print one hash of a unit's sources, config and SDC in the tree at $1
inputs_hash() {
  local tree=$1
  local files
  files=$("$root/syn/flist.sh" "$tree/rtl/l1c.f" "$design")
  {
    for file in $files "$tree/syn/config.mk" "$tree/syn/constraints.sdc"; do
      sha256sum <"$file"
    done
  } | sha256sum | cut -d' ' -f1
}

if [[ $step == hash ]]; then
  inputs_hash "${3:-$root}"
  exit 0
fi

mkdir -p "$work"

if [[ -z ${FLOW_HOME:-} || ! -f $FLOW_HOME/Makefile ]]; then
  echo "synth.sh: FAIL, FLOW_HOME does not hold the OpenROAD flow" >&2
  exit 1
fi

if [[ ! -x /usr/bin/time ]]; then
  echo "synth.sh: FAIL, /usr/bin/time is missing" >&2
  exit 1
fi
measure=(/usr/bin/time -f "%e s, %M KB")

# Set a short TMPDIR and a real TERM, because abc hangs otherwise
export TMPDIR=/tmp
if [[ -z ${TERM:-} || $TERM == dumb ]]; then
  export TERM=xterm
fi

flow=(make -f "$FLOW_HOME/Makefile" -C "$work"
  DESIGN_CONFIG="$root/syn/config.mk"
  DESIGN_NAME="$design"
  GEOMETRY="$geometry"
  WORK_HOME="$work"
  VERILOG_TOP_PARAMS="${words[*]}"
  NUM_CORES="${NUM_CORES:-2}")

case $step in
  synth | report)
    report=$work/report.txt
    rm -f "$report"

    # Synthesize from scratch
    if [[ $step == synth ]]; then
      echo "synth.sh: synthesizing $run ($geometry geometry), log in $work/synth.log"
      rm -f "$work/inputs.sha256"
      "${flow[@]}" clean_synth >/dev/null
      if ! "${measure[@]}" -o "$work/synth.time" "${flow[@]}" synth >"$work/synth.log" 2>&1; then
        tail -n 30 "$work/synth.log" >&2
        echo "synth.sh: FAIL, synthesis of $design stopped" >&2
        exit 1
      fi
      inputs_hash "$root" >"$work/inputs.sha256"
      echo "synth.sh: synthesis of $design took $(cat "$work/synth.time")"
    fi

    # Time the netlist
    echo "synth.sh: timing $design, log in $work/timing.log"
    if ! "${measure[@]}" -o "$work/timing.time" \
      "${flow[@]}" run RUN_SCRIPT="$root/syn/report.tcl" L1C_REPORT="$report" \
      >"$work/timing.log" 2>&1; then
      tail -n 30 "$work/timing.log" >&2
      echo "synth.sh: FAIL, timing of $design stopped" >&2
      exit 1
    fi

    # Check the report
    slack=$(sed -nE 's/^worst setup slack: (-?[0-9.]+) ps$/\1/p' "$report" 2>/dev/null || true)
    if [[ -z $slack ]]; then
      echo "synth.sh: FAIL, no worst setup slack in $report" >&2
      exit 1
    fi
    sed -n '1,/^macro area/p' "$report"
    if awk -v s="$slack" 'BEGIN { exit !(s < 0) }'; then
      echo "synth.sh: FAIL, $design misses timing, worst setup slack $slack ps"
      exit 2
    else
      echo "synth.sh: $design meets timing, worst setup slack $slack ps"
    fi
    ;;

  pnr)
    # Record the commit for the layout table, marked when the sources differ from it
    if commit=$(git -C "$root" rev-parse --short=7 HEAD 2>/dev/null); then
      [[ -z $(git -C "$root" status --porcelain -- rtl syn) ]] || commit+=" with uncommitted changes"
      echo "$commit" >"$work/commit.txt"
    else
      echo "synth.sh: no git checkout, the layout table will not name this layout's commit" >&2
      rm -f "$work/commit.txt"
    fi

    # Record the top parameters, which the flow hands to synthesis only
    echo "${words[*]}" >"$work/params.txt"
    echo "synth.sh: layout of $run ($geometry geometry) to $target, logs in $work/logs"
    "${flow[@]}" "$target"
    echo "synth.sh: layout of $run reached $target"
    ;;

  *)
    echo "synth.sh: FAIL, unknown step $step" >&2
    exit 1
    ;;
esac
