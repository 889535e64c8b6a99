#!/usr/bin/env bash
# Run every test of a suite file and count the results
# usage: run_suite.sh SIM_BINARY SUITE_FILE LOG_DIR [JOBS]
# Tests whose names match the regex LINK_TESTS run in LINK_BINARY (the link testbench).
set -u
binary=$1
suite=$2
logs=$3
jobs=${4:-2}

[ -x "$binary" ] || { echo "no simulation binary $binary"; exit 1; }
[ -r "$suite" ] || { echo "no suite file $suite"; exit 1; }
mkdir -p "$logs"
rm -f "$logs"/*.log "$logs"/*.rc

# one run: name cable ppm seed, exit code and log kept per line
run_one() {
  local name=$1 cable=$2 ppm=$3 seed=$4
  local tag="${name}_${cable}_${ppm}_${seed}"
  local test_binary=$binary
  if [ -n "${LINK_TESTS:-}" ] && [[ $name =~ $LINK_TESTS ]]; then
    test_binary=${LINK_BINARY:-}
  fi
  "$test_binary" +TEST="$name" +CABLE="$cable" +PPM="$ppm" +SEED="$seed" \
    +verilator+seed+"$seed" +verilator+rand+reset+2 > "$logs/$tag.log" 2>&1
  echo $? > "$logs/$tag.rc"
}
export -f run_one
export binary logs LINK_TESTS LINK_BINARY

grep -v '^\s*#' "$suite" | awk 'NF >= 5 { print $1, $2, $3, $4 }' |
  xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _

passed=0
failed=0
known_failed=0
unlisted=0
while read -r name cable ppm seed status reason; do
  tag="${name}_${cable}_${ppm}_${seed}"
  log="$logs/$tag.log"
  rc=$(cat "$logs/$tag.rc" 2>/dev/null || echo missing)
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
done < <(grep -v '^\s*#' "$suite" | awk 'NF >= 5')

total=$((passed + failed))
[ "$known_failed" -gt 0 ] && echo "$known_failed of the failures are listed known failures"
echo "$passed passed, $failed failed"
[ "$total" -gt 0 ] || { echo "no test ran"; exit 1; }
[ "$unlisted" -eq 0 ] || exit 1
exit 0
