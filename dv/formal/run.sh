#!/bin/sh
# SymbiYosys proofs of the cache body
# usage: run.sh <build dir> [ci|deep]
build=${1:-build/formal}
run=${2:-ci}
# List the longest tasks first, because the time limit of a task also runs
# while it waits for a job slot
case $run in
  ci) tasks="snoop isolation_data abort swmr isolation_read commit flash" ;;
  deep) tasks="isolation_read_deep isolation_data_deep swmr_deep snoop_deep cover_events cover_eviction cover_snoop" ;;
  *) echo "formal: unknown run '$run', use ci or deep"; echo "0 passed, 1 failed"; exit 1 ;;
esac
jobs=${FORMAL_JOBS:-3}

# Run a subset of the tasks on request
if [ -n "$FORMAL_TASKS" ]; then
  for task in $FORMAL_TASKS; do
    case " $tasks " in
      *" $task "*) ;;
      *) echo "formal: task '$task' is not in the $run run"; echo "0 passed, 1 failed"; exit 1 ;;
    esac
  done
  tasks=$FORMAL_TASKS
fi
sbyfile=dv/formal/rbh_cache.sby

tools="yosys sby yosys-abc"
[ "$run" = deep ] && tools="$tools yices-smt2"
for tool in $tools; do
  command -v $tool > /dev/null || { echo "formal: $tool not found"; echo "0 passed, 1 failed"; exit 1; }
done
mkdir -p "$build"
harness="dv/formal/rbh_formal_home.sv dv/formal/rbh_cache_formal.sv"

# Elaborate the harness once, every task then keeps only its own checks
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

# Run the tasks, each bounded to its own depth in the task file
echo "formal: run the $run tasks ($(echo $tasks | wc -w)), $jobs at a time"
cp $sbyfile "$build/rbh_cache.sby"
(cd "$build" && sby -f -j "$jobs" --prefix rbh_cache rbh_cache.sby $tasks) > "$build/sby.log" 2>&1

# Report each task
pass=0
fail=0
xfail=0
xpass=0
known=dv/known_failures.lst
for task in $tasks; do
  dir=$build/rbh_cache_$task
  log=$dir/engine_0/logfile.txt
  status=$(cut -d' ' -f1 "$dir/status" 2>/dev/null)
  frame=$(sed -n 's/.*asserted in frame \([0-9]*\).*/\1/p' "$log" 2>/dev/null | head -1)

  # Count the cycles that bmc3 completed, for a task stopped by its time limit
  reached=$(sed -n 's/^ *\([0-9]*\) + :.*/\1/p' "$log" 2>/dev/null | tail -1)
  checked=""
  [ -n "$reached" ] && [ -z "$frame" ] && checked=", checked to depth $((reached + 1))"
  depth=$(sed -n "s/^$task: depth \([0-9]*\)$/\1/p" $sbyfile)

  # Time the engine alone, because tasks queue for the job slots
  seconds=$(awk '/engine_0: starting process/ && !start { start = $2 }
                 /engine_0: finished/ { end = $2 }
                 function sec(t, f) { split(t, f, ":"); return f[1] * 3600 + f[2] * 60 + f[3] }
                 END { if (start && end) print (sec(end) - sec(start) + 86400) % 86400 }' "$dir/logfile.txt" 2>/dev/null)

  # Fail a task whose model kept no check, because it would pass vacuously
  case $task in
    cover_*) flavor=cover ;;
    *) flavor=assert ;;
  esac
  checks=$(grep -c "FLAVOR \"$flavor\"" "$dir/model/design.il" 2>/dev/null)
  [ "${checks:-0}" -gt 0 ] || status="NO_CHECK"

  # List the reach cycle of every cover point, and any left unreached
  case $task in
    cover_*)
      good="every event reached"
      sed -n 's/.*Reached cover statement in step \([0-9]*\) at [^:]*: \(.*\)$/formal: \2 reached in cycle \1/p' "$log" 2>/dev/null
      awk '/unreached cover statements:/ { open = 1; next }
           open && /summary:   / { sub(/.*summary: +[^.]*\./, ""); print "formal: " $1 " NOT reached"; next }
           { open = 0 }' "$dir/logfile.txt" 2>/dev/null
      ;;
    flash) good="proved for every depth" ;;
    *) good="no counterexample up to depth $depth" ;;
  esac
  if grep -q "^formal $task " "$known" 2>/dev/null; then
    if [ "$status" = PASS ]; then
      xpass=$((xpass + 1))
      echo "formal: $task XPASS (listed as known failure, $good, engine ${seconds:-?} s)"
    else
      xfail=$((xfail + 1))
      echo "formal: $task XFAIL (known failure, ${status:-no status}${frame:+ in cycle $frame}$checked)"
    fi
  elif [ "$status" = PASS ]; then
    pass=$((pass + 1))
    echo "formal: $task PASS ($good, engine ${seconds:-?} s)"
  else
    fail=$((fail + 1))
    echo "formal: $task FAIL (${status:-no status}${frame:+, counterexample in cycle $frame}$checked)"
  fi
done

echo "formal: $pass passed, $fail failed, $xfail known failures, $xpass unexpected passes"

# Fail on an unexpected pass too, so that the known-failure list stays current
[ "$xpass" -eq 0 ] || echo "formal: FAILED, $xpass listed known failures pass, remove their lines from $known"
[ "$fail" -eq 0 ] && [ "$xpass" -eq 0 ]
