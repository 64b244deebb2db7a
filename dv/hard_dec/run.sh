#!/usr/bin/env bash
# Hard decoder and reference model tests
set -uo pipefail
cd "$(dirname "$0")/../.."
build=${1:-build/hard_dec}
jobs=${JOBS:-4}
mkdir -p "$build"
build=$(cd "$build" && pwd)

tests=(clean correct mixed fail wrong reload settings reset random sense throughput held tiny)
lanes_list=(256 128)
flags=(--binary --timing --assert --x-initial unique --x-assign unique -Wno-fatal -Irtl/lib
  --coverage-line --coverage-user dv/coverage/rtl_only.vlt
  -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0")
rtl=(rtl/ks_pkg.sv rtl/lib/*.sv rtl/hard_dec/*.sv)
passed=0
failed=0
rm -rf "$build/cov"
mkdir -p "$build/cov"

source dv/lib/record.sh

# Build the model self-test and both lane counts side by side, sharing the
# job budget: half for the largest build and a quarter for each other one
share=$(( jobs / 4 > 1 ? jobs / 4 : 1 ))
big=$(( jobs - 2 * share > 1 ? jobs - 2 * share : 1 ))
echo "== build reference model self-test and tb_hard_dec for LANES ${lanes_list[*]}"
verilator "${flags[@]}" --build-jobs "$share" --Mdir "$build/ref" -o tb_ref_code \
  rtl/ks_pkg.sv dv/ref/ks_ref_code_pkg.sv dv/hard_dec/tb_ref_code.sv --top-module tb_ref_code \
  > "$build/build_ref.log" 2>&1 &
pids=($!)
for lanes in "${lanes_list[@]}"; do
  build_jobs=$([[ $lanes -eq ${lanes_list[0]} ]] && echo "$big" || echo "$share")
  verilator "${flags[@]}" --build-jobs "$build_jobs" --Mdir "$build/lanes$lanes" \
    -o tb_hard_dec -GLANES="$lanes" "${rtl[@]}" dv/ref/ks_ref_code_pkg.sv \
    dv/lib/ks_unit_tb_pkg.sv dv/lib/ks_tb_reset.sv dv/hard_dec/tb_hard_dec.sv \
    --top-module tb_hard_dec > "$build/build_$lanes.log" 2>&1 &
  pids+=($!)
done
status=()
for pid in "${pids[@]}"; do
  wait "$pid"
  status+=($?)
done

# Run the reference model self-test
if [[ ${status[0]} -eq 0 ]]; then
  timeout 300 "$build/ref/tb_ref_code" +cases=dv/tests/cases \
    +verilator+coverage+file+"$build/ref/coverage.dat" > "$build/ref.log" 2>&1
  rc=$?
  sed -i 's/^\([0-9]* passed\)/ref_model: \1/' "$build/ref.log"
  record ref_model $rc "$build/ref.log"
else
  failed=$((failed + 1))
  echo "FAIL ref_model build, log $build/build_ref.log"
fi

# Run every case on its own for each lane count
for index in "${!lanes_list[@]}"; do
  lanes=${lanes_list[$index]}
  if [[ ${status[$((index + 1))]} -ne 0 ]]; then
    echo "FAIL build LANES=$lanes, log $build/build_$lanes.log"
    grep -m 10 -E "%Error" "$build/build_$lanes.log" | sed 's/^/  /'
    failed=$((failed + ${#tests[@]}))
    continue
  fi
  echo "== LANES=$lanes"
  mkdir -p "$build/dump$lanes"
  for test in "${tests[@]}"; do
    log=$build/${test}_$lanes.log
    timeout 300 "$build/lanes$lanes/tb_hard_dec" +verilator+rand+reset+2 +verilator+seed+7 \
      +cases=dv/tests/cases +test="$test" +seed=11 +dump="$build/dump$lanes" \
      +verilator+coverage+file+"$build/cov/${test}_$lanes.dat" > "$log" 2>&1
    rc=$?
    grep -h "^THROUGHPUT" "$log"
    sed -i "s/^$test: /${test}_$lanes: /" "$log"
    record "${test}_$lanes" $rc "$log"
  done
done

echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
