#!/bin/sh
# Unit testbench runner
# usage: run_unit.sh <build dir> <unit>
build=$1
unit=$2
obj=$build/$unit
limit=${TEST_TIMEOUT:-1200}
mkdir -p "$obj"

# Collect line and cover-point coverage when asked
instrument=""
coverage=""
rm -rf "$obj/coverage"
if [ "${COVERAGE:-0}" != 0 ]; then
  instrument="--coverage-line --coverage-user"
  mkdir -p "$obj/coverage"
  coverage="+verilator+coverage+file+$obj/coverage/$unit.dat"
fi

# Build the unit testbench with its checkers
# Unit runs are short, so the C++ is compiled without optimization. Each
# generated file is compiled on its own, and the DFG optimization is off,
# because it renumbers its temporaries in every file when one RTL line
# changes. A mutant copy then recompiles only the files that its fault
# changes. The passes of Verilator itself run on one thread, because in
# parallel they spin on a loaded machine.
echo "unit: build $unit"
# Print warnings of the testbench build without stopping it, because the
# RTL is held to zero warnings by make lint and the testbench waives its own.
start=$(date +%s)
if ! verilator --cc --exe --build --timing --assert -Wall -Wno-fatal $instrument -fno-dfg \
    -MAKEFLAGS "-f $(pwd)/dv/compile.mk OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
    --x-initial unique --x-assign unique \
    --build-jobs "${JOBS:-2}" --output-groups 0 --verilate-jobs 1 \
    -Irtl/include -f "dv/unit/$unit/tb.f" --top-module "tb_$unit" \
    dv/sim_main.cpp \
    -Mdir "$obj" > "$obj/build.log" 2>&1; then
  tail -20 "$obj/build.log"
  echo "unit: $unit build FAILED"
  exit 1
fi
echo "unit: built $unit in $(($(date +%s) - start)) s"

# Run it and read its closing line
timeout "$limit" "$obj/Vtb_$unit" +verilator+rand+reset+2 $coverage > "$obj/run.log" 2>&1
status=$?
summary=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$obj/run.log" | tail -1)
[ $status -eq 124 ] && summary="timed out after ${limit}s"
[ -n "$summary" ] || { status=1; summary="no summary line"; }
grep '^MEASURE ' "$obj/run.log" | sed "s/^/unit: $unit /"
known=dv/known_failures.lst
. dv/known.sh
known_verdict "unit $unit" "$obj/run.log" "$status" "$summary"
case $verdict in
  PASS) echo "unit: $unit PASS $summary" ;;
  XFAIL) echo "unit: $unit XFAIL $note $summary" ;;
  XPASS)
    echo "unit: $unit XPASS $note $summary"
    echo "unit: $unit FAILED, it passes, so remove this line from $known:"
    grep "^unit $unit " "$known" | sed 's/^/  /'
    exit 1
    ;;
  *)
    tail -5 "$obj/run.log"
    echo "unit: $unit FAIL${note:+ $note} $summary"
    exit 1
    ;;
esac
