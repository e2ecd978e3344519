#!/bin/sh
# Long random regression of both tops
set -u
cd "$(dirname "$0")/.."

build=${BUILD:-build}/soak
seeds=${SOAK_SEEDS:-4}
first=${SOAK_FIRST:-101}
items=${SOAK_ITEMS:-2000}
limit=${SOAK_TIMEOUT:-7200}
tests="random_mixed random_backpressure random_credit_starvation random_proto_errors random_reset random_first_cycle random_races random_races_reset"
smt2_tests="random_alternate random_bursts random_stream random_turns"

# Run one test of one top and print its verdict
if [ "${1:-}" = "--run" ]; then
  variant=$2
  test=$3
  seed=$4
  log=$build/$variant/$test-$seed.log
  start=$(date +%s)

  # Keep the simulation in the soak's process group, so that stopping the soak
  # also stops it.
  timeout --foreground "$limit" "$build/$variant/Vtb_top" +verilator+rand+reset+2 +test="$test" \
    +seed="$seed" +items="$items" > "$log" 2>&1
  status=$?
  summary=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$log" | tail -1)
  [ $status -eq 124 ] && summary="timed out after ${limit}s"
  [ -n "$summary" ] || { status=1; summary="no summary line"; }
  verdict=PASS
  [ $status -eq 0 ] || verdict=FAIL
  echo "$variant $test $seed $verdict" > "$build/$variant/$test-$seed.verdict"
  echo "soak: $variant $test seed $seed $verdict $summary ($(($(date +%s) - start)) s)"
  exit 0
fi

# Build the system testbench of each top
begin=$(date +%s)
for variant in st smt2; do
  obj=$build/$variant
  define=""
  [ "$variant" = smt2 ] && define=-DRBH_TB_SMT2
  mkdir -p "$obj"
  rm -f "$obj"/*.verdict
  echo "soak: build $variant testbench"
  # Build like the test suites, one compile job per generated file, with
  # warnings printed but not fatal as there
  if ! verilator --binary --timing --assert -Wall -Wno-fatal \
      --x-initial unique --x-assign unique \
      --build-jobs "${JOBS:-2}" --output-groups 0 --verilate-jobs 1 \
      -MAKEFLAGS "-f $(pwd)/dv/compile.mk" \
      -Irtl/include -Idv/tb $define -f rtl/rbh_sva.f -f dv/tb/tb.f --top-module tb_top \
      -Mdir "$obj" > "$obj/build.log" 2>&1; then
    tail -30 "$obj/build.log"
    echo "soak: $variant build FAILED"
    exit 1
  fi
done

# List the runs seed by seed
# Every test of both tops runs at one seed before the next seed starts. A soak
# stopped early has then still run each test.
seed=$first
while [ "$seed" -lt $((first + seeds)) ]; do
  for test in $tests; do
    for variant in st smt2; do
      echo "$variant $test $seed"
    done
  done
  for test in $smt2_tests; do
    echo "smt2 $test $seed"
  done
  seed=$((seed + 1))
done > "$build/runs"
echo "soak: $(wc -l < "$build/runs") runs of $items items per core, ${JOBS:-2} at a time"
xargs -P "${JOBS:-2}" -L 1 sh "$0" --run < "$build/runs"

# Count the verdicts, a missing one is a failure
pass=0
fail=0
while read -r variant test seed; do
  verdict=$(cut -d' ' -f4 "$build/$variant/$test-$seed.verdict" 2>/dev/null)
  if [ "$verdict" = PASS ]; then
    pass=$((pass + 1))
  else
    fail=$((fail + 1))
    echo "soak: failed $variant $test seed $seed, log $build/$variant/$test-$seed.log"
  fi
done < "$build/runs"
echo "soak: $pass passed, $fail failed in $(($(date +%s) - begin)) s"
[ $fail -eq 0 ]
