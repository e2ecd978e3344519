#!/bin/sh
# SymbiYosys proofs of the cache body
# usage: run.sh <build dir> [ci]
build=${1:-build/formal}
run=${2:-ci}
# List the longest tasks first, because the time limit of a task also runs
# while it waits for a job slot
case $run in
  ci) tasks="isolation_data_snoop swmr snoop snoop_data isolation_wbuf isolation_read cover_order cover_data cover_control isolation_data_wb isolation_data_path abort commit flash woken_store" ;;
  *) echo "formal: unknown run '$run', use ci"; echo "0 passed, 1 failed"; exit 1 ;;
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

  # Add the cover tasks, which give the cycles of the events
  for task in cover_data cover_control; do
    case " $tasks " in
      *" $task "*) ;;
      *) tasks="$tasks $task" ;;
    esac
  done
fi
sbyfile=dv/formal/rbh_cache.sby

tools="yosys sby yosys-abc yices-smt2"
for tool in $tools; do
  command -v $tool > /dev/null || { echo "formal: $tool not found"; echo "0 passed, 1 failed"; exit 1; }
done
mkdir -p "$build"
harness="dv/formal/rbh_formal_home.sv dv/formal/rbh_cache_formal.sv"

# Free the line state, PLRU and directory record from reset, for the warm start
lines=u_cache.u_arrays.u_tag
free="w:$lines.valid_reg w:$lines.unique_reg w:$lines.dirty_reg w:$lines.g_set[*].plru_reg w:u_home.dir_state %u %u %u %u"

# Elaborate the harness once, every task then keeps only its own checks
echo "formal: elaborate the harness at proof size"
if ! yosys -q -l "$build/elaborate.log" -p "
    read_slang -Irtl/include -f rtl/rbh_top_st.f $harness --top rbh_cache_formal
    prep -top rbh_cache_formal
    memory_map -formal
    techmap
    opt -fast
    setundef -anyseq
    select -set free $free %ci1 t:\$_SDFF_PN0_ %i
    select -assert-count 30 @free
    techmap -map dv/formal/rbh_formal_free.v @free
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
  depth=$(sed -n "s/^$task: depth \([0-9]*\)$/\1/p" "$build/rbh_cache.sby")

  # Time the engine alone, because tasks queue for the job slots
  seconds=$(awk '/engine_0.*starting process/ && !start { start = $2 }
                 /engine_0.*finished/ { end = $2 }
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
  unreached=""
  case $task in
    cover_*)
      good="every event reached"
      sed -n 's/.*Reached cover statement in step \([0-9]*\) at [^:]*: \(.*\)$/formal: \2 reached in cycle \1/p' "$log" 2>/dev/null
      unreached=$(awk '/unreached cover statements:/ { open = 1; next }
                       open && /summary:   / { sub(/.*summary: +[^.]*\./, ""); print $1; next }
                       { open = 0 }' "$dir/logfile.txt" 2>/dev/null | sort | paste -sd, -)
      for point in $(echo "$unreached" | tr , ' '); do
        echo "formal: $point NOT reached"
      done
      ;;
    flash | woken_store) good="proved for every depth" ;;
    *) good="no counterexample up to depth $depth" ;;
  esac

  # Name the failure, so that a known failure is waived for it alone
  failure=""
  if [ "$status" = FAIL ]; then
    if grep -q "Assert failed" "$log" 2>/dev/null; then
      failure=assert
    elif [ -n "$frame" ]; then
      failure=cycle=$frame
    elif [ -n "$unreached" ]; then
      failure=unreached=$unreached
    fi
  fi

  entry=$(grep "^formal $task " "$known" 2>/dev/null | head -1)
  if [ -n "$entry" ]; then
    waived=$(echo "$entry" | cut -d' ' -f3)
    if [ "$status" = PASS ]; then
      xpass=$((xpass + 1))
      echo "formal: $task XPASS (listed as known failure $waived, $good, engine ${seconds:-?} s)"
      echo "formal: $task passes, so remove this line from $known:"
      echo "$entry" | sed 's/^/  /'
    elif [ -n "$failure" ] && [ "$failure" = "$waived" ]; then
      xfail=$((xfail + 1))
      echo "formal: $task XFAIL (known failure $waived$checked)"
    else
      fail=$((fail + 1))
      echo "formal: $task FAIL (${status:-no status}, ${failure:-no named failure}$checked, where $waived alone is listed)"
    fi
  elif [ "$status" = PASS ]; then
    pass=$((pass + 1))
    echo "formal: $task PASS ($good, engine ${seconds:-?} s)"
  else
    fail=$((fail + 1))
    echo "formal: $task FAIL (${status:-no status}${frame:+, counterexample in cycle $frame}$checked)"
  fi
done

# Check that each task reaches its events
# Each row gives a task, a cover point and the cycles that the property
# allows after the event. The task's depth must take in the reach cycle plus
# that allowance, because a depth of N checks cycles 0 to N-1. A task proved
# for every depth needs only its events reached.
events="isolation_read reach_snoop_read 0
isolation_read reach_evict_read 0
isolation_data_wb reach_clean_copy_data 0
isolation_data_wb reach_eviction_data 0
isolation_data_snoop reach_snoop_data 0
isolation_data_path reach_snoop_data 0
isolation_data_path reach_clean_copy_data 0
isolation_data_path reach_eviction_data 0
isolation_wbuf reach_evict_read 1
commit reach_commit_w 1
abort reach_abort_w 1
flash reach_abort_hold 1
woken_store reach_woken_store 0
swmr reach_refill_e 0
swmr reach_inval_unique_resp 1
swmr reach_eviction_data 0
snoop reach_inval_unique 13
snoop reach_snoop_dirty 13
snoop_data reach_snoop_dirty 15
snoop_data reach_snoop_queued_copy 12"
reach=$(sed -n 's/.*Reached cover statement in step \([0-9]*\) at [^:]*: \(.*\)$/\2 \1/p' \
          "$build"/rbh_cache_cover_*/engine_0/logfile.txt 2>/dev/null)
for task in $tasks; do
  rows=$(echo "$events" | grep "^$task ")
  [ -n "$rows" ] || continue
  depth=$(sed -n "s/^$task: depth \([0-9]*\)$/\1/p" "$build/rbh_cache.sby")
  unbounded=$(grep -c "^$task: mode prove$" "$build/rbh_cache.sby")
  need=0
  short=""
  while read -r name point allow; do
    cycle=$(echo "$reach" | sed -n "s/^$point \([0-9]*\)$/\1/p" | head -1)
    if [ -z "$cycle" ]; then
      short="$short $point (not reached)"
    elif [ "$unbounded" -eq 0 ] && [ $((cycle + allow + 1)) -gt "${depth:-0}" ]; then
      short="$short $point (cycle $cycle + $allow)"
    fi
    [ -n "$cycle" ] && [ $((cycle + allow + 1)) -gt $need ] && need=$((cycle + allow + 1))
  done <<ROWS
$rows
ROWS
  if [ -z "$short" ] && [ "$unbounded" -gt 0 ]; then
    pass=$((pass + 1))
    echo "formal: $task events PASS (every depth, every event reached)"
  elif [ -z "$short" ]; then
    pass=$((pass + 1))
    echo "formal: $task events PASS (depth $depth, needs $need)"
  else
    fail=$((fail + 1))
    span="depth ${depth:-none}"
    [ "$unbounded" -gt 0 ] && span="every depth"
    echo "formal: $task events FAIL ($span misses$short)"
  fi
done

echo "formal: $pass passed, $fail failed, $xfail known failures, $xpass unexpected passes"

# Fail on an unexpected pass too, so that the known-failure list stays current
[ "$xpass" -eq 0 ] || echo "formal: FAILED, $xpass listed known failures pass, remove their lines from $known"
[ "$fail" -eq 0 ] && [ "$xpass" -eq 0 ]
