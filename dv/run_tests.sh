#!/usr/bin/env bash
# Run make test targets in parallel and summarize; known failures come from the README table.
set -u
build=${BUILD:-build}
jobs=${TEST_JOBS:-${NPROC:-$(nproc)}}
mkdir -p "$build/logs"

run_one() {
  local target=$1 log="$build/logs/$1.log" start=$SECONDS cpu TIMEFORMAT=%U+%S
  cpu=$( { time timeout -k 30 "${TEST_TIMEOUT:-1800}" make -s --no-print-directory "$target" >"$log" 2>&1
    echo "status $?" >"$log.status"; } 2>&1 | awk -F+ '{ printf "%.0f", $1 + $2 }')
  if grep -qx 'status 0' "$log.status" && grep -q '^TEST PASS' "$log" && ! grep -q '^TEST FAIL' "$log"; then
    echo "PASS $target $((SECONDS - start)) $cpu"
  else
    echo "FAIL $target $((SECONDS - start)) $cpu"
  fi
  rm -f "$log.status"
}
export -f run_one
export build

# The coverage report reads the verdicts from the results file, and the wall
# and CPU times (s) go to the log
timed=$(printf '%s\n' "$@" | xargs -P "$jobs" -I{} bash -c 'run_one {}' | sort)
awk '{ printf "%-4s %-40s %6s s %6s s CPU\n", $1, $2, $3, $4 }' <<<"$timed"
results=$(cut -d' ' -f1,2 <<<"$timed")
echo "$results" >"$build/results.txt"
grep -h '^FIGURE' "$build"/logs/*.log 2>/dev/null | sort -u

passed=0 failed=0 known=0 unexpected=0
while read -r verdict target rest; do
  if [ -n "$rest" ] || [ -z "$target" ] || ! [[ $verdict =~ ^(PASS|FAIL)$ ]]; then
    echo "unparsed result line: $verdict $target $rest"
    unexpected=$((unexpected + 1))
  elif [ "$verdict" = PASS ]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
    if grep -q "^| \(failing\|unconfirmed\) test | \`$target\` |" README.md; then
      known=$((known + 1))
    else
      unexpected=$((unexpected + 1))
      echo "unexpected failure: $target (log: $build/logs/$target.log)"
      tail -n 15 "$build/logs/$target.log" | sed 's/^/  | /'
    fi
  fi
done <<<"$results"

# A test whose runner died leaves no line at all
if [ $((passed + failed)) -ne $# ]; then
  echo "results for $((passed + failed)) of $# tests"
  unexpected=$((unexpected + 1))
fi

echo "summary: $passed passed, $failed failed ($known of the failures are known issues)"
[ "$unexpected" -eq 0 ] && [ $((passed + failed)) -gt 0 ]
