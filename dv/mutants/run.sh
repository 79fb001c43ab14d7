#!/usr/bin/env bash
# Apply each mutant of the table to its own copy of the tree and run its tests.
# A mutant is killed when a test prints TEST FAIL or an assertion fires; a build
# error, a time-out or a pass is no kill.
set -u
root=$(pwd)
table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
out=$(realpath -m "${BUILD:-build}/mutants")
jobs=${MUTANT_JOBS:-4}
mkdir -p "$out"

run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 tests=$6
  local src="$out/$id/src" log="$out/$id.log"
  rm -rf "$out/$id"
  mkdir -p "$src"
  (cd "$root" && git ls-files -z | xargs -0 cp --parents -t "$src")
  local text
  text=$(sed -n "${line}p" "$src/$file" | sed 's/^[[:space:]]*//')
  if [ "$text" != "$old" ]; then
    echo "$id	gone	line $line of $file no longer reads as in the table"
    return
  fi
  OLD="$old" NEW="$new" LINE="$line" perl -pi -e 'if ($. == $ENV{LINE}) { s/\Q$ENV{OLD}\E/$ENV{NEW}/ }' "$src/$file"
  : >"$log"
  local verdict="survived" by="-"
  for t in ${tests//,/ }; do
    echo "== $t" >>"$log"
    timeout "${MUTANT_TIMEOUT:-1500}" make -C "$src" -s --no-print-directory "$t" BUILD="$src/build" TEST_JOBS=1 >>"$log" 2>&1
    if grep -q '^TEST FAIL\|Assertion failed' "$log"; then
      verdict="killed" by=$t
      break
    fi
    if ! grep -q '^TEST PASS' "$log"; then
      verdict="no-verdict" by=$t
      break
    fi
  done
  echo "$id	$verdict	$by"
}
export -f run_one
export root out

tail -n +2 "$table" | while IFS=$'\t' read -r id file line class old new tests rest; do
  [[ $file =~ ${MUTANT_FILTER:-.} ]] || continue
  printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$old" "$new" "$tests"
done | xargs -0 -n 6 -P "$jobs" bash -c 'run_one "$@"' _ | sort | tee "$out/results.tsv"

killed=$(grep -c '	killed	' "$out/results.tsv")
total=$(wc -l <"$out/results.tsv")
waived=$(grep -c '	waived	' "$table")
echo "mutants: $killed of $total killed, $waived waived in the table"
awk -F'\t' 'NR > 1 && $8 == "waived" { print $1 }' "$table" >"$out/waived.txt"
unexplained=$(grep -v '	killed	' "$out/results.tsv" | cut -f1 | grep -vxFf "$out/waived.txt" | wc -l)
[ "$total" -gt 0 ] && [ "$unexplained" -eq 0 ]
