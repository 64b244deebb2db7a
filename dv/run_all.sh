#!/usr/bin/env bash
# Run every test suite and total the results
set -uo pipefail
cd "$(dirname "$0")/.."
build=${1:-build}
mkdir -p "$build/logs"

# Suites that share the machine, then the mutants on their own
parallel_suites=(
  "lib:dv/lib/run.sh $build/lib"
  "hard_dec:dv/hard_dec/run.sh $build/hard_dec"
  "regs_header:dv/regs/run.sh $build/regs"
  "profile:dv/profile/run.sh $build/profile"
  "staging:dv/staging/run.sh $build/staging"
  "stripe:dv/stripe/run.sh $build/stripe"
  "soft_dec:dv/soft_dec/run.sh $build/soft_dec"
  "tracker:dv/tracker/run.sh $build/tracker"
  "top_ent:dv/top/run.sh $build/top_ent ent"
  "top_cli:dv/top/run.sh $build/top_cli cli"
)
serial_suites=(
  "mutants:dv/mutants/run.sh $build/mutants"
)

run_suite() {
  local name=${1%%:*} cmd=${1#*:}
  echo "== suite $name started: $cmd"
  bash -c "$cmd" > "$build/logs/$name.log" 2>&1
  echo $? > "$build/logs/$name.rc"
  echo "== suite $name finished"
}

# Start the independent suites together
for entry in "${parallel_suites[@]}"; do
  run_suite "$entry" &
done
wait
for entry in "${serial_suites[@]}"; do
  run_suite "$entry"
done

# Total each suite from its closing line
total_pass=0
total_fail=0
for entry in "${parallel_suites[@]}" "${serial_suites[@]}"; do
  name=${entry%%:*}
  log=$build/logs/$name.log
  rc=$(cat "$build/logs/$name.rc" 2> /dev/null || echo 1)
  echo "== suite $name (exit $rc), log $log"
  tail -n 4 "$log"
  line=$(grep -E '^[A-Za-z_]*:? ?[0-9]+ passed, [0-9]+ failed' "$log" | tail -n 1)
  if [[ -z "$line" ]]; then
    echo "suite $name: no result line, counted as failed"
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
