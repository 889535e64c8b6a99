#!/usr/bin/env bash
# Apply each mutant of mutants.tsv, or only the ids given, to a copy of rtl/ and run its test;
# a survivor fails
# usage: run.sh BUILD_DIR [JOBS [ID...]]
set -uo pipefail
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
build=$(mkdir -p "$1" && cd "$1" && pwd)
jobs=${2:-2}
only="${*:3}"
for id in $only; do
  awk -F'\t' -v id="$id" 'NR > 1 && $1 == id { found = 1 } END { exit !found }' "$here/mutants.tsv" ||
    { echo "no mutant $id in mutants.tsv"; exit 1; }
done

# a survivor is excused by a proof of equivalence named in its last column (proof:FILE,
# run here and required to pass) or by a written waiver (waived:REASON, at most two)
excuse() {
  local id=$1 note
  note=$(awk -F'\t' -v id="$id" '$1 == id { print $9 }' "$here/mutants.tsv")
  case $note in
    proof:*.sby)
      (cd "$root" && sby -f -d "$build/$id/proof" "${note#proof:}") > "$build/$id/proof.log" 2>&1 &&
        grep -q "DONE (PASS" "$build/$id/proof.log" ;;
    proof:*.eqy)
      (cd "$root" && eqy -f -j "$jobs" -d "$build/$id/proof" "${note#proof:}") > "$build/$id/proof.log" 2>&1 ;;
    waived:*) return 0 ;;
    *) return 1 ;;
  esac
}

run_one() {
  local id=$1 test=$2
  local dir="$build/$id"
  rm -rf "$dir" && mkdir -p "$dir"
  python3 "$here/mutate.py" apply "$id" "$dir/rtl" || { echo "$id GONE"; return; }
  "$root/dv/scripts/run_unit.sh" "${test#unit:}" "$dir/rtl" "$dir/build" > "$dir/log" 2>&1
  case $? in
    0)
      echo "$id SURVIVED"
      # the proof runs here, beside the other mutants' builds
      excuse "$id" && touch "$dir/excused" ;;
    1) echo "$id KILLED" ;;
    *) echo "$id NOBUILD" ;;
  esac
}
export -f excuse run_one
export here root build jobs

# rows excused by a proof go first, because their proof runs after the build
awk -F'\t' -v only="$only" '
  BEGIN { for (i = split(only, ids, " "); i > 0; i--) wanted[ids[i]] = 1 }
  NR > 1 && (only == "" || $1 in wanted) { print ($9 ~ /^proof:/ ? 0 : 1), $1, $8 }' "$here/mutants.tsv" |
  sort -s -k1,1n | cut -d' ' -f2- |
  xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _ | sort > "$build/results"

waivers=$(awk -F'\t' 'NR > 1 && $9 ~ /^waived:/' "$here/mutants.tsv" | wc -l)
[ "$waivers" -le 2 ] || { echo "more than two mutants waived"; exit 1; }
killed=0 bad=0
while read -r id verdict; do
  if [ "$verdict" = KILLED ]; then
    killed=$((killed + 1))
  elif [ "$verdict" = SURVIVED ] && [ -e "$build/$id/excused" ]; then
    echo "$id survived, excused: $(awk -F'\t' -v id="$id" '$1 == id { print $9 }' "$here/mutants.tsv")"
  else
    echo "$id $verdict"
    bad=$((bad + 1))
  fi
done < "$build/results"
total=$(wc -l < "$build/results")
echo "mutants: $killed killed of $total, $bad neither killed nor excused"
[ "$total" -gt 0 ] && [ "$bad" -eq 0 ]
