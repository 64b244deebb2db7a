#!/usr/bin/env bash
# Health monitor tests
set -uo pipefail
cd "$(dirname "$0")/../.."
build=${1:-build/health}
shift $(($# > 0 ? 1 : 0))
jobs=${JOBS:-2}
mkdir -p "$build"
build=$(cd "$build" && pwd)

# Seeds follow the place in this list, so add new tests at its end
all_tests=(basic hot_sets many_sets backpressure held_port walk_traffic queue_timing pending_window
  settings saturation erase clear split back_to_back arbiter reset init random sweep_edges
  clear_full)
known_list=dv/health/known_failing.txt
tests=("${all_tests[@]}")
if [[ $# -gt 0 ]]; then
  tests=("$@")
fi
flags=(--binary --timing --assert --x-initial unique --x-assign unique -Wno-fatal
  --coverage-line --coverage-user dv/coverage/rtl_only.vlt
  -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0")
tb=(dv/lib/ks_unit_tb_pkg.sv dv/lib/ks_tb_reset.sv
  dv/ref/ks_ref_health_pkg.sv dv/health/tb_health.sv)
sizes=(ent:1024 cli:256)
passed=0
failed=0
known=0
rm -rf "$build/cov"
mkdir -p "$build/cov"

source dv/lib/record.sh

# Build the enterprise and client sizes
for size in "${sizes[@]}"; do
  name=${size%%:*}
  sets=${size#*:}
  echo "== build tb_health $name ($sets sets)"
  if ! verilator "${flags[@]}" --build-jobs "$jobs" --Mdir "$build/obj_$name" -o tb_health \
    -GSETS="$sets" -f rtl/health/ks_health.f "${tb[@]}" --top-module tb_health \
    > "$build/build_$name.log" 2>&1; then
    echo "FAIL build $name, log $build/build_$name.log"
    grep -m 10 -E "%Error" "$build/build_$name.log" | sed 's/^/  /'
    echo "0 passed, $((${#tests[@]} * ${#sizes[@]})) failed"
    exit 1
  fi
done

# Give a test the seed of its place in the full list
seed_of() {
  local index
  for index in "${!all_tests[@]}"; do
    if [[ ${all_tests[$index]} == "$1" ]]; then
      echo $(($2 + 10 * (index + 1)))
      return 0
    fi
  done
  return 1
}

# Run every test on its own seed at both sizes
for size in "${sizes[@]}"; do
  name=${size%%:*}
  base=$([[ $name == ent ]] && echo 3 || echo 5)
  for test in "${tests[@]}"; do
    log=$build/${test}_$name.log
    if ! seed=$(seed_of "$test" "$base"); then
      echo "FAIL ${test}_$name (not a test of this suite)"
      failed=$((failed + 1))
      continue
    fi
    echo "== ${test}_$name (seed $seed)"
    timeout 600 "$build/obj_$name/tb_health" +verilator+rand+reset+2 +verilator+seed+$seed \
      +test="$test" +seed=$seed +verilator+coverage+file+"$build/cov/${test}_$name.dat" \
      > "$log" 2>&1
    record "${test}_$name" $? "$log" "$test"
  done
done

echo "$known known failing"
echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
