#!/usr/bin/env bash
# Apply each mutant of the table to its own copy of the tree and run its tests.
# A mutant is killed when a test prints TEST FAIL or an assertion fires; a build
# error, a time-out or a pass is no kill.
#   MUTANT_MODE=all   the row's tests in order until one kills it (default)
#   MUTANT_MODE=kill  only the test in the row's kill column, where it names one
set -u
root=$(pwd)
table=$(realpath "${MUTANT_TABLE:-dv/mutants/mutants.tsv}")
build=${BUILD:-build}
out=$(realpath -m "$build/mutants")
mode=${MUTANT_MODE:-all}
jobs=${MUTANT_JOBS:-${NPROC:-$(nproc)}}
mkdir -p "$out"

# Mutants build and run like the coverage pass. Each copy keeps the pass's
# build folder at the same place in its tree, so ccache serves every compile
# that a mutant leaves unchanged from the pass's own builds.
case $build in
  /*) cov_build=build/cov skip=":(exclude)build" ;;
  *) cov_build=$build/cov skip=":(exclude)$build" ;;
esac
export CCACHE_DIR="${CCACHE_DIR:-$(realpath -m "$build")/ccache}" CCACHE_BASEDIR="$root"
cache_from=$(realpath -m "$build/cov")

copy_tree() {
  mkdir -p "$1"
  (cd "$root" && git ls-files -z -co --exclude-standard -- . "$skip" |
    xargs -0 cp --parents -t "$1" 2>/dev/null)
}

# Runs a command with its output to a log, and prints its exit status and CPU
# time (user plus system) in seconds
timed() {
  local log=$1 cpu TIMEFORMAT=%U+%S
  shift
  cpu=$( { time "$@" >"$log" 2>&1; echo "status $?" >"$log.status"; } 2>&1 | awk -F+ '{ print $1 + $2 }')
  echo "$(sed -n 's/^status //p' "$log.status") $cpu"
  rm -f "$log.status"
}

# Prints pass, fail (a kill), no-build, time-out or no-verdict, and the CPU
# times of the run and of the build in seconds
run_test() {
  local dir=$1 test=$2 log=$3 status cpu build
  read -r status build < <(timed "${log%.log}.build.log" timeout -k 30 "${MUTANT_BUILD_TIMEOUT:-1800}" \
    make -C "$dir" -s --no-print-directory "bin-$test" BUILD="$cov_build" COVERAGE=1 VL_CACHE_FROM="$cache_from")
  if [ "$status" -eq 124 ] || [ "$status" -eq 137 ]; then
    echo time-out 0 "$build"
    return
  elif [ "$status" -ne 0 ]; then
    echo no-build 0 "$build"
    return
  fi
  read -r status cpu < <(timed "$log" timeout -k 30 "${MUTANT_TIMEOUT:-1200}" \
    make -C "$dir" -s --no-print-directory "$test" BUILD="$cov_build" COVERAGE=1)
  if [ "$status" -eq 124 ] || [ "$status" -eq 137 ]; then
    echo time-out "$cpu" "$build"
  elif grep -q '^TEST FAIL\|Assertion failed' "$log"; then
    echo fail "$cpu" "$build"
  elif [ "$status" -eq 0 ] && grep -q '^TEST PASS' "$log"; then
    echo pass "$cpu" "$build"
  else
    echo no-verdict "$cpu" "$build"
  fi
}

run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 tests=$6 kill=$7 status=$8
  local src="$out/$id/src" start=$SECONDS verdict=survived by=- at result cpu=0 build=0

  # The row's text at the matching line nearest to the one it was drawn from
  at=$(OLD="$old" LINE="$line" awk '{ text = $0; sub(/^[ \t]+/, "", text) }
    text == ENVIRON["OLD"] { d = NR - ENVIRON["LINE"]; d = d < 0 ? -d : d
      if (found == "" || d < best) { best = d; found = NR } }
    END { print found }' "$root/$file" 2>/dev/null)
  [ -z "$at" ] || [ "$at" = "$line" ] || echo "$id $file $line $at" >"$out/$id.moved"
  if [ "$status" = waived ]; then
    echo "$id	waived	-	0	0	0"
    return
  fi
  if [ -z "$at" ]; then
    echo "$id	gone	-	0	0	0"
    return
  fi
  rm -rf "${out:?}/$id"
  copy_tree "$src"
  OLD="$old" NEW="$new" LINE="$at" perl -pi -e 'if ($. == $ENV{LINE}) { s/\Q$ENV{OLD}\E/$ENV{NEW}/ }' "$src/$file"
  if cmp -s "$root/$file" "$src/$file"; then
    echo "$id	not-applied	-	0	0	0"
    return
  fi

  # An equivalent mutant is proved again with its eqy configuration instead of tests
  if [ "$status" = equivalent ]; then
    sed "s|@gold@|$root|g; s|@gate@|$src|g" "$root/dv/mutants/$id.eqy" >"$out/$id/$id.eqy"
    if (cd "$out/$id" && eqy -f "$id.eqy" >"$out/$id.eqy.log" 2>&1); then
      verdict=equivalent by=eqy
    else
      verdict=no-verdict by=eqy
    fi
    tests=
  elif [ "$mode" = kill ] && [ -n "$kill" ]; then
    tests=$kill
  fi

  for test in ${tests//,/ }; do
    read -r result cpu build < <(run_test "$src" "$test" "$out/$id.$test.log")
    case $result in
      pass) ;;
      fail) verdict=killed by=$test; break ;;
      *) verdict=$result by=$test; break ;;
    esac
  done
  rm -rf "${src:?}/$cov_build"
  [ "$verdict" != killed ] || rm -rf "${out:?}/$id"
  echo "$id	$verdict	$by	$((SECONDS - start))	$cpu	$build"
}
export -f copy_tree timed run_test run_one
export root build out mode cov_build skip cache_from

# Rows named in MUTANT_FIRST start first, so that no long row is left running
# alone at the end
rows=$(tail -n +2 "$table" | awk -F'\t' -v filter="${MUTANT_FILTER:-.}" -v first=" ${MUTANT_FIRST:-} " \
  '$2 ~ filter { at = index(first, " " $1 " "); print (at ? at : length(first)) "\t" $0 }' | sort -s -n -k1,1 | cut -f2-)
[ -n "$rows" ] || { echo "mutants: no row matches"; exit 1; }
count=$(wc -l <<<"$rows")

# Every test must pass on the unmutated tree, because a test that already
# fails proves nothing about a mutant. CI takes the verdicts of its coverage
# pass; otherwise the tests run here, and their builds seed the cache.
if [ "$mode" = kill ]; then
  needed=$(awk -F'\t' '$9 == "" { print ($8 == "" ? $7 : $8) }' <<<"$rows" | tr ',' '\n' | sort -u | grep .)
else
  needed=$(awk -F'\t' '$9 == "" { print $7 }' <<<"$rows" | tr ',' '\n' | sort -u | grep .)
fi
start=$SECONDS
if [ -n "${MUTANT_BASELINE:-}" ]; then
  for test in $needed; do
    grep -qx "PASS $test" "$MUTANT_BASELINE" 2>/dev/null || echo "$test no passing verdict in $MUTANT_BASELINE"
  done >"$out/baseline.txt"
else
  make -s --no-print-directory -k -j"$jobs" $(sed 's/^/bin-/' <<<"$needed") \
    BUILD="$build/cov" COVERAGE=1 >"$out/base.build.log" 2>&1
  xargs -P "$jobs" -I{} bash -c 'timeout -k 30 "${MUTANT_TIMEOUT:-1200}" make -s --no-print-directory {} \
      BUILD="$build/cov" COVERAGE=1 >"$out/base.{}.log" 2>&1 && grep -q "^TEST PASS" "$out/base.{}.log" ||
      echo "{} fails without a mutant (log: $out/base.{}.log)"' <<<"$needed" >"$out/baseline.txt"
fi
echo "mutants: baseline of $(wc -w <<<"$needed") tests took $((SECONDS - start)) s"
if [ -s "$out/baseline.txt" ]; then
  cat "$out/baseline.txt"
  echo "mutants: the tests above do not pass without a mutant"
  exit 1
fi

rm -f "$out"/*.moved
cache=$(command -v ccache)
[ -z "$cache" ] || ccache -z >/dev/null
cut -f1-3,5-9 <<<"$rows" | tr '\t\n' '\0\0' | xargs -0 -n 8 -P "$jobs" bash -c 'run_one "$@"' _ |
  sort | tee "$out/results.tsv"

total=$(wc -l <"$out/results.tsv")

# Rows whose text now sits on another line, so that the table can be set right
cat "$out"/*.moved 2>/dev/null | sort | while read -r id file line at; do
  echo "mutants: $id text moved in $file from line $line to $at"
done
if [ -n "$cache" ]; then
  ccache --print-stats | awk -F'\t' '$1 ~ /_cache_hit$/ { hit += $2 } $1 == "cache_miss" { miss = $2 }
    END { printf "mutants: the compiler cache served %d of %d compiles\n", hit, hit + miss }'
fi
for verdict in killed equivalent waived; do
  echo "mutants: $(grep -c "	$verdict	" "$out/results.tsv") of $total $verdict"
done
echo "mutants: finished in $((SECONDS - start)) s"
[ "$total" -eq "$count" ] || { echo "mutants: $total results for $count rows"; exit 1; }
! grep -qv '	\(killed\|equivalent\|waived\)	' "$out/results.tsv"
