#!/usr/bin/env bash
# Draws the mutant lines with shuf on a fixed seed: 15 control and 15 data lines into a new
# mutants.tsv, or with "add FIRST" the rows that bring each kind back to 15 after rows have
# left, numbered from FIRST so that no id of a row that left is used again, or with "unit NAME"
# the share of a unit that came after the first draw, numbered from the next unused id
set -euo pipefail
here=$(cd "$(dirname "$0")" && pwd)
table=$here/mutants.tsv
mode=${1:-new}
work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT
python3 "$here/mutate.py" candidates > "$work/all"
seed() { yes "helike-ec-mutants-$1" | head -c 65536; }

case $mode in
  new)
    [ -e "$table" ] && { echo "mutants.tsv exists; later draws only add rows" >&2; exit 1; }
    printf 'id\tunit\tline\tkind\toperator\told\tnew\ttest\twaiver\n' > "$table"
    next=1
    for kind in control data; do
      grep -P "\t$kind\$" "$work/all" | shuf -n 15 --random-source=<(seed "$kind") >> "$work/drawn"
    done
    ;;
  add)
    [ -e "$table" ] || { echo "no mutants.tsv to add to" >&2; exit 1; }
    next=${2:?usage: draw.sh add FIRST_ID}
    # lines already in the table are not drawn again
    while IFS=$'\t' read -r unit line kind; do
      text=$(sed -n "${line}p" "$here/../../rtl/$unit.sv" | sed 's/^[[:space:]]*//;s/[[:space:]]*$//')
      awk -F'\t' -v u="$unit" -v t="$text" 'NR > 1 && $2 == u && $6 == t { found = 1 } END { exit !found }' \
        "$table" || printf '%s\t%s\t%s\n' "$unit" "$line" "$kind"
    done < "$work/all" > "$work/fresh"
    for kind in control data; do
      have=$(awk -F'\t' -v k="$kind" 'NR > 1 && $4 == k' "$table" | wc -l)
      need=$((15 - have))
      [ "$need" -gt 0 ] || continue
      grep -P "\t$kind\$" "$work/fresh" | shuf -n "$need" --random-source=<(seed "$kind-from-$next") >> "$work/drawn"
    done
    [ -s "$work/drawn" ] || { echo "nothing to add"; exit 0; }
    ;;
  unit)
    [ -e "$table" ] || { echo "no mutants.tsv to add to" >&2; exit 1; }
    unit=${2:?usage: draw.sh unit NAME}
    grep -qP "^$unit\t" "$work/all" || { echo "$unit has no candidate lines" >&2; exit 1; }
    if awk -F'\t' -v u="$unit" 'NR > 1 && $2 == u { found = 1 } END { exit !found }' "$table"; then
      echo "$unit has rows already; later draws only add rows" >&2
      exit 1
    fi
    next=$(awk -F'\t' 'NR > 1 { n = substr($1, 2) + 0; if (n > last) last = n } END { print last + 1 }' "$table")
    # The unit gets the rows that its lines would have drawn out of 15 per kind among every
    # unit's lines, rounded, and at least one of a kind it has lines of.
    for kind in control data; do
      mine=$(grep -cP "^$unit\t.*\t$kind\$" "$work/all" || true)
      every=$(grep -cP "\t$kind\$" "$work/all")
      share=$(awk -v m="$mine" -v a="$every" 'BEGIN { s = int(15 * m / a + 0.5); if (m > 0 && s < 1) s = 1; print s }')
      echo "$unit $kind: $mine of $every candidate lines, $share rows"
      [ "$share" -gt 0 ] || continue
      grep -P "^$unit\t.*\t$kind\$" "$work/all" |
        shuf -n "$share" --random-source=<(seed "$unit-$kind") >> "$work/drawn"
    done
    ;;
  *)
    echo "usage: draw.sh [add FIRST_ID | unit NAME]" >&2
    exit 2
    ;;
esac

n=$((next - 1))
while IFS=$'\t' read -r unit line kind; do
  n=$((n + 1))
  IFS=$'\t' read -r op old new < <(python3 "$here/mutate.py" fault "$unit" "$line")
  test=$(awk -v u="$unit" '$1 == u { print $2 }' "$here/tests.txt")
  printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t-\n' "$n" "$unit" "$line" "$kind" "$op" "$old" "$new" "$test" >> "$table"
done < <(sort -t$'\t' -k1,1 -k2,2n "$work/drawn")
echo "wrote $table up to M$(printf '%02d' "$n")"
