#!/usr/bin/env bash
# Mutant equivalence proof
# Usage: dv/mutants/prove.sh <id> <module> <depth> [parameter=value ...]
#   <depth> is the number of cycles from the module inputs to its outputs. Each parameter
#   setting (several joined by commas) is proved as its own elaboration.
set -u
cd "$(dirname "$0")/../.."
if [ $# -lt 3 ]; then
  echo "[prove] FAIL: usage: dv/mutants/prove.sh <id> <module> <depth> [parameter=value ...]"
  exit 1
fi
id=$1
top=$2
depth=$3
shift 3
settings=("$@")
[ ${#settings[@]} -eq 0 ] && settings=("")
out=${BUILD:-build}/mutants/$id/proof
export TMPDIR=/tmp

fail() {
  echo "[prove] mutant $id NOT proved: $*"
  exit 1
}

# Apply the mutant to a fresh copy
row=$(awk -F'\t' -v id="$id" '$1 == id' dv/mutants/mutants.tsv)
[ -n "$row" ] || fail "no row $id in dv/mutants/mutants.tsv"
IFS=$'\t' read -r _ file line _ _ old new <<< "$row"
rm -rf "$out"
mkdir -p "$out"
cp -r rtl "$out/rtl"
python3 dv/mutants/apply.py "$out/$file" "$line" "$old" "$new" || fail "line $line of $file is gone"

# Elaborate one copy, flatten it and split its nets into bits
prepare() {
  local rtl=$1 name=$2 setting=$3 overrides=""
  for pair in ${setting//,/ }; do
    overrides+=" -G $pair"
  done
  echo "read_slang --allow-toplevel-iface-ports -F $rtl/l1c.f --top $top$overrides"
  echo "hierarchy -top $top"
  echo "proc; flatten; opt_clean; memory_map; opt_clean"
  echo "simplemap; opt_clean"
  echo "splitnets"
  echo "rename -top $name"
  echo "write_rtlil $dir/$name.il"
}

# Merge both copies, matching every signal by name except those on the blacklist
match() {
  echo "read_rtlil $dir/gold.il"
  echo "read_rtlil $dir/gate.il"
  echo "equiv_make -blacklist $1 gold gate equiv"
  echo "hierarchy -top equiv"
  echo "opt_merge t:\$equiv %n"
  echo "opt_clean"
}

yosys_run() {
  local script=$1 log=$2
  yosys -q -l "$log" "$script" > /dev/null 2>&1
}

for setting in "${settings[@]}"; do
  label=${setting:-default}
  dir=$out/${label//[=,]/_}
  mkdir -p "$dir"
  start=$SECONDS
  echo "[prove] mutant $id in $top ($label), depth $depth"

  # Elaborate the original and the mutated copy
  { prepare rtl gold "$setting"; } > "$dir/gold.ys"
  { prepare "$out/rtl" gate "$setting"; } > "$dir/gate.ys"
  yosys_run "$dir/gold.ys" "$dir/gold.log" || fail "elaboration of the original failed, see $dir/gold.log"
  yosys_run "$dir/gate.ys" "$dir/gate.log" || fail "elaboration of the mutant failed, see $dir/gate.log"

  # Merge the shared logic and list the matched signals left with two drivers
  : > "$dir/none.txt"
  {
    match "$dir/none.txt"
    echo "tee -q -o $dir/first.txt equiv_status"
    echo "equiv_remove"
    echo "tee -q -o $dir/outputs.txt select -list t:\$equiv %x:+[Y] t:\$equiv %d"
  } > "$dir/first.ys"
  yosys_run "$dir/first.ys" "$dir/first.log" || fail "first pass failed, see $dir/first.log"
  sed -n 's/^ *Unproven \$equiv .*: \\\([^ ]*\)_gold .*$/\1/p' "$dir/first.txt" > "$dir/inputs.txt"
  sed 's|^[^/]*/||; s/_gold$//; s/_gate$//' "$dir/outputs.txt" | cat - "$dir/inputs.txt" | sort -u > "$dir/differ.txt"
  unproven=$(awk '/Found a total of/ {print $5} /Equivalence successfully proven/ {print 0}' "$dir/first.txt")
  [[ "$unproven" =~ ^[0-9]+$ ]] || fail "no status in $dir/first.txt"
  [ "$unproven" -eq 0 ] || [ -s "$dir/differ.txt" ] || fail "no signal names in $dir/first.txt"
  echo "[prove] $unproven signals differ at their own inputs"

  # Unmatch the fanout of the difference up to the ports
  # A signal that the mutant really changes cannot be a cut point, so it and every signal it
  # reaches stay unmatched, and the ports are proved through them over <depth> cycles.
  if [ "$unproven" -gt 0 ]; then
    {
      echo "read_rtlil $dir/gold.il"
      printf 'select -set differ'
      sort -u "$dir/differ.txt" | sed 's/.*/ w:\\&/' | tr -d '\n'
      echo
      echo "tee -q -o $dir/reach.txt select -list @differ %a %co* %a w:* %i x:* %d"
    } > "$dir/cone.ys"
    yosys_run "$dir/cone.ys" "$dir/cone.log" || fail "fanout search failed, see $dir/cone.log"
    sed 's|^[^/]*/||' "$dir/reach.txt" > "$dir/blacklist.txt"
  else
    : > "$dir/blacklist.txt"
  fi
  echo "[prove] $(wc -l < "$dir/blacklist.txt") signals left unmatched"

  # Prove the matched signals, then the ports through the unmatched logic
  {
    match "$dir/blacklist.txt"
    echo "equiv_simple -seq $depth"
    echo "tee -o $dir/status.txt equiv_status"
    echo "equiv_status -assert"
  } > "$dir/proof.ys"
  if ! yosys_run "$dir/proof.ys" "$dir/proof.log"; then
    fail "$(grep -m1 "Found a total of" "$dir/status.txt" 2>/dev/null || echo "proof failed"), see $dir/proof.log"
  fi
  echo "[prove] $label proved in $((SECONDS - start)) s"
done
echo "[prove] mutant $id PROVED equivalent"
