#!/usr/bin/env bash
# Timebase proof sizes
# Usage: timebase_sizes.sh PACKAGE [FIXED_LATENCY]
set -euo pipefail
package=$1
latency=${2:-}

# Narrow the lanes, the crossing numbers and the reset orbit
edits=(-e 's/\(InputLanes = \)RowsPerGroup \* LanesPerRow;/\14;/'
  -e 's/\(CrossingWidth = \)12;/\16;/'
  -e 's/\(OrbitLengthDefault = \)3564;/\150;/')
expected=('InputLanes = 4;' 'CrossingWidth = 6;' 'OrbitLengthDefault = 50;')

# Shorten the fixed latency for the framer proofs
if [[ -n $latency ]]; then
  edits+=(-e "s/\(FixedLatency = \)32;/\1$latency;/")
  expected+=("FixedLatency = $latency;")
fi
sed -i "${edits[@]}" "$package"

# Stop unless every edit took exactly once
for line in "${expected[@]}"; do
  if [[ $(grep -c -F -e "$line" "$package") -ne 1 ]]; then
    echo "timebase_sizes.sh: $line is not set once in $package" >&2
    exit 1
  fi
done
echo "timebase_sizes.sh: ${expected[*]}"
