#!/bin/sh
# Top-level test suite runner
# usage: run_suite.sh <build dir> <st|smt2> <test list>
build=$1
variant=$2
list=$3
known=dv/tests/known_failures.lst
obj=$build/$variant
mkdir -p "$obj"

# Build the testbench for this variant
define=""
[ "$variant" = smt2 ] && define="-DRBH_TB_SMT2"
echo "top: build $variant testbench"
if ! verilator --binary --timing --assert -Wall -Wno-fatal \
    --x-initial unique --x-assign unique -j "${JOBS:-2}" \
    -Irtl/include -Idv/tb $define -f dv/tb/tb.f --top-module tb_top \
    -Mdir "$obj" > "$obj/build.log" 2>&1; then
  tail -30 "$obj/build.log"
  echo "top: $variant build FAILED"
  exit 1
fi

# Run every listed test, known failures reported apart
pass=0; fail=0; xfail=0; xpass=0
while read -r name seed rest; do
  case "$name" in ''|\#*) continue ;; esac
  log="$obj/$name.log"
  "$obj/Vtb_top" +verilator+rand+reset+2 +test="$name" +seed="$seed" > "$log" 2>&1
  status=$?
  summary=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$log" | tail -1)
  [ -n "$summary" ] || status=1
  if grep -q "^$name " "$known" 2>/dev/null; then
    if [ $status -eq 0 ]; then
      echo "top: $variant $name XPASS (listed as known failure) $summary"; xpass=$((xpass + 1))
    else
      echo "top: $variant $name XFAIL (known failure) $summary"; xfail=$((xfail + 1))
    fi
  elif [ $status -eq 0 ]; then
    echo "top: $variant $name PASS $summary"; pass=$((pass + 1))
  else
    echo "top: $variant $name FAIL $summary"; tail -5 "$log"; fail=$((fail + 1))
  fi
  grep '^MEASURE ' "$log" | sed "s/^/top: $variant /"
done < "$list"

echo "top: $variant $pass passed, $fail failed, $xfail known failures, $xpass unexpected passes"
[ $fail -eq 0 ]
