#!/usr/bin/env bash
# Draws the mutant lines once (15 control, 15 data) with shuf on a fixed seed and writes mutants.tsv
set -euo pipefail
here=$(cd "$(dirname "$0")" && pwd)
table=$here/mutants.tsv
[ -e "$table" ] && { echo "mutants.tsv exists; later draws only add rows" >&2; exit 1; }
work=$(mktemp -d)
python3 "$here/mutate.py" candidates > "$work/all"
seed() { yes "helike-ec-mutants-$1" | head -c 65536; }
grep -P '\tcontrol$' "$work/all" | shuf -n 15 --random-source=<(seed control) > "$work/drawn"
grep -P '\tdata$' "$work/all" | shuf -n 15 --random-source=<(seed data) >> "$work/drawn"
printf 'id\tunit\tline\tkind\toperator\told\tnew\ttest\twaiver\n' > "$table"
n=0
while IFS=$'\t' read -r unit line kind; do
  n=$((n + 1))
  IFS=$'\t' read -r op old new < <(python3 "$here/mutate.py" fault "$unit" "$line")
  test=$(awk -v u="$unit" '$1 == u { print $2 }' "$here/tests.txt")
  printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t-\n' "$n" "$unit" "$line" "$kind" "$op" "$old" "$new" "$test" >> "$table"
done < <(sort -t$'\t' -k1,1 -k2,2n "$work/drawn")
rm -rf "$work"
echo "wrote $table"
