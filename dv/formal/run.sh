#!/usr/bin/env bash
# Run the formal proofs
# Usage: dv/formal/run.sh <build dir> <jobs> <proof.sby>...
set -u
cd "$(dirname "$0")/../.."
out=$1
jobs=$2
shift 2
limit=${FORMAL_TIMEOUT:-240}
mkdir -p "$out"

# Read mode, depth and engine from a proof file
option() {
  awk -v key="$2" '/^\[/ {section = $0} section == "[options]" && $1 == key {print $2; exit}' "$1"
}
engine() {
  awk '/^\[/ {section = $0; next} section == "[engines]" && NF {print; exit}' "$1"
}

# Run one proof and write its verdict line
prove() {
  local file=$1 name mode depth kind start status seconds
  name=$(basename "$file" .sby)
  mode=$(option "$file" mode)
  depth=$(option "$file" depth)
  kind=$(engine "$file")
  start=$(date +%s)
  TMPDIR=/tmp timeout "$limit" sby -f -d "$out/$name" "$file" > "$out/$name.log" 2>&1
  status=$(cat "$out/$name/status" 2>/dev/null | awk '{print $1}')
  seconds=$(( $(date +%s) - start ))
  [ -n "$status" ] || status="TIMEOUT"
  if [ "$mode" = "bmc" ]; then
    scope="bounded, depth ${depth:-20}"
  elif [ "$kind" = "abc pdr" ]; then
    scope="unbounded"
  else
    scope="unbounded, induction depth ${depth:-20}"
  fi
  echo "$status" > "$out/$name.result"
  printf '[formal] %-16s %-7s %s (%s), %s, %d s\n' "$name" "$status" "$mode" "$kind" "$scope" "$seconds" \
    | tee "$out/$name.line"
}

echo "[formal] $# proofs, $jobs at a time, $limit s each"
running=0
for file in "$@"; do
  prove "$file" &
  running=$((running + 1))
  if [ "$running" -ge "$jobs" ]; then
    wait -n
    running=$((running - 1))
  fi
done
wait

# Every proof must end in PASS
failed=0
for file in "$@"; do
  name=$(basename "$file" .sby)
  if [ "$(cat "$out/$name.result" 2>/dev/null)" != "PASS" ]; then
    failed=$((failed + 1))
    echo "[formal] $name did not pass, see $out/$name.log"
  fi
done
if [ "$failed" -ne 0 ]; then
  echo "[formal] FAIL: $failed of $# proofs"
  exit 1
fi
echo "[formal] PASS: $# proofs"
