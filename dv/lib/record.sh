# Unit test verdicts, sourced by the unit run scripts

# Record one test from its log: name, exit code, log, and the name that starts
# the log's closing line when it is not the test's own. A test named in the
# file of known_list, when the script sets one, is counted apart.
record() {
  local name=$1 rc=$2 log=$3 result_name=${4:-$1}
  local line listed=0
  line=$(grep -E "^$result_name: [0-9]+ passed, [0-9]+ failed" "$log" | tail -n 1)
  if [[ -n ${known_list:-} ]] && grep -qE "^$name([[:space:]]|$)" "$known_list" 2> /dev/null; then
    listed=1
  fi
  if [[ $rc -eq 0 && -n $line && $line == *" 0 failed" ]] &&
    ! grep -qE "%Error|Assertion failed|assertion .* failed" "$log"; then
    passed=$((passed + 1))
    echo "PASS $name (${line#*: })"
    [[ $listed -eq 1 ]] && echo "note: $name passes but is listed as known failing"
  elif [[ $listed -eq 1 ]]; then
    known=$((known + 1))
    echo "known failing: $name (exit $rc, ${line:-no result line}), log $log"
  else
    failed=$((failed + 1))
    echo "FAIL $name (exit $rc, ${line:-no result line}), log $log"
    grep -m 5 -E "FAIL|%Error|[Aa]ssertion|failed" "$log" | sed 's/^/  /'
  fi
}
