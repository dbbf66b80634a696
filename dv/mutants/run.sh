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
  local dir=$out/$id verdict
  mkdir -p "$dir"
  cp -r rtl "$dir/rtl"
  if ! python3 dv/mutants/apply.py "$dir/$file" "$line" "$old" "$new"; then
    verdict=gone
  else
    # Compile the copies with less C++ optimization, because each is built once and run once
    make --no-print-directory BUILD="$dir/build" RTL_F="$dir/rtl/l1c.f" CHECK_F="$dir/rtl/check.f" \
      VJOBS=1 UNIT_VEXTRA="-MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0" \
      "$dir/build/unit/$test/result" > "$dir/make.log" 2>&1
    case "$(cat "$dir/build/unit/$test/result" 2>/dev/null)" in
      PASS) verdict=survived ;;
      "FAIL run") verdict=killed ;;
      *) verdict=no-build ;;
    esac
  fi
  echo "$verdict" > "$dir/verdict"
  echo "[mutants] $id $test $verdict"
}

# Run the rows of the requested units, a few at a time
while IFS=$'\t' read -r id file line operator test old new; do
  [ "$id" = id ] && continue
  if [ "$units" != "  " ] && [[ "$units" != *" $test "* ]]; then
    continue
  fi
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
  run_one "$id" "$file" "$line" "$test" "$old" "$new" &
done < "$table"
wait

# Summarize; a survivor passes only with a recorded proof of equivalence or a waiver
killed=0
accepted=0
total=0
for verdict in "$out"/*/verdict; do
  [ -f "$verdict" ] || continue
  total=$((total + 1))
  id=$(basename "$(dirname "$verdict")")
  result=$(cat "$verdict")
  disposition=$(awk -F'\t' -v id="$id" '$1 == id {print $2 ": " $3}' dv/mutants/dispositions.tsv)
  if [ "$result" = killed ]; then
    killed=$((killed + 1))
  elif [ "$result" = survived ] && [ -n "$disposition" ]; then
    accepted=$((accepted + 1))
    echo "[mutants] mutant $id survived, $disposition"
  elif [ "$result" = survived ] && grep -q "^mutant-$id " dv/known_issues.txt; then
    accepted=$((accepted + 1))
    echo "[mutants] mutant $id survived, known issue: $(grep "^mutant-$id " dv/known_issues.txt)"
  else
    echo "[mutants] mutant $id $result"
  fi
done
echo "[mutants] $killed of $total killed, $accepted survivors accounted for"
[ "$total" -gt 0 ] && [ $((killed + accepted)) -eq "$total" ]
