#!/usr/bin/env bash
# Mutant runner
# Usage: dv/mutants/run.sh [unit ...]   (default: every unit named in the table)
set -u
cd "$(dirname "$0")/../.."
table=dv/mutants/mutants.tsv
out=${BUILD:-build}/mutants
jobs=${MUTANT_JOBS:-4}
units=" $* "
export CCACHE_DIR=${CCACHE_DIR:-$PWD/build/ccache}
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
    # Build the copy from its own folder with the unit build's relative paths and flags, so that
    # ccache serves every object the fault leaves unchanged from the unit build
    for entry in *; do
      [ "$entry" = rtl ] || [ "$entry" = build ] || ln -sfn "$PWD/$entry" "$dir/$entry"
    done
    make --no-print-directory -C "$dir" BUILD=build VJOBS=1 "build/unit/$test/result" \
      > "$dir/make.log" 2>&1
    case "$(cat "$dir/build/unit/$test/result" 2>/dev/null)" in
      PASS) verdict=survived ;;
      "FAIL run") verdict=killed ;;
      *) verdict=no-build ;;
    esac
  fi
  echo "$verdict" > "$dir/verdict"
  echo "[mutants] $id $test $verdict"

  # Drop the copy's objects, which take about 200 MB a mutant, and keep its logs and sources
  rm -rf "$dir/build/unit/$test/obj"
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

# Summarize; a survivor passes only with a waiver or a proof of equivalence that passes now
killed=0
accepted=0
total=0
for verdict in "$out"/*/verdict; do
  [ -f "$verdict" ] || continue
  total=$((total + 1))
  id=$(basename "$(dirname "$verdict")")
  result=$(cat "$verdict")
  IFS=$'\t' read -r _ disposition reason proof < <(awk -F'\t' -v id="$id" '$1 == id' dv/mutants/dispositions.tsv)
  if [ "$result" = killed ]; then
    killed=$((killed + 1))
  elif [ "$result" = survived ] && [ "${disposition:-}" = waived ]; then
    accepted=$((accepted + 1))
    echo "[mutants] mutant $id survived, waived: $reason"
  elif [ "$result" = survived ] && [ "${disposition:-}" = proved ]; then
    # Rerun the proof, because a design change can break it
    echo "[mutants] mutant $id survived, proving: dv/mutants/prove.sh $id ${proof:-}"
    if [ -n "${proof:-}" ] && bash dv/mutants/prove.sh "$id" $proof > "$out/$id/prove.log" 2>&1; then
      accepted=$((accepted + 1))
      echo "[mutants] mutant $id survived, proved: $reason"
    else
      echo "[mutants] mutant $id survived, proof FAILED, see $out/$id/prove.log"
    fi
  elif [ "$result" = survived ] && grep -q "^mutant-$id " dv/known_issues.txt; then
    accepted=$((accepted + 1))
    echo "[mutants] mutant $id survived, known issue: $(grep "^mutant-$id " dv/known_issues.txt)"
  else
    echo "[mutants] mutant $id $result"
  fi
  disposition=""
  reason=""
  proof=""
done
echo "[mutants] $killed of $total killed, $accepted survivors accounted for"
[ "$total" -gt 0 ] && [ $((killed + accepted)) -eq "$total" ]
