#!/bin/sh
# SymbiYosys proofs of the cache body
# usage: run.sh <build dir>
build=${1:-build/formal}
tasks="isolation commit abort swmr snoop flash reach_commit reach_abort reach_snoop reach_writeback"
jobs=${FORMAL_JOBS:-$(echo $tasks | wc -w)}

for tool in yosys sby yosys-abc; do
  command -v $tool > /dev/null || { echo "formal: $tool not found"; echo "0 passed, 1 failed"; exit 1; }
done
mkdir -p "$build"
harness="dv/formal/rbh_formal_home.sv dv/formal/rbh_cache_formal.sv"

# Elaborate the harness once, every task then keeps only its own assertions
echo "formal: elaborate the harness at proof size"
if ! yosys -q -l "$build/elaborate.log" -p "
    read_slang -Irtl/include -f rtl/rbh_top_st.f $harness --top rbh_cache_formal
    prep -top rbh_cache_formal
    memory_map -formal
    techmap
    opt -fast
    setundef -anyseq
    write_rtlil $build/rbh_cache_formal.il" > /dev/null 2>&1; then
  tail -5 "$build/elaborate.log"
  echo "formal: elaboration FAILED"
  echo "0 passed, 1 failed"
  exit 1
fi

# Run the tasks, each bounded to its depth in the task file
echo "formal: run $(echo $tasks | wc -w) tasks, $jobs at a time"
cp dv/formal/rbh_cache.sby "$build/rbh_cache.sby"
(cd "$build" && sby -f -j "$jobs" --prefix rbh_cache rbh_cache.sby $tasks) > "$build/sby.log" 2>&1

# Report each task, a reach task passes when its event is found
pass=0
fail=0
xfail=0
xpass=0
known=dv/known_failures.lst
for task in $tasks; do
  dir=$build/rbh_cache_$task
  status=$(cut -d' ' -f1 "$dir/status" 2>/dev/null)
  frame=$(sed -n 's/.*asserted in frame \([0-9]*\).*/\1/p' "$dir/engine_0/logfile.txt" 2>/dev/null | head -1)

  # Fail a task whose model kept no assertion, because it would pass vacuously
  asserts=$(grep -c 'FLAVOR "assert"' "$dir/model/design.il" 2>/dev/null)
  [ "${asserts:-0}" -gt 0 ] || status="NO_ASSERTION"
  group=$task
  case $task in reach_*) group=reach ;; esac
  depth=$(sed -n "s/^$group: depth \([0-9]*\)$/\1/p" dv/formal/rbh_cache.sby)
  case $task in
    reach_*) want=FAIL; good="event reached in cycle $frame" ;;
    flash) want=PASS; good="proved for every depth" ;;
    *) want=PASS; good="no counterexample up to depth $depth" ;;
  esac
  if grep -q "^formal $task " "$known" 2>/dev/null; then
    if [ "$status" = "$want" ]; then
      xpass=$((xpass + 1))
      echo "formal: $task XPASS (listed as known failure, $good)"
    else
      xfail=$((xfail + 1))
      echo "formal: $task XFAIL (known failure, ${status:-no status}${frame:+ in cycle $frame})"
    fi
  elif [ "$status" = "$want" ]; then
    pass=$((pass + 1))
    echo "formal: $task PASS ($good)"
  else
    fail=$((fail + 1))
    case $task in
      reach_*) echo "formal: $task FAIL (${status:-no status}, event not reached)" ;;
      *) echo "formal: $task FAIL (${status:-no status}${frame:+, counterexample in cycle $frame})" ;;
    esac
  fi
done

echo "formal: $pass passed, $fail failed, $xfail known failures, $xpass unexpected passes"
[ "$fail" -eq 0 ]
