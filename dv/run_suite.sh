#!/bin/sh
# Top-level test suite runner
# usage: run_suite.sh <build dir> <tb|dir> <st|smt2>
# ONLY=<test> runs the one listed test of that name, and STOP_ON_FAIL=1
# stops the list at its first failing test.
build=$1
bench=$2
variant=$3
known=dv/known_failures.lst
. dv/known.sh
obj=$build/$bench-$variant
parallel=${PARALLEL:-4}
limit=${TEST_TIMEOUT:-2400}

case "$bench" in
  tb) top=tb_top; files=dv/tb/tb.f; define=-DRBH_TB_SMT2; list=dv/tests/tests_$variant.lst ;;
  *) top=tb_$bench; files=dv/$bench/$bench.f; define=-DRBH_DIR_SMT2; list=dv/$bench/tests_$variant.lst ;;
esac
[ "$variant" = smt2 ] || define=""

# Run one test and print its verdict
if [ "${4:-}" = "--test" ]; then
  name=$5
  seed=$6
  run=$obj/$name-$seed
  log=$run.log
  coverage=""
  [ "${COVERAGE:-0}" != 0 ] && coverage="+verilator+coverage+file+$obj/coverage/$name-$seed.dat"
  timeout "$limit" "$obj/V$top" +verilator+rand+reset+2 +test="$name" +seed="$seed" \
    $coverage > "$log" 2>&1
  status=$?
  summary=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$log" | tail -1)
  [ $status -eq 124 ] && summary="timed out after ${limit}s"
  [ -n "$summary" ] || { status=1; summary="no summary line"; }
  known_verdict "$bench-$variant $name" "$log" "$status" "$summary"
  echo "$verdict" > "$run.verdict"
  {
    echo "top: $bench $variant $name $verdict${note:+ $note} $summary"
    [ $verdict = FAIL ] && grep -E '^(ERROR|%Error|\[[0-9]+\] FAIL)' "$log" | head -5
    [ $verdict = FAIL ] && tail -5 "$log"
    if [ $verdict = XPASS ]; then
      echo "top: $bench $variant $name passes, so remove this line from $known:"
      grep "^$bench-$variant $name " "$known" | sed 's/^/  /'
    fi
    grep '^MEASURE ' "$log" | sed "s/^/top: $bench $variant /"
  } > "$run.report"
  cat "$run.report"

  # Stop the list at the first failure when asked, a time-out is not one
  [ -n "${STOP_ON_FAIL:-}" ] && [ $verdict = FAIL ] && [ $status -ne 124 ] && exit 255
  exit 0
fi

# Build the testbench for this variant once
mkdir -p "$obj"
rm -rf "$obj/coverage"
instrument=""
if [ "${COVERAGE:-0}" != 0 ]; then
  instrument="--coverage-line --coverage-user"
  mkdir -p "$obj/coverage"
fi

# Compile the model at -Og and the rest without optimization, without DFG
# gcc takes about five times as long on the model files at -Os as at -Og,
# and the tests then run about as fast as at -O1. The test programs and the
# files that run once stay at -O0 (dv/compile.mk). DFG numbers its
# temporaries across the whole model, so with it a mutant copy differs from
# this build in nearly every generated file and misses the compiler cache.
# DFG=1 switches it back on.
dfg=-fno-dfg
[ "${DFG:-0}" = 1 ] && dfg=""
optimize="RBH_OPT_FAST=-Og OPT_SLOW=-O0 OPT_GLOBAL=-O0"

# Keep every generated file a compile job of its own
# A plain -j also sets the number of output groups, which pastes the whole
# testbench into that many files of tens of megabytes each. The passes of
# Verilator itself run on one thread, because in parallel they spin on a
# loaded machine.
echo "top: build $bench $variant testbench"
# Print warnings of the testbench build without stopping it, because the
# RTL is held to zero warnings by make lint and the testbench waives its own.
start=$(date +%s)
if ! verilator --cc --exe --build --timing --assert -Wall -Wno-fatal $instrument $dfg \
    --x-initial unique --x-assign unique \
    --build-jobs "${JOBS:-2}" --output-groups 0 --verilate-jobs 1 \
    -MAKEFLAGS "-f $(pwd)/dv/compile.mk $optimize" \
    -Irtl/include -Idv/$bench $define -f rtl/rbh_sva.f -f $files --top-module $top \
    dv/sim_main.cpp \
    -Mdir "$obj" > "$obj/build.log" 2>&1; then
  tail -30 "$obj/build.log"
  echo "top: $bench $variant build FAILED"
  exit 1
fi
echo "top: built $bench $variant in $(($(date +%s) - start)) s"

# Run the listed tests in parallel on the one binary
grep -Ev '^[[:space:]]*(#|$)' "$list" | awk -v only="${ONLY:-}" '
  only == "" || $1 == only { print $1, $2 }' > "$obj/tests"
if [ ! -s "$obj/tests" ]; then
  echo "top: no $bench $variant test selected"
  exit 1
fi
rm -f "$obj"/*.verdict
echo "top: run $(wc -l < "$obj/tests") $bench $variant tests, $parallel at a time"
xargs -P "$parallel" -L 1 sh "$0" "$build" "$bench" "$variant" --test < "$obj/tests"

# Count the verdicts, a missing one is a failure
pass=0; fail=0; xfail=0; xpass=0
while read -r name seed; do
  verdict=$(cat "$obj/$name-$seed.verdict" 2>/dev/null)
  case "$verdict" in
    PASS) pass=$((pass + 1)) ;;
    XFAIL) xfail=$((xfail + 1)) ;;
    XPASS) xpass=$((xpass + 1)) ;;
    FAIL) fail=$((fail + 1)) ;;
    *) echo "top: $bench $variant $name FAIL no verdict"; fail=$((fail + 1)) ;;
  esac
done < "$obj/tests"

echo "top: $bench $variant $pass passed, $fail failed, $xfail known failures, $xpass unexpected passes"

# Fail on an unexpected pass too, so that the known-failure list stays current
[ $xpass -eq 0 ] || echo "top: $bench $variant FAILED, $xpass listed known failures pass"
[ $fail -eq 0 ] && [ $xpass -eq 0 ]
