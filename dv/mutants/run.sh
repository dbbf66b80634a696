#!/usr/bin/env bash
# Mutant runner
# Usage: dv/mutants/run.sh [unit ...]   (default: every unit named in the table)
set -u
cd "$(dirname "$0")/../.."
table=dv/mutants/mutants.tsv
out=${BUILD:-build}/mutants
jobs=${MUTANT_JOBS:-4}
units=" $* "
rm -rf "$out"
mkdir -p "$out"

# Apply one mutant to a copy and run its unit test
run_one() {
  local id=$1 file=$2 line=$3 test=$4 old=$5 new=$6
  local dir=$out/$id
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r rtl "$dir/rtl"
  if ! python3 - "$dir/$file" "$line" "$old" "$new" <<'PY'
import sys
path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
current = lines[number - 1]
if current.strip() != old:
    sys.exit(1)
indent = current[:len(current) - len(current.lstrip())]
lines[number - 1] = indent + new
open(path, "w").write("\n".join(lines))
PY
  then
    echo "$id gone" > "$dir/verdict"
    return
  fi
  make --no-print-directory BUILD="$dir/build" RTL_F="$dir/rtl/l1c.f" CHECK_F="$dir/rtl/check.f" \
    "$dir/build/unit/$test/result" > "$dir/make.log" 2>&1
  case "$(cat "$dir/build/unit/$test/result" 2>/dev/null)" in
    PASS) echo "$id survived" > "$dir/verdict" ;;
    "FAIL run") echo "$id killed" > "$dir/verdict" ;;
    *) echo "$id no-build" > "$dir/verdict" ;;
  esac
}
export -f run_one
export out

# Select the rows of the requested units
tail -n +2 "$table" | while IFS=$'\t' read -r id file line operator test old new; do
  if [ "$units" = "  " ] || [[ "$units" == *" $test "* ]]; then
    printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$test" "$old" "$new"
  fi
done | xargs -0 -n 6 -P "$jobs" bash -c 'run_one "$0" "$@"; echo "[mutants] $(cat "$out/$0/verdict")"'

# Summarize
killed=0
total=0
failed=0
for verdict in "$out"/*/verdict; do
  [ -f "$verdict" ] || continue
  read -r id result < "$verdict"
  total=$((total + 1))
  case $result in
    killed) killed=$((killed + 1)) ;;
    *) failed=$((failed + 1)); echo "[mutants] mutant $id $result" ;;
  esac
done
echo "[mutants] $killed of $total killed"
[ "$total" -gt 0 ] && [ "$failed" -eq 0 ]
