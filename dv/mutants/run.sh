#!/usr/bin/env bash
# Apply each mutant of mutants.tsv to a copy of rtl/ and run its test; a survivor fails
# usage: run.sh BUILD_DIR [JOBS]
set -uo pipefail
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
build=$(mkdir -p "$1" && cd "$1" && pwd)
jobs=${2:-2}

run_one() {
  local id=$1 test=$2
  local dir="$build/$id"
  rm -rf "$dir" && mkdir -p "$dir"
  python3 "$here/mutate.py" apply "$id" "$dir/rtl" || { echo "$id GONE"; return; }
  "$root/dv/scripts/run_unit.sh" "${test#unit:}" "$dir/rtl" "$dir/build" > "$dir/log" 2>&1
  case $? in
    0) echo "$id SURVIVED" ;;
    1) echo "$id KILLED" ;;
    *) echo "$id NOBUILD" ;;
  esac
}
export -f run_one
export here root build

awk -F'\t' 'NR > 1 { print $1, $8 }' "$here/mutants.tsv" |
  xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _ | sort > "$build/results"

waived=$(awk -F'\t' 'NR > 1 && $9 != "" && $9 != "-" { print $1 }' "$here/mutants.tsv")
killed=0 bad=0
while read -r id verdict; do
  if [ "$verdict" = KILLED ]; then
    killed=$((killed + 1))
  elif [ "$verdict" = SURVIVED ] && grep -qx "$id" <<< "$waived"; then
    echo "$id survived (waived)"
  else
    echo "$id $verdict"
    bad=$((bad + 1))
  fi
done < "$build/results"
total=$(wc -l < "$build/results")
echo "mutants: $killed killed of $total, $bad not killed and not waived"
[ "$total" -gt 0 ] && [ "$bad" -eq 0 ]
