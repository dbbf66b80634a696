#!/usr/bin/env bash
# Source list for synthesis
#
# Usage: flist.sh FILE_LIST [UNIT]
#
# A unit gets only the shared files, the memory area and its own area, so it
# can be synthesized while other areas are unfinished.

set -euo pipefail

top_list=$(realpath "$1")
unit=${2:-}

# Expand one list, paths relative to the list for -F and to the caller for -f
expand() {
  local list=$1
  local base=$2
  local line word
  while IFS= read -r line || [[ -n $line ]]; do
    line=${line%%//*}
    line=${line%%#*}
    read -r -a words <<<"$line" || true
    [[ ${#words[@]} -eq 0 ]] && continue
    case ${words[0]} in
      -F)
        local nested="$(dirname "$list")/${words[1]}"
        if [[ ! -f $nested ]]; then
          echo "flist.sh: missing list $nested" >&2
          return 1
        fi
        expand "$(realpath "$nested")" "$(dirname "$(realpath "$nested")")"
        ;;
      -f)
        expand "$(realpath "$base/${words[1]}")" "$base"
        ;;
      +* | -*)
        echo "flist.sh: option ${words[0]} ignored in $list" >&2
        ;;
      *)
        for word in "${words[@]}"; do
          realpath -m "$(dirname "$list")/$word"
        done
        ;;
    esac
  done <"$list"
}

if [[ -z $unit || $unit == "l1c_top" ]]; then
  expand "$top_list" "$(dirname "$top_list")"
  exit 0
fi

# Keep shared files, the memory area and the unit's own area
top_dir=$(dirname "$top_list")
unit_list=""
for area_list in "$top_dir"/*/*.f; do
  [[ -f $area_list ]] || continue
  area_files=$(expand "$area_list" "$(dirname "$area_list")" 2>/dev/null || true)
  if grep -q "/$unit\.sv$" <<<"$area_files"; then
    unit_list=$area_list
    break
  fi
done
if [[ -z $unit_list ]]; then
  echo "flist.sh: no area list under $top_dir holds $unit.sv" >&2
  exit 1
fi

while IFS= read -r line || [[ -n $line ]]; do
  line=${line%%//*}
  read -r -a words <<<"$line" || true
  [[ ${#words[@]} -eq 0 ]] && continue
  case ${words[0]} in
    -F) ;;
    *)
      for word in "${words[@]}"; do
        [[ $word == l1c_top.sv ]] && continue
        realpath -m "$top_dir/$word"
      done
      ;;
  esac
done <"$top_list"

if [[ -f $top_dir/mem/mem.f && $unit_list != "$top_dir/mem/mem.f" ]]; then
  expand "$top_dir/mem/mem.f" "$top_dir/mem"
fi
expand "$unit_list" "$(dirname "$unit_list")"
