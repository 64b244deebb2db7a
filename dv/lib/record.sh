# Unit test verdicts, sourced by the unit run scripts

# Record one test from its log: name, exit code, log. The log's closing line
# must start with the name, so rename the testbench's own line first.
record() {
  local name=$1 rc=$2 log=$3
  local line
  line=$(grep -E "^$name: [0-9]+ passed, [0-9]+ failed" "$log" | tail -n 1)
  if [[ $rc -eq 0 && -n $line && $line == *" 0 failed" ]] &&
    ! grep -qE "%Error|Assertion failed|assertion .* failed" "$log"; then
    passed=$((passed + 1))
    echo "PASS $name (${line#*: })"
  else
    failed=$((failed + 1))
    echo "FAIL $name (exit $rc, ${line:-no result line}), log $log"
    grep -m 5 -E "FAIL|%Error|[Aa]ssertion|failed" "$log" | sed 's/^/  /'
  fi
}
