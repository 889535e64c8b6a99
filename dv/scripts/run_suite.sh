#!/usr/bin/env bash
# Run every test of a suite file and count the results
# usage: run_suite.sh SIM_BINARY SUITE_FILE LOG_DIR [JOBS] [ESTIMATES]
# Tests whose names match the regex LINK_TESTS run in LINK_BINARY (the link testbench).
set -u
binary=$1
suite=$2
logs=$3
jobs=${4:-2}
estimates=${5:-$(dirname "$0")/../tests/suite_times.txt}

[ -x "$binary" ] || { echo "no simulation binary $binary"; exit 1; }
[ -r "$suite" ] || { echo "no suite file $suite"; exit 1; }
mkdir -p "$logs"
previous=$(mktemp)
trap 'rm -f "$previous"' EXIT
cat "$logs/times.txt" > "$previous" 2> /dev/null
rm -f "$logs"/*.log "$logs"/*.rc "$logs"/*.time "$logs/times.txt"

# one run: name cable ppm seed, exit code, log and seconds kept per line
run_one() {
  local name=$1 cable=$2 ppm=$3 seed=$4
  local tag="${name}_${cable}_${ppm}_${seed}"
  local test_binary=$binary
  if [ -n "${LINK_TESTS:-}" ] && [[ $name =~ $LINK_TESTS ]]; then
    test_binary=${LINK_BINARY:-}
  fi
  local start=$EPOCHREALTIME
  "$test_binary" +TEST="$name" +CABLE="$cable" +PPM="$ppm" +SEED="$seed" \
    +verilator+seed+"$seed" +verilator+rand+reset+2 > "$logs/$tag.log" 2>&1
  local rc=$?
  local seconds
  seconds=$(awk -v start="$start" -v end="$EPOCHREALTIME" 'BEGIN { printf "%.1f", end - start }')
  echo "ELAPSED $seconds s" >> "$logs/$tag.log"
  echo "$tag $seconds" > "$logs/$tag.time"
  echo $rc > "$logs/$tag.rc"
}
export -f run_one
export binary logs LINK_TESTS LINK_BINARY

suite_lines() {
  grep -v '^\s*#' "$suite" | awk 'NF >= 5'
}

# Longest first, so that no long test starts last. The seconds come from the last
# run in LOG_DIR, else from ESTIMATES, and a line found in neither goes first.
longest_first() {
  { cat "$previous"; cat "$estimates" 2> /dev/null; echo "--"; cat; } |
    awk '!lines { if ($1 == "--") lines = 1; else if ($1 !~ /^#/ && !($1 in cost)) cost[$1] = $2; next }
      { tag = $1 "_" $2 "_" $3 "_" $4; print (tag in cost ? cost[tag] : 1e9), $1, $2, $3, $4 }' |
    sort -s -k1,1gr | cut -d' ' -f2-
}

start=$SECONDS
suite_lines | longest_first | xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _
wall=$((SECONDS - start))

passed=0
failed=0
known_failed=0
unlisted=0
while read -r name cable ppm seed status reason; do
  tag="${name}_${cable}_${ppm}_${seed}"
  log="$logs/$tag.log"
  rc=$(cat "$logs/$tag.rc" 2>/dev/null || echo missing)
  cat "$logs/$tag.time" >> "$logs/times.txt" 2>/dev/null
  verdict=$(grep -m1 '^VERDICT' "$log" 2>/dev/null || true)
  if [ "$rc" = 0 ] && [[ "$verdict" == *": PASSED" ]]; then
    passed=$((passed + 1))
    if [ "$status" = known ]; then
      echo "PASS  $tag (listed as a known failure: unlist it)"
    else
      echo "PASS  $tag"
    fi
  else
    failed=$((failed + 1))
    cause=$(grep -m1 -E '^(MISMATCH|ERROR)|%Error|%Fatal|FATAL' "$log" 2>/dev/null || echo "exit $rc, no verdict")
    if [ "$status" = known ]; then
      known_failed=$((known_failed + 1))
      echo "FAIL  $tag (listed known failure: $reason): $cause"
    else
      unlisted=$((unlisted + 1))
      echo "FAIL  $tag: $cause"
    fi
  fi
done < <(suite_lines)

total=$((passed + failed))
[ "$known_failed" -gt 0 ] && echo "$known_failed of the failures are listed known failures"
echo "$passed passed, $failed failed"
if [ -s "$logs/times.txt" ]; then
  sort -k2,2gr "$logs/times.txt" | awk -v wall="$wall" -v jobs="$jobs" '
    { sum += $2; if (NR == 1) longest = $1 " " $2 " s" }
    END { printf "%d s on %d jobs for %.0f s of tests, longest %s\n", wall, jobs, sum, longest }'
fi
[ "$total" -gt 0 ] || { echo "no test ran"; exit 1; }
[ "$unlisted" -eq 0 ] || exit 1
exit 0
