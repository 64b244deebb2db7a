#!/usr/bin/env bash
# LLR adaptation unit tests
set -uo pipefail
cd "$(dirname "$0")/../.."
build=${1:-build/adapt}
shift $(($# > 0 ? 1 : 0))
jobs=${JOBS:-2}
mkdir -p "$build"
build=$(cd "$build" && pwd)

# Seeds follow the place in this list, so add new tests at its end
all_tests=(basic random verdict_order unmatched failed not_converged clear disable clip saturation
  window decay min_count strobes credit reset member reg_wait mask_live collide stat_timing groups)
known_list=dv/adapt/known_failing.txt
tests=("${all_tests[@]}")
if [[ $# -gt 0 ]]; then
  tests=("$@")
fi
flags=(--binary --timing --assert --x-initial unique --x-assign unique -Wno-fatal
  --coverage-line --coverage-user dv/coverage/rtl_only.vlt
  -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0")
tb=(dv/lib/ks_unit_tb_pkg.sv dv/lib/ks_tb_reset.sv dv/ref/ks_ref_adapt_pkg.sv dv/adapt/tb_adapt.sv)
sizes=(ent:256:256 cli:64:128)
passed=0
failed=0
known=0
rm -rf "$build/cov"
mkdir -p "$build/cov"

source dv/lib/record.sh

# Build the enterprise and client sizes
for size in "${sizes[@]}"; do
  IFS=: read -r name host_ctx max_z <<< "$size"
  echo "== build tb_adapt $name (HOST_CTX $host_ctx, MAX_Z $max_z)"
  if ! verilator "${flags[@]}" --build-jobs "$jobs" --Mdir "$build/obj_$name" -o tb_adapt \
    -GHOST_CTX="$host_ctx" -GMAX_Z="$max_z" -f rtl/adapt/ks_adapt.f "${tb[@]}" \
    --top-module tb_adapt > "$build/build_$name.log" 2>&1; then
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
  base=$([[ $name == ent ]] && echo 7 || echo 9)
  for test in "${tests[@]}"; do
    log=$build/${test}_$name.log
    if ! seed=$(seed_of "$test" "$base"); then
      echo "FAIL ${test}_$name (not a test of this suite)"
      failed=$((failed + 1))
      continue
    fi
    echo "== ${test}_$name (seed $seed)"
    timeout 900 "$build/obj_$name/tb_adapt" +verilator+rand+reset+2 +verilator+seed+$seed \
      +test="$test" +seed=$seed +verilator+coverage+file+"$build/cov/${test}_$name.dat" \
      > "$log" 2>&1
    record "${test}_$name" $? "$log" "$test"
  done
done

echo "$known known failing"
echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
