#!/usr/bin/env bash
# Draws the mutant lines with shuf on a fixed seed: 15 control and 15 data lines into a new
# mutants.tsv, or with "add FIRST" the rows that bring each kind back to 15 after rows have
# left, numbered from FIRST so that no id of a row that left is used again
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
  *)
    echo "usage: draw.sh [add FIRST_ID]" >&2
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
