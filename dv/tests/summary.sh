#!/usr/bin/env bash
# Test summary with the known-issues list
set -u
label=$1
known=$2
shift 2

passed=0
failed=0
known_failed=0
echo "[summary] $label"
for result in "$@"; do
  name=$(basename "$(dirname "$result")")${SUMMARY_TAG:-}
  status=MISSING
  [ -f "$result" ] && status=$(head -n1 "$result" | awk '{print $1}')
  reason=""
  if [ -f "$known" ]; then
    reason=$(awk -v name="$name" '$1 == name {$1 = ""; sub(/^ +/, ""); print; exit}' "$known")
  fi
  if [ "$status" = PASS ]; then
    passed=$((passed + 1))
    if [ -n "$reason" ]; then
      printf '  %-28s PASS   (listed as known issue: %s)\n' "$name" "$reason"
    else
      printf '  %-28s PASS\n' "$name"
    fi
  elif [ -n "$reason" ]; then
    known_failed=$((known_failed + 1))
    printf '  %-28s KNOWN  %s\n' "$name" "$reason"
  else
    failed=$((failed + 1))
    printf '  %-28s %s\n' "$name" "$status"
  fi
done
[ "$known_failed" -gt 0 ] && echo "[summary] $known_failed known issue(s) failing, listed in $known"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
