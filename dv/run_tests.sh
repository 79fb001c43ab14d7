#!/usr/bin/env bash
# Run make test targets in parallel and summarize; known failures come from the README table.
set -u
build=${BUILD:-build}
jobs=${TEST_JOBS:-$(nproc)}
mkdir -p "$build/logs"

run_one() {
  local target=$1 log="$build/logs/$1.log"
  if timeout "${TEST_TIMEOUT:-1800}" make -s --no-print-directory "$target" >"$log" 2>&1 &&
    grep -q '^TEST PASS' "$log" && ! grep -q '^TEST FAIL' "$log"; then
    echo "PASS $target"
  else
    echo "FAIL $target"
  fi
}
export -f run_one
export build

results=$(printf '%s\n' "$@" | xargs -P "$jobs" -I{} bash -c 'run_one {}')
echo "$results" | sort
grep -h '^FIGURE' "$build"/logs/*.log 2>/dev/null | sort -u

passed=0 failed=0 known=0 unexpected=0
while read -r verdict target; do
  [ -n "$target" ] || continue
  if [ "$verdict" = PASS ]; then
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

echo "summary: $passed passed, $failed failed ($known of the failures are known issues)"
[ "$unexpected" -eq 0 ] && [ $((passed + failed)) -gt 0 ]
