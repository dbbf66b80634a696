#!/usr/bin/env bash
# Proof sizes
# Usage: proof_sizes.sh timebase [FIXED_LATENCY] | proof_sizes.sh readout
set -euo pipefail
package=rtl/l1c_pkg.sv
set_name=${1:?size set, timebase or readout}
edits=()
expected=()
kept_file=
kept=()

case $set_name in
  timebase)
    # Narrow the tower lanes to one, beside the three timing lanes, and the crossing numbers and
    # the reset orbit
    edits=(-e 's/\(TowerLanes = \)RowsPerGroup \* LanesPerRow;/\11;/'
      -e 's/\(CrossingWidth = \)12;/\16;/'
      -e 's/\(OrbitLengthDefault = \)3564;/\150;/')
    expected=('TowerLanes = 1;' 'InputLanes = TowerLanes + TimingLanes;' 'CrossingWidth = 6;'
      'OrbitLengthDefault = 50;')

    # Shorten the fixed latency for the framer proofs
    latency=${2:-}
    if [[ -n $latency ]]; then
      edits+=(-e "s/\(FixedLatency = \)32;/\1$latency;/")
      expected+=("FixedLatency = $latency;")
    fi

    # The harnesses name the alignment states by these codes
    kept_file=rtl/link/l1c_deskew.sv
    kept=("AlignSearch = 3'd1," "AlignWindow = 3'd2," "AlignSwitch = 3'd3," "AlignDone = 3'd4")
    ;;
  readout)
    # Narrow the queues, the ring and the event numbers
    edits=(-e 's/\(DescriptorDepth = \)32;/\12;/'
      -e 's/\(DerandEvents = \)16;/\12;/'
      -e 's/\(RingDepth = \)512;/\116;/'
      -e 's/\(EventNumberWidth = \)24;/\14;/')
    expected=('DescriptorDepth = 2;' 'DerandEvents = 2;' 'RingDepth = 16;' 'EventNumberWidth = 4;')

    # The busy levels reset from the queue depth, so they follow it to 2 and 1
    kept_file=rtl/readout/l1c_readout_pkg.sv
    kept=("HighReset = LevelWidth'(DescriptorDepth);"
      "LowReset = LevelWidth'(DescriptorDepth * 3 / 4);")
    ;;
  *)
    echo "proof_sizes.sh: unknown size set $set_name" >&2
    exit 1
    ;;
esac
sed -i "${edits[@]}" "$package"

# Stop unless every edit took exactly once
for line in "${expected[@]}"; do
  if [[ $(grep -c -F -e "$line" "$package") -ne 1 ]]; then
    echo "proof_sizes.sh: $line is not set once in $package" >&2
    exit 1
  fi
done

# Stop unless every line the proofs rely on is still there, spaces aside
for line in "${kept[@]}"; do
  if [[ $(tr -s ' ' < "$kept_file" | grep -c -F -e "$line") -ne 1 ]]; then
    echo "proof_sizes.sh: $line is not found once in $kept_file" >&2
    exit 1
  fi
done
echo "proof_sizes.sh: ${expected[*]}"
