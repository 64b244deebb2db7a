#!/usr/bin/env bash
# Run every test suite and total the results
set -uo pipefail
cd "$(dirname "$0")/.."
build=${1:-build}
cores=${CORES:-$(nproc)}
mkdir -p "$build/logs"
start=$SECONDS

# Suites as name, cores kept busy and command, longest first. The enterprise
# top level is the longest suite, so it gets half the cores for its build and
# tests, and the unit suites fill the cores that are left. Its tests run as the
# tokens of a job pool allow, and every core that a finished suite frees once no
# suite waits to start is added to the pool.
half=$((cores / 2 > 1 ? cores / 2 : 1))
quarter=$((cores / 4 > 1 ? cores / 4 : 1))
pool=$build/logs/job_pool
suites=(
  "top_ent:$half:JOB_POOL=$pool PARALLEL=$cores BUILD_JOBS=$half dv/top/run.sh $build/top_ent ent"
  "top_cli:$quarter:PARALLEL=$quarter BUILD_JOBS=$quarter dv/top/run.sh $build/top_cli cli"
  "soft_dec:$quarter:PARALLEL=$quarter dv/soft_dec/run.sh $build/soft_dec"
  "adapt:1:JOBS=1 dv/adapt/run.sh $build/adapt"
  "staging:1:JOBS=1 dv/staging/run.sh $build/staging"
  "profile:1:JOBS=1 dv/profile/run.sh $build/profile"
  "health:1:JOBS=1 dv/health/run.sh $build/health"
  "hard_dec:1:JOBS=2 dv/hard_dec/run.sh $build/hard_dec"
  "enc:1:JOBS=1 dv/enc/run.sh $build/enc"
  "lib:1:KS_JOBS=1 dv/lib/run.sh $build/lib"
  "stripe:1:JOBS=1 dv/stripe/run.sh $build/stripe"
  "recovery:1:JOBS=1 dv/recovery/run.sh $build/recovery"
  "enc_core:1:JOBS=1 dv/enc/run_core.sh $build/enc_core"
  "tracker:1:JOBS=1 dv/tracker/run.sh $build/tracker"
  "regs_header:1:dv/regs/run.sh $build/regs"
)

run_suite() {
  local name=$1 cmd=$2
  local begin=$SECONDS
  echo "== suite $name started: $cmd"
  bash -c "$cmd" > "$build/logs/$name.log" 2>&1
  echo $? > "$build/logs/$name.rc"
  echo "$name $((SECONDS - begin))" >> "$build/logs/times.txt"
  echo "== suite $name finished in $((SECONDS - begin)) s"
}

# Stamp the coverage data of this run
if ! python3 dv/coverage/check.py stamp "$build"; then
  echo "0 passed, 1 failed"
  exit 1
fi
rm -f "$build/logs/times.txt" "$build"/logs/*.rc

# Fill the job pool with the enterprise top level's own share, one byte a token
add_tokens() {
  (($1 > 0)) || return 0
  head -c "$1" /dev/zero | tr '\0' t >&"$pool_fd"
  echo "== $1 cores added to the job pool"
}
rm -f "$pool"
mkfifo "$pool" || {
  echo "0 passed, 1 failed"
  exit 1
}
exec {pool_fd}<>"$pool"
add_tokens "$half"

# Start each suite in order once its cores are free
declare -A suite_cores=()
busy=0
pool_user=""
for entry in "${suites[@]}"; do
  IFS=: read -r name need cmd <<< "$entry"
  while ((busy > 0 && busy + need > cores)); do
    wait -n -p done_pid
    busy=$((busy - suite_cores[$done_pid]))
    unset "suite_cores[$done_pid]"
  done
  run_suite "$name" "$cmd" &
  suite_cores[$!]=$need
  [[ $name == top_ent ]] && pool_user=$!
  busy=$((busy + need))
done

# Give the enterprise top-level tests every core that is idle or becomes idle
add_tokens $((cores - busy))
while [[ -n $pool_user && -n ${suite_cores[$pool_user]:-} ]]; do
  done_pid=""
  wait -n -p done_pid
  [[ -n $done_pid ]] || break
  [[ $done_pid != "$pool_user" ]] && add_tokens "${suite_cores[$done_pid]}"
  unset "suite_cores[$done_pid]"
done
wait
exec {pool_fd}>&-
rm -f "$pool"

# Total each suite from its closing line
total_pass=0
total_fail=0
for entry in "${suites[@]}"; do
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

# Record the coverage data for make coverage
echo "== suite times (s)"
sort -k2 -n -r "$build/logs/times.txt"
echo "== all suites took $((SECONDS - start)) s on $cores cores"
python3 dv/coverage/check.py seal "$build" --result "$total_pass passed, $total_fail failed" ||
  total_fail=$((total_fail + 1))

echo "$total_pass passed, $total_fail failed"
[[ $total_fail -eq 0 ]]
