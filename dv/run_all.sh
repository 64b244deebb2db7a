#!/usr/bin/env bash
# Run every test suite and total the results
set -uo pipefail
cd "$(dirname "$0")/.."
build=${1:-build}
mkdir -p "$build/logs"

suites=(
  "lib:dv/lib/run.sh $build/lib"
  "hard_dec:dv/hard_dec/run.sh $build/hard_dec"
  "regs_header:dv/regs/run.sh $build/regs"
  "top_ent:dv/top/run.sh $build/top_ent ent"
  "top_cli:dv/top/run.sh $build/top_cli cli"
  "mutants:dv/mutants/run.sh $build/mutants"
)

total_pass=0
total_fail=0
for entry in "${suites[@]}"; do
  name=${entry%%:*}
  cmd=${entry#*:}
  log=$build/logs/$name.log
  echo "== suite $name: $cmd"
  # Run the suite and keep its log for later reading
  $cmd > "$log" 2>&1
  rc=$?
  tail -n 3 "$log"
  line=$(grep -E '^[A-Za-z_]*:? ?[0-9]+ passed, [0-9]+ failed' "$log" | tail -n 1)
  if [[ -z "$line" ]]; then
    echo "suite $name: no result line (exit $rc), counted as failed"
    total_fail=$((total_fail + 1))
    continue
  fi
  pass=$(grep -oE '[0-9]+ passed' <<< "$line" | cut -d' ' -f1)
  fail=$(grep -oE '[0-9]+ failed' <<< "$line" | cut -d' ' -f1)
  if [[ $rc -ne 0 && $fail -eq 0 ]]; then
    echo "suite $name: exit $rc with no failed test, counted as failed"
    fail=1
  fi
  total_pass=$((total_pass + pass))
  total_fail=$((total_fail + fail))
done

echo "$total_pass passed, $total_fail failed"
[[ $total_fail -eq 0 ]]
