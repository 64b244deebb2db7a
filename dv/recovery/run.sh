#!/usr/bin/env bash
# Read timeout sweep, finish queue and sequencer tests
set -uo pipefail
cd "$(dirname "$0")/../.."
build=${1:-build/recovery}
jobs=${JOBS:-2}
mkdir -p "$build"
build=$(cd "$build" && pwd)

tests=("basic 501" "reset 502")
out_tests=("both 511" "random 512" "reset 513")
# Finish queue sizes as name, NUM_CTX, HOST_CTX and NUM_HARD_DEC
out_builds=("ent 264 256 3" "cli 68 64 1")
seq_tests=("stop 521" "random 522" "timeout 523" "reset 524")
# Sequencer sizes as name, NUM_CTX, HOST_CTX, NUM_DIES and NUM_HARD_DEC
seq_builds=("ent 264 256 128 3" "cli 68 64 32 1")
passed=0
failed=0
rm -rf "$build/cov"
mkdir -p "$build/cov"
source dv/lib/record.sh
flags=(--binary --timing --assert --x-initial unique --x-assign unique -Wno-fatal
  --coverage-line --coverage-user dv/coverage/rtl_only.vlt --build-jobs "$jobs" -Irtl/lib)

# Run one test on its fixed seed: name, executable, test, seed, data file
run_test() {
  local name=$1 exe=$2 test=$3 seed=$4 data=$5
  local log=$build/$name.log rc
  echo "== run $name (seed $seed)"
  timeout 300 "$exe" +verilator+rand+reset+2 +verilator+seed+"$seed" \
    +test="$test" +seed="$seed" +verilator+coverage+file+"$build/cov/$data.dat" >"$log" 2>&1
  rc=$?
  grep -E "^\[[0-9]+\] [a-z0-9]" "$log" | grep -v " PASS " | sed 's/^/  /'
  record "$name" "$rc" "$log" "$test"
}

# Build from random initial state with assertions on
echo "== build tb_recovery_timer"
if verilator "${flags[@]}" -GNUM_CTX=6 -Mdir "$build/obj" -o tb_recovery_timer \
  rtl/ks_pkg.sv rtl/lib/ks_ram_1r1w.sv rtl/recovery/ks_recovery_timer.sv \
  dv/lib/ks_unit_tb_pkg.sv dv/lib/ks_tb_reset.sv dv/recovery/tb_recovery_timer.sv --top-module tb_recovery_timer >"$build/build.log" 2>&1; then
  for entry in "${tests[@]}"; do
    read -r name seed <<<"$entry"
    run_test "$name" "$build/obj/tb_recovery_timer" "$name" "$seed" "timer_$name"
  done
else
  tail -n 20 "$build/build.log"
  echo "build failed, log $build/build.log"
  failed=$((failed + ${#tests[@]}))
fi

# Build the finish queue testbench at the sizes of each build
for entry in "${out_builds[@]}"; do
  read -r size num_ctx host_ctx hard_dec <<<"$entry"
  echo "== build tb_recovery_out $size (NUM_CTX $num_ctx, HOST_CTX $host_ctx)"
  if ! verilator "${flags[@]}" -GNUM_CTX="$num_ctx" -GHOST_CTX="$host_ctx" \
    -GNUM_HARD_DEC="$hard_dec" -Mdir "$build/out_$size" -o tb_recovery_out rtl/ks_pkg.sv \
    -f rtl/lib/ks_lib.f rtl/recovery/ks_recovery_pkg.sv rtl/recovery/ks_recovery_out.sv \
    dv/lib/ks_unit_tb_pkg.sv dv/lib/ks_tb_reset.sv dv/recovery/tb_recovery_out.sv \
    --top-module tb_recovery_out >"$build/build_out_$size.log" 2>&1; then
    tail -n 20 "$build/build_out_$size.log"
    echo "build failed, log $build/build_out_$size.log"
    failed=$((failed + ${#out_tests[@]}))
    continue
  fi
  for test_entry in "${out_tests[@]}"; do
    read -r name seed <<<"$test_entry"
    run_test "out_${name}_$size" "$build/out_$size/tb_recovery_out" "$name" "$seed" \
      "out_${name}_$size"
  done
done

# Build the whole sequencer at the sizes of each build
for entry in "${seq_builds[@]}"; do
  read -r size num_ctx host_ctx num_dies hard_dec <<<"$entry"
  echo "== build tb_recovery $size (NUM_CTX $num_ctx, HOST_CTX $host_ctx, NUM_DIES $num_dies)"
  if ! verilator "${flags[@]}" -GNUM_CTX="$num_ctx" -GHOST_CTX="$host_ctx" -GNUM_DIES="$num_dies" \
    -GNUM_HARD_DEC="$hard_dec" -Mdir "$build/seq_$size" -o tb_recovery rtl/ks_pkg.sv \
    -f rtl/lib/ks_lib.f rtl/recovery/ks_recovery_pkg.sv rtl/recovery/ks_recovery_plan.sv \
    rtl/recovery/ks_recovery_step.sv rtl/recovery/ks_recovery_die.sv \
    rtl/recovery/ks_recovery_core.sv rtl/recovery/ks_recovery_issue.sv \
    rtl/recovery/ks_recovery_timer.sv rtl/recovery/ks_recovery_out.sv rtl/recovery/ks_recovery.sv \
    dv/lib/ks_unit_tb_pkg.sv dv/lib/ks_tb_reset.sv dv/recovery/tb_recovery.sv \
    --top-module tb_recovery >"$build/build_seq_$size.log" 2>&1; then
    tail -n 20 "$build/build_seq_$size.log"
    echo "build failed, log $build/build_seq_$size.log"
    failed=$((failed + ${#seq_tests[@]}))
    continue
  fi
  for test_entry in "${seq_tests[@]}"; do
    read -r name seed <<<"$test_entry"
    run_test "seq_${name}_$size" "$build/seq_$size/tb_recovery" "$name" "$seed" \
      "seq_${name}_$size"
  done
done

echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
