#!/bin/sh
# Mutant runner
set -u

table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
enabled=${MUTANT_ENABLED:-dv/mutants/enabled.lst}
build=${MUTANT_BUILD:-build/mutants}
parallel=${MUTANT_PARALLEL:-4}
limit=${MUTANT_TIMEOUT:-1200}

# Pass no compile levels of its own by default, so that a copy is compiled
# like the test build of its testbench and takes its objects from the cache
cflags=${MUTANT_MAKEFLAGS-}

# Build copies with the coverage setting of the test builds, for the same reason
coverage=${COVERAGE:-1}

mkdir -p "$build"
build=$(cd "$build" && pwd)
root=$(pwd)

# Tests of the areas of a top-level table, and the suites to run them on
areatests=${MUTANT_AREA_TESTS:-dv/mutants/tests_top.lst}
only=${MUTANT_SUITES:-}

# Let a row of a top-level table recompile only the C++ files that its
# fault changes. Under make the cache of the Makefile is kept, so that the
# rows find the objects of the test builds, which use the same flags.
if [ -z "${MUTANT_CCACHE+set}" ] && [ -z "${CCACHE_DIR:-}" ] && command -v ccache > /dev/null 2>&1; then
  MUTANT_CCACHE=$build/ccache
fi
export MUTANT_CCACHE
dfg=${MUTANT_DFG:-0}
if [ -n "${MUTANT_CCACHE:-}" ]; then
  export CCACHE_DIR=$MUTANT_CCACHE OBJCACHE=ccache CCACHE_BASEDIR=${CCACHE_BASEDIR:-$root}
  export CCACHE_NOHASHDIR=1 CCACHE_PCH_EXTSUM=1
  export CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime
fi

# Print one field of a table row
field() {
  awk -F '\t' -v id="$1" -v n="$2" '$1 == id { print $n; exit }' "$table"
}

# Apply one row to a fresh copy of the tree
apply_row() {
  id=$1
  dir=$build/$id
  file=$(field "$id" 3)
  line=$(field "$id" 4)
  rm -rf "$dir"
  mkdir -p "$dir/tree"
  cp -R rtl dv "$dir/tree/"

  # Match the old text at its line, or at the nearest line holding it
  awk -F '\t' -v id="$id" '$1 == id { print $7; print $8 }' "$table" > "$dir/text"
  awk -v line="$line" -v textfile="$dir/text" '
    function trim(s) { sub(/^[ \t]+/, "", s); sub(/[ \t]+$/, "", s); return s }
    BEGIN {
      getline old < textfile
      getline new < textfile
      old = trim(old)
    }
    {
      body[NR] = $0
      distance = NR > line ? NR - line : line - NR
      if (trim($0) == old && (!at || distance < best)) { at = NR; best = distance }
    }
    END {
      if (!at) exit 3
      for (i = 1; i <= NR; i++) {
        if (i == at) {
          match(body[i], /^[ \t]*/)
          print substr(body[i], 1, RLENGTH) new
        } else {
          print body[i]
        }
      }
    }
  ' "$file" > "$dir/mutated" || return 1
  cp "$dir/mutated" "$dir/tree/$file"
  ! cmp -s "$file" "$dir/tree/$file"
}

# Build and run one row in its copy and print its verdict
# Only the simulation runs under the time limit. A build on a loaded machine
# can take many times its usual length and is bounded by the limit of CI.
run_row() {
  id=$1
  dir=$build/$id
  test=$(field "$id" 9)
  file=$(field "$id" 3)
  start=$(date +%s)
  built_in=""
  area_verdict=""
  killer=""

  if ! apply_row "$id"; then
    verdict=GONE
  else
    # A test named suite/test runs at the top level, any other name is a unit
    case "$test" in
      */*)
        suite=${test%%/*}
        (cd "$dir/tree" && env JOBS=1 PARALLEL=1 COVERAGE="$coverage" TEST_TIMEOUT="$limit" MAKEFLAGS="$cflags" \
          ONLY="${test#*/}" sh dv/run_suite.sh "$dir/obj" ${suite%-*} ${suite#*-}) > "$dir/run.log" 2>&1
        label="top: ${suite%-*} ${suite#*-} ${test#*/}"
        built="top: ${suite%-*} ${suite#*-} build FAILED"
        ;;
      *:*)
        run_area "$id" "$test"
        ;;
      *)
        (cd "$dir/tree" && env JOBS=1 COVERAGE="$coverage" TEST_TIMEOUT="$limit" MAKEFLAGS="$cflags" \
          sh dv/run_unit.sh "$dir/obj" "$test") > "$dir/run.log" 2>&1
        label="unit: $test"
        built="unit: $test build FAILED"
        ;;
    esac

    # Read the verdict, a timeout of the test is no kill
    built_in=$(sed -n 's/^[a-z]*: built .* in \([0-9]*\) s$/\1/p' "$dir/run.log" | tail -1)
    if [ -n "$area_verdict" ]; then
      verdict=$area_verdict
      built_in=$(sed -n 's/^top: built .* in \([0-9]*\) s$/\1/p' "$dir/run.log" | awk '{ n += $1 } END { print n + 0 }')
    elif grep -q "^$label .*timed out after" "$dir/run.log"; then
      verdict=TIMEOUT
    elif grep -qF "$built" "$dir/run.log"; then
      verdict=NOBUILD
    elif grep -Eq "^$label (FAIL|XFAIL) " "$dir/run.log"; then
      verdict=KILLED
    elif grep -Eq "^$label (PASS|XPASS) " "$dir/run.log"; then
      verdict=SURVIVED
      [ "$(field "$id" 10)" = WAIVED ] && verdict=WAIVED
    else
      verdict=NORESULT
    fi
  fi

  seconds=$(($(date +%s) - start))
  build_seconds=${built_in:-0}
  test_seconds=$((seconds - build_seconds))

  # Drop the copy of a killed row to save space
  if [ "$verdict" = KILLED ] && [ -z "${MUTANT_KEEP:-}" ]; then
    rm -rf "$dir/tree" "$dir/obj"
  fi
  printf '%s\t%s\t%s\t%s\t%ds\t%ds\t%s\n' "$id" "$verdict" "$test" "$file" "$build_seconds" "$test_seconds" \
    "$killer" > "$dir/verdict"
  echo "mutant: $id $verdict $test $file${killer:+ by $killer}, build ${build_seconds} s, test ${test_seconds} s"
}

# Build and run one top-level suite in a copy
# Every compile of the copy is logged, so that the hits of the compiler
# cache can be counted for each suite.
suite_build() {
  (cd "$1/tree" && env JOBS=1 PARALLEL=1 COVERAGE="$coverage" TEST_TIMEOUT="$limit" MAKEFLAGS="$cflags" DFG="$dfg" STOP_ON_FAIL=1 \
    CCACHE_STATSLOG="$1/ccache-$2-$3.log" sh dv/run_suite.sh "$1/obj" "$2" "$3")
  if [ -f "$1/ccache-$2-$3.log" ]; then
    hits=$(grep -Ec '^(direct|preprocessed)_cache_hit$' "$1/ccache-$2-$3.log")
    misses=$(grep -c '^cache_miss$' "$1/ccache-$2-$3.log")
    echo "top: $2 $3 compiler cache $hits hits, $misses misses"
  fi
}

# Run the area tests of one suite on an unmutated copy
# The copy sits at the depth of a row's copy, so that its objects fill the
# compiler cache for the rows. A verdict counts only where these tests pass.
run_base() {
  suite=$1
  bench=${suite%-*}
  variant=${suite#*-}
  dir=$build/base-$suite
  case "$bench" in
    tb) list=dv/tests/tests_$variant.lst ;;
    *) list=dv/$bench/tests_$variant.lst ;;
  esac
  rm -rf "$dir"
  mkdir -p "$dir/tree"
  cp -R rtl dv "$dir/tree/"
  awk -v suite="$suite" '$2 == suite && !seen[$3 " " $4]++ { print $3, $4 }' "$areatests" > "$dir/tree/$list"
  echo "mutant: base $suite $(wc -l < "$dir/tree/$list") tests"
  suite_build "$dir" "$bench" "$variant" > "$dir/run.log" 2>&1
  grep -E "^top: (built $bench $variant|$bench $variant (compiler cache|[0-9]+ passed))" "$dir/run.log" | sed "s/^top:/mutant: base/"
  if grep -q "^top: $bench $variant [0-9]* passed, 0 failed, 0 known failures, 0 unexpected" "$dir/run.log"; then
    echo "mutant: base $suite PASS"
    return 0
  fi
  grep "^top: $bench $variant .* FAIL" "$dir/run.log" | sed 's/^top:/mutant: base/'
  echo "mutant: base $suite FAIL"
  return 1
}

# Run a row against the top-level tests of its area, suite by suite
# Each suite is built in the copy with its list cut down to the area's
# tests. The first suite with a failing test kills the row, and a test that
# reaches the wall-clock limit is no kill, so the next suite still runs.
run_area() {
  id=$1
  area=$2
  dir=$build/$id
  suites=$(awk -v area="$area" -v only=" $only " '
    $1 == area && (only == "  " || index(only, " " $2 " ")) && !seen[$2]++ { print $2 }' "$areatests")
  if [ -z "$suites" ]; then
    echo "mutant: $id area $area has no tests in $areatests" > "$dir/run.log"
    area_verdict=NORESULT
    return
  fi
  : > "$dir/run.log"
  timeouts=0
  for suite in $suites; do
    bench=${suite%-*}
    variant=${suite#*-}
    case "$bench" in
      tb) list=dv/tests/tests_$variant.lst ;;
      *) list=dv/$bench/tests_$variant.lst ;;
    esac
    awk -v area="$area" -v suite="$suite" '$1 == area && $2 == suite { print $3, $4 }' "$areatests" \
      > "$dir/tree/$list"
    echo "mutant: $id $suite $(wc -l < "$dir/tree/$list") tests" >> "$dir/run.log"
    suite_build "$dir" "$bench" "$variant" >> "$dir/run.log" 2>&1
    if grep -q "^top: $bench $variant build FAILED" "$dir/run.log"; then
      area_verdict=NOBUILD
      return
    fi
    killer=$(awk -v bench="$bench" -v variant="$variant" -v suite="$suite" '
      $1 == "top:" && $2 == bench && $3 == variant && $5 == "FAIL" && !/timed out after/ {
        print suite "/" $4; exit
      }' "$dir/run.log")
    if [ -n "$killer" ]; then
      area_verdict=KILLED
      return
    fi
    grep -q "^top: $bench $variant .*timed out after" "$dir/run.log" && timeouts=$((timeouts + 1))
    grep -q "^top: $bench $variant [0-9]* passed" "$dir/run.log" || { area_verdict=NORESULT; return; }
  done
  area_verdict=SURVIVED
  [ $timeouts -gt 0 ] && area_verdict=TIMEOUT
  [ "$area_verdict" = SURVIVED ] && [ "$(field "$id" 10)" = WAIVED ] && area_verdict=WAIVED
}

# Serve the parallel workers
if [ "${1:-}" = "--row" ]; then
  run_row "$2"
  exit 0
fi
if [ "${1:-}" = "--base" ]; then
  run_base "$2"
  exit $?
fi

# Show each applied row without building
dry=0
if [ "${1:-}" = "-n" ]; then
  dry=1
  shift
fi

# Pick the rows
if [ $# -eq 0 ]; then
  rows=$(awk -F '\t' -v list="$enabled" '
    BEGIN { while ((getline name < list) > 0) if (name != "" && name !~ /^#/) on[name] = 1 }
    $1 ~ /^[a-z][0-9]+$/ && ($9 in on) { print $1 }' "$table")
elif [ "$1" = "all" ]; then
  rows=$(awk -F '\t' '$1 ~ /^[a-z][0-9]+$/ { print $1 }' "$table")
else
  rows=$*
fi
if [ -z "$rows" ]; then
  echo "mutant: no rows selected"
  exit 1
fi

if [ $dry -eq 1 ]; then
  for id in $rows; do
    if apply_row "$id"; then
      file=$(field "$id" 3)
      echo "mutant: $id $file"
      diff "$file" "$build/$id/tree/$file" | sed -n 's/^[<>]/  &/p'
    else
      echo "mutant: $id GONE"
    fi
    rm -rf "${build:?}/$id/tree"
  done
  exit 0
fi

# Start the rows of the largest testbenches first
# A build takes longer the more source its testbench reads, so ordering by
# size keeps a long build from starting last and running alone.
order=$(for id in $rows; do
  test=$(field "$id" 9)
  case "$test" in
    */* | *:*) size=1000000000 ;;
    *) size=$(cat $(cat "dv/unit/$test/tb.f") 2>/dev/null | wc -c) ;;
  esac
  echo "$size $id"
done | sort -s -k1,1nr | awk '{ print $2 }')

# Check the unmutated tree on the suites of the top-level rows first
suites=$(for id in $rows; do
  test=$(field "$id" 9)
  case "$test" in
    *:*) awk -v area="$test" -v only=" $only " '
           $1 == area && (only == "  " || index(only, " " $2 " ")) { print $2 }' "$areatests" ;;
  esac
done | sort -u)
if [ -n "$suites" ] && [ "${MUTANT_BASE:-1}" != 0 ]; then
  echo "mutant: checking the unmutated tree on" $suites
  if ! echo "$suites" | xargs -P "$parallel" -n 1 sh "$root/dv/mutants/run.sh" --base; then
    echo "mutant: the unmutated tree fails its area tests, no row is run"
    exit 1
  fi
fi

# Run the rows in parallel
count=$(echo "$rows" | wc -w)
echo "mutant: running $count rows, $parallel at a time, largest testbench first"
begin=$(date +%s)
echo "$order" | xargs -P "$parallel" -n 1 sh "$root/dv/mutants/run.sh" --row

# Sum up
for id in $rows; do
  cat "$build/$id/verdict" 2>/dev/null || printf '%s\tLOST\n' "$id"
done > "$build/results.tsv"
killed=$(awk -F '\t' '$2 == "KILLED"' "$build/results.tsv" | wc -l)
survived=$(awk -F '\t' '$2 == "SURVIVED" || $2 == "TIMEOUT"' "$build/results.tsv" | wc -l)
broken=$(awk -F '\t' '$2 == "NOBUILD" || $2 == "GONE" || $2 == "LOST" || $2 == "NORESULT"' "$build/results.tsv" | wc -l)
echo "mutant: $(($(date +%s) - begin))s wall clock"
awk -F '\t' '$2 != "KILLED" { print "mutant: not killed " $1 " " $2 }' "$build/results.tsv"

# Report waived survivors without failing
waived=$(awk -F '\t' '$2 == "WAIVED"' "$build/results.tsv" | wc -l)
if [ "$waived" -gt 0 ]; then
  echo "mutant: $waived survivors waived"
fi

# Flag rows that must leave the table
if [ "$broken" -gt 0 ]; then
  echo "mutant: $broken rows not built or gone, redraw them"
fi
echo "$killed killed, $survived survived"
[ "$survived" -eq 0 ] && [ "$broken" -eq 0 ]
