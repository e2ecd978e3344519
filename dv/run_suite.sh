#!/bin/sh
# Top-level test suite runner
# usage: run_suite.sh <build dir> <tb|dir> <st|smt2>
build=$1
bench=$2
variant=$3
known=dv/known_failures.lst
obj=$build/$bench-$variant
mkdir -p "$obj"
case "$bench" in
  tb) top=tb_top; files=dv/tb/tb.f; define=-DRBH_TB_SMT2; list=dv/tests/tests_$variant.lst ;;
  *) top=tb_$bench; files=dv/$bench/$bench.f; define=-DRBH_DIR_SMT2; list=dv/$bench/tests_$variant.lst ;;
esac
[ "$variant" = smt2 ] || define=""

# Build the testbench for this variant
echo "top: build $bench $variant testbench"
if ! verilator --binary --timing --assert -Wall -Wno-fatal \
    --x-initial unique --x-assign unique -j "${JOBS:-2}" \
    -Irtl/include -Idv/$bench $define -f rtl/rbh_sva.f -f $files --top-module $top \
    -Mdir "$obj" > "$obj/build.log" 2>&1; then
  tail -30 "$obj/build.log"
  echo "top: $bench $variant build FAILED"
  exit 1
fi

# Run every listed test, known failures reported apart
pass=0; fail=0; xfail=0; xpass=0
while read -r name seed rest; do
  case "$name" in ''|\#*) continue ;; esac
  log="$obj/$name.log"
  "$obj/V$top" +verilator+rand+reset+2 +test="$name" +seed="$seed" > "$log" 2>&1
  status=$?
  summary=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$log" | tail -1)
  [ -n "$summary" ] || status=1
  if grep -q "^$bench-$variant $name " "$known" 2>/dev/null; then
    if [ $status -eq 0 ]; then
      echo "top: $bench $variant $name XPASS (listed as known failure) $summary"; xpass=$((xpass + 1))
    else
      echo "top: $bench $variant $name XFAIL (known failure) $summary"; xfail=$((xfail + 1))
    fi
  elif [ $status -eq 0 ]; then
    echo "top: $bench $variant $name PASS $summary"; pass=$((pass + 1))
  else
    echo "top: $bench $variant $name FAIL $summary"; tail -5 "$log"; fail=$((fail + 1))
  fi
  grep '^MEASURE ' "$log" | sed "s/^/top: $bench $variant /"
done < "$list"

echo "top: $bench $variant $pass passed, $fail failed, $xfail known failures, $xpass unexpected passes"
[ $fail -eq 0 ]
