#!/usr/bin/env bash
# Apply each mutant of the table to its own copy of the tree and run its tests.
# A mutant is killed when a test prints TEST FAIL or an assertion fires; a build
# error, a time-out or a pass is no kill.
set -u
root=$(pwd)
table=$(realpath "${MUTANT_TABLE:-dv/mutants/mutants.tsv}")
out=$(realpath -m "${BUILD:-build}/mutants")
jobs=${MUTANT_JOBS:-4}
mkdir -p "$out"

# Verilator writes one C++ file per split instead of grouping them, so ccache
# serves every file that a mutant leaves unchanged from the unmutated build.
export VERILATOR="${VERILATOR:-verilator} --output-groups 0"
if command -v ccache >/dev/null; then
  export OBJCACHE=ccache CCACHE_DIR="$out/ccache" CCACHE_BASEDIR="$out"
fi

copy_tree() {
  mkdir -p "$1"
  (cd "$root" && git ls-files -z -co --exclude-standard | xargs -0 cp --parents -t "$1" 2>/dev/null)
}

# Prints pass, fail, no-build or no-verdict
run_test() {
  local dir=$1 test=$2 log=$3
  timeout "${MUTANT_TIMEOUT:-1500}" make -C "$dir" -s --no-print-directory "$test" BUILD="$dir/build" >"$log" 2>&1
  local status=$?
  if grep -q '^TEST FAIL\|Assertion failed' "$log"; then
    echo fail
  elif [ "$status" -eq 0 ] && grep -q '^TEST PASS' "$log"; then
    echo pass
  elif grep -q 'Exiting due to\|: error:' "$log"; then
    echo no-build
  else
    echo no-verdict
  fi
}

run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 tests=$6 status=$7
  local src="$out/$id/src" start=$SECONDS verdict=survived by=- at result
  if [ "$status" = waived ]; then
    echo "$id	waived	-	0"
    return
  fi
  rm -rf "$out/$id"
  copy_tree "$src"

  # The row's text at the matching line nearest to the one it was drawn from
  at=$(OLD="$old" LINE="$line" awk '{ text = $0; sub(/^[ \t]+/, "", text) }
    text == ENVIRON["OLD"] { d = NR - ENVIRON["LINE"]; d = d < 0 ? -d : d
      if (found == "" || d < best) { best = d; found = NR } }
    END { print found }' "$src/$file")
  if [ -z "$at" ]; then
    echo "$id	gone	-	0"
    return
  fi
  OLD="$old" NEW="$new" LINE="$at" perl -pi -e 'if ($. == $ENV{LINE}) { s/\Q$ENV{OLD}\E/$ENV{NEW}/ }' "$src/$file"

  # An equivalent mutant is proved again with its eqy configuration instead of tests
  if [ "$status" = equivalent ]; then
    sed "s|@gold@|$root|g; s|@gate@|$src|g" "$root/dv/mutants/$id.eqy" >"$out/$id/$id.eqy"
    if (cd "$out/$id" && eqy -f "$id.eqy" >"$out/$id.eqy.log" 2>&1); then
      verdict=equivalent by=eqy
    else
      verdict=no-verdict by=eqy
    fi
    tests=
  fi

  for test in ${tests//,/ }; do
    result=$(run_test "$src" "$test" "$out/$id.$test.log")
    case $result in
      pass) ;;
      fail) verdict=killed by=$test; break ;;
      *) verdict=$result by=$test; break ;;
    esac
  done
  [ "$verdict" = killed ] && rm -rf "$out/$id"
  echo "$id	$verdict	$by	$((SECONDS - start))"
}
export -f copy_tree run_test run_one
export root out

rows=$(tail -n +2 "$table" | awk -F'\t' -v filter="${MUTANT_FILTER:-.}" '$2 ~ filter')

# Every test must pass on the unmutated tree, and its builds seed the cache
[ -n "$rows" ] || { echo "mutants: no row matches"; exit 1; }
start=$SECONDS
rm -rf "$out/base"
copy_tree "$out/base"
cut -f7 <<<"$rows" | tr ',' '\n' | sort -u | xargs -P "$jobs" -I{} \
  bash -c 'echo "{} $(run_test "$out/base" {} "$out/base.{}.log")"' | sort >"$out/baseline.txt"
echo "mutants: baseline took $((SECONDS - start)) s"
if grep -v ' pass$' "$out/baseline.txt"; then
  echo "mutants: the tests above do not pass without a mutant"
  exit 1
fi

cut -f1-3,5-8 <<<"$rows" | tr '\t\n' '\0\0' | xargs -0 -n 7 -P "$jobs" bash -c 'run_one "$@"' _ |
  sort | tee "$out/results.tsv"

total=$(wc -l <"$out/results.tsv")
for verdict in killed equivalent waived; do
  echo "mutants: $(grep -c "	$verdict	" "$out/results.tsv") of $total $verdict"
done
echo "mutants: finished in $((SECONDS - start)) s"
[ "$total" -gt 0 ] && ! grep -qv '	\(killed\|equivalent\|waived\)	' "$out/results.tsv"
