#!/usr/bin/env bash
# Run every SymbiYosys task of dv/formal and fail unless each one passes
# usage: run_formal.sh BUILD_DIR [JOBS] [TIME_LIMIT_S]
set -u
build=$1
jobs=${2:-2}
limit=${3:-180}
cd "$(dirname "$0")/../.."

command -v sby > /dev/null || { echo "formal: sby is not installed"; exit 1; }
for solver in $(sed -n 's/^\([~a-z_]*: \)\?smtbmc \([a-z0-9]*\).*/\2/p' dv/formal/*.sby | sort -u); do
  [ "$solver" = yices ] && solver=yices-smt2
  command -v "$solver" > /dev/null || { echo "formal: the solver $solver is not installed"; exit 1; }
done
mkdir -p "$build"
rm -rf "${build:?}"/*

# one line per task: SBY_FILE TASK
list_tasks() {
  local file
  for file in dv/formal/*.sby; do
    awk -v file="$file" '
      /^\[tasks\]/ { inside = 1; next }
      /^\[/ { inside = 0 }
      inside && NF { print file, $1; found = 1 }
      END { if (!found) print file, "-" }' "$file"
  done
}

run_one() {
  local file=$1 task=$2
  local name
  name=$(basename "$file" .sby)
  [ "$task" = - ] || name="${name}_$task"
  local start=$SECONDS
  if [ "$task" = - ]; then
    timeout "$limit" sby -f -d "$build/$name" "$file" > "$build/$name.log" 2>&1
  else
    timeout "$limit" sby -f -d "$build/$name" "$file" "$task" > "$build/$name.log" 2>&1
  fi
  echo "$? $((SECONDS - start))" > "$build/$name.rc"
}
export -f run_one
export build limit

list_tasks | xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _

failed=0
total=0
while read -r file task; do
  name=$(basename "$file" .sby)
  [ "$task" = - ] || name="${name}_$task"
  total=$((total + 1))
  read -r rc seconds < "$build/$name.rc" 2> /dev/null || { rc=missing; seconds=0; }
  mode=$(sed -n 's/^\(\('"$task"': \)\?\)mode \(.*\)/\3/p' "$file" | tail -1)
  depth=$(sed -n 's/^\(\('"$task"': \)\?\)depth \(.*\)/\3/p' "$file" | tail -1)
  done_line=$(grep -m1 'DONE (' "$build/$name.log" 2> /dev/null || true)
  if [ "$rc" = 0 ] && [[ "$done_line" == *"DONE (PASS, rc=0)"* ]]; then
    verdict=PASS
  else
    failed=$((failed + 1))
    if [ "$rc" = 124 ]; then
      verdict="FAIL (no answer in ${limit} s)"
    else
      cause=$(grep -m1 -E 'failed assertion|ERROR' "$build/$name.log" 2> /dev/null | sed 's/^SBY [0-9:]* //')
      verdict="FAIL (${done_line:-exit $rc}${cause:+: $cause})"
    fi
  fi
  printf '%-26s %-6s depth %-3s %4ss  %s\n' "$name" "$mode" "$depth" "$seconds" "$verdict"
done < <(list_tasks)

echo "$((total - failed)) of $total proofs passed"
[ "$total" -gt 0 ] && [ "$failed" -eq 0 ]
