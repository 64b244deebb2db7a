#!/usr/bin/env bash
# Soft decoder reference self-test and unit tests
set -uo pipefail
cd "$(dirname "$0")/../.."
build=${1:-build/soft_dec}
shift $(($# > 0 ? 1 : 0))
parallel=${PARALLEL:-2}
mkdir -p "$build"
build=$(cd "$build" && pwd)

# Builds as name, LANES and MAX_Z; SOFT_BUILDS picks some of them
all_builds=("ent 128 256" "cli 32 128")
wanted=${SOFT_BUILDS:-ent cli}
tests=(profiles mixed xchk limits fail wrong strobes norm reload reset random credit held flush)
flags=(--binary --timing --assert --x-initial unique --x-assign unique -Wno-fatal -Wno-lint
  -Wno-style -Irtl/lib --build-jobs 2 --coverage-line --coverage-user dv/coverage/rtl_only.vlt)
refs=(dv/ref/ks_ref_code_pkg.sv dv/ref/ks_ref_soft_pkg.sv)
known_list=dv/soft_dec/known_failing.txt
passed=0
failed=0
known=0
rm -rf "$build/cov"
mkdir -p "$build/cov"

# MODEL=1 builds the behavioural model in place of the RTL, to check the
# testbench itself
filelist=rtl/soft_dec/ks_soft_dec.f
if [[ ${MODEL:-0} == 1 ]]; then
  dut=(+define+KS_SOFT_MODEL rtl/ks_pkg.sv dv/ref/ks_ref_code_pkg.sv dv/ref/ks_ref_soft_pkg.sv
    dv/soft_dec/tb_soft_model.sv)
  refs=()
  echo "== testbench self-check on the behavioural model"
elif [[ -f $filelist ]]; then
  dut=(-f "$filelist")
  if ! grep -q "ks_pkg.sv" "$filelist"; then dut=(rtl/ks_pkg.sv -f rtl/lib/ks_lib.f "${dut[@]}"); fi
else
  dut=()
fi

source dv/lib/record.sh

# Build and run the reference self-test, unless only named tests are asked for
if (($# == 0)) && [[ ${MODEL:-0} != 1 ]]; then
  echo "== build and run the reference self-test"
  if verilator "${flags[@]}" --Mdir "$build/ref" -o tb_ref_soft rtl/ks_pkg.sv "${refs[@]}" \
    dv/soft_dec/tb_ref_soft.sv --top-module tb_ref_soft > "$build/build_ref.log" 2>&1; then
    timeout 600 "$build/ref/tb_ref_soft" +cases=dv/tests/cases \
      +verilator+coverage+file+"$build/ref/coverage.dat" > "$build/ref.log" 2>&1
    rc=$?
    sed -i 's/^\([0-9]* passed\)/ref_model: \1/' "$build/ref.log"
    record ref_model $rc "$build/ref.log"
  else
    failed=$((failed + 1))
    echo "FAIL ref_model build, log $build/build_ref.log"
  fi
fi

# Run one test of one build, its log named after both
run_one() {
  local exe=$1 build_name=$2 test=$3 seed=$4
  shift 4
  local log=$build/${test}_$build_name.log
  timeout 3600 "$exe" +verilator+rand+reset+2 +verilator+seed+"$seed" +cases=dv/tests/cases \
    +test="$test" +seed="$seed" +dump="$build/dump_$build_name" \
    +verilator+coverage+file+"$build/cov/${test}_$build_name.dat" "$@" > "$log" 2>&1
  echo $? > "$log.rc"
}

for entry in "${all_builds[@]}"; do
  read -r name lanes max_z <<< "$entry"
  [[ " $wanted " == *" $name "* ]] || continue
  list=("${tests[@]}")
  [[ $name == ent ]] && list+=(speed)
  # Append new tests, because each seed follows from the place in the list
  list+=(norm_low clip reopen single reopen_end)
  [[ $name == ent ]] && list+=(speed_random speed_ascending speed_adverse)
  list+=(order_copy)

  # Keep the tests named on the command line
  if (($# > 0)); then
    chosen=()
    for test in "${list[@]}"; do
      [[ " $* " == *" $test "* ]] && chosen+=("$test")
    done
    list=("${chosen[@]}")
    ((${#list[@]} == 0)) && continue
  fi

  if ((${#dut[@]} == 0)); then
    echo "FAIL build $name: missing file list $filelist"
    failed=$((failed + ${#list[@]}))
    continue
  fi
  echo "== build tb_soft_dec $name (LANES $lanes, MAX_Z $max_z)"
  exe=$build/$name/tb_soft_dec
  if ! verilator "${flags[@]}" --Mdir "$build/$name" -o tb_soft_dec -GLANES="$lanes" \
    -GMAX_Z="$max_z" "${dut[@]}" "${refs[@]}" dv/lib/ks_unit_tb_pkg.sv dv/lib/ks_tb_reset.sv \
    dv/soft_dec/tb_soft_dec.sv \
    --top-module tb_soft_dec > "$build/build_$name.log" 2>&1; then
    echo "FAIL build $name, log $build/build_$name.log"
    grep -m 10 -E "%Error" "$build/build_$name.log" | sed 's/^/  /'
    failed=$((failed + ${#list[@]}))
    continue
  fi
  mkdir -p "$build/dump_$name"

  # Run the tests, PARALLEL at a time, each on its own fixed seed
  echo "== run ${list[*]} on $name, $parallel at a time"
  index=0
  for test in "${list[@]}"; do
    run_one "$exe" "$name" "$test" $((31 + index)) &
    index=$((index + 1))
    while (($(jobs -rp | wc -l) >= parallel)); do wait -n; done
  done
  wait
  for test in "${list[@]}"; do
    log=$build/${test}_$name.log
    grep -h "^SPEED" "$log"
    sed -i "s/^$test: /${test}_$name: /" "$log"
    record "${test}_$name" "$(cat "$log.rc")" "$log"
  done

  # On the model, a corrupted payload must be caught
  if [[ ${MODEL:-0} == 1 ]] && (($# == 0)); then
    run_one "$exe" "$name" mixed 5 +model_fault
    log=$build/mixed_$name.log
    if grep -qE "^mixed: [0-9]+ passed, [1-9][0-9]* failed" "$log"; then
      passed=$((passed + 1))
      echo "PASS sense_$name (a corrupted payload is reported)"
    else
      failed=$((failed + 1))
      echo "FAIL sense_$name (a corrupted payload went unreported), log $log"
    fi
  fi
done

echo "$known known failing"
echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
