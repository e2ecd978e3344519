# Known-failure verdicts
# Sourced by the test runners, which set known to the list.

# Set verdict and note for the run <key> from its log, status and summary
# A listed run is waived only for the check that its entry names, a MEASURE
# name or an assertion label. A measurement is waived when it failed, every
# failed check of the summary is that measurement, and the simulator reported
# no error besides the $stop of the failed test. An assertion is waived when
# it stopped the run, no check failed before it and the simulator reported no
# other error. Any other failure of a listed run, a time-out, a crash or a
# missing summary included, is FAIL.
known_verdict() {
  key=$1
  log=$2
  status=$3
  summary=$4
  entry=$(grep "^$key " "$known" 2>/dev/null | head -1)
  note=""

  # Judge a run that is not listed
  if [ -z "$entry" ]; then
    verdict=FAIL
    [ "$status" -eq 0 ] && verdict=PASS
    return 0
  fi
  check=$(echo "$entry" | cut -d' ' -f3)
  if [ "$status" -eq 0 ]; then
    verdict=XPASS
    note="(listed as known failure of $check)"
    return 0
  fi
  verdict=FAIL
  note="(listed for $check alone, which does not account for this failure)"
  [ "$status" -eq 1 ] || return 0

  # Count the failed checks and the simulator's errors
  failed=$(echo "$summary" | sed -n 's/^[0-9]* passed, \([0-9]*\) failed$/\1/p')
  missed=$(grep -c "^MEASURE $check [^ ]* [^ ]* FAIL\$" "$log" 2>/dev/null)
  asserts=$(grep '%Error: .*Assertion failed in ' "$log" 2>/dev/null | wc -l)
  named=$(grep "%Error: .*Assertion failed in [^ ]*\.$check: " "$log" 2>/dev/null | wc -l)
  errors=$(grep '%Error' "$log" 2>/dev/null | grep -v 'Assertion failed in ' | grep -cv ': Verilog \$stop$')
  checks=$(grep -E '^ERROR|FAIL' "$log" 2>/dev/null | grep -cv '^MEASURE ')
  [ "${errors:-0}" -eq 0 ] || return 0

  # Waive the named measurement
  if [ -n "$failed" ] && [ "${missed:-0}" -gt 0 ] && [ "$failed" -eq "$missed" ] && [ "${asserts:-0}" -eq 0 ]; then
    verdict=XFAIL
    note="(known failure of $check)"
  fi

  # Waive the named assertion
  if [ "${named:-0}" -gt 0 ] && [ "$named" -eq "$asserts" ] && [ "${checks:-0}" -eq 0 ] &&
     [ "${failed:-0}" -eq 0 ]; then
    verdict=XFAIL
    note="(known failure of $check)"
  fi
}
