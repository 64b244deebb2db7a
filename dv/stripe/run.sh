#!/usr/bin/env bash
# Stripe rebuild unit tests on the enterprise and client sizes
set -uo pipefail
cd "$(dirname "$0")/../.."
build=${1:-build/stripe}
shift $(($# > 0 ? 1 : 0))
jobs=${JOBS:-2}
mkdir -p "$build"
build=$(cd "$build" && pwd)

all_tests=(widths wide crc_retry two_fail queued rebuild_crc file reset_mid random backpressure)
path_seeds=(401 402 403)
tests=()
for name in "${@:-${all_tests[@]}}"; do
  [[ $name == member_path ]] || tests+=("$name")
done
sizes=(ent cli)
flags=(--binary --timing --assert --x-initial unique --x-assign unique -Wno-fatal -Irtl/lib
  --coverage-line --coverage-user dv/coverage/rtl_only.vlt
  -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0")
rtl=(rtl/ks_pkg.sv rtl/lib/ks_fifo.sv rtl/lib/ks_ram_sp.sv rtl/lib/ks_ram_1r1w.sv
  rtl/lib/ks_crc32.sv rtl/stripe/ks_stripe_members.sv rtl/stripe/ks_stripe.sv)
path_rtl=(rtl/ks_pkg.sv rtl/lib/*.sv rtl/intake/ks_intake.sv rtl/postdec/*.sv
  rtl/stripe/ks_stripe_members.sv rtl/stripe/ks_stripe.sv)
passed=0
failed=0
rm -rf "$build/cov"
mkdir -p "$build/cov"

# Parameters of each size: HOST_CTX MEMBER_CTX NUM_DIES MAX_Z
params() {
  case $1 in
    ent) echo "-GHOST_CTX=256 -GMEMBER_CTX=8 -GNUM_DIES=128 -GMAX_Z=256" ;;
    cli) echo "-GHOST_CTX=64 -GMEMBER_CTX=4 -GNUM_DIES=32 -GMAX_Z=128" ;;
  esac
}

source dv/lib/record.sh

# Build both sizes side by side, then the member path bench while the tests run
echo "== build tb_stripe for ${sizes[*]}"
pids=()
for size in "${sizes[@]}"; do
  # shellcheck disable=SC2046
  verilator "${flags[@]}" --build-jobs "$jobs" --Mdir "$build/$size" -o tb_stripe \
    $(params "$size") "${rtl[@]}" dv/lib/ks_unit_tb_pkg.sv dv/lib/ks_tb_reset.sv \
    dv/lib/ks_tb_stream_source.sv dv/stripe/tb_stripe.sv --top-module tb_stripe \
    > "$build/build_$size.log" 2>&1 &
  pids+=($!)
done
status=()
for pid in "${pids[@]}"; do
  wait "$pid"
  status+=($?)
done
echo "== build tb_member_path"
verilator "${flags[@]}" --build-jobs 1 --Mdir "$build/path" -o tb_member_path "${path_rtl[@]}" \
  dv/lib/ks_unit_tb_pkg.sv dv/lib/ks_tb_reset.sv dv/lib/ks_tb_stream_source.sv \
  dv/stripe/tb_member_path.sv --top-module tb_member_path > "$build/build_path.log" 2>&1 &
path_pid=$!

# Run every test on each size with its own seed
for index in "${!sizes[@]}"; do
  size=${sizes[$index]}
  if [[ ${status[$index]} -ne 0 || ! -x $build/$size/tb_stripe ]]; then
    echo "FAIL build $size, log $build/build_$size.log"
    grep -m 10 -E "%Error" "$build/build_$size.log" | sed 's/^/  /'
    failed=$((failed + ${#tests[@]}))
    continue
  fi
  echo "== $size"
  seed=301
  for test in "${tests[@]}"; do
    seed=$((seed + 1))
    log=$build/${test}_$size.log
    timeout 600 "$build/$size/tb_stripe" +verilator+rand+reset+2 +verilator+seed+"$seed" \
      +cases=dv/tests/cases +test="$test" +seed="$seed" \
      +verilator+coverage+file+"$build/cov/${test}_$size.dat" > "$log" 2>&1
    rc=$?
    sed -i "s/^$test: /${test}_$size: /" "$log"
    record "${test}_$size" $rc "$log"
  done
done

# Run the member path through intake, post-decode check and stripe rebuild
wait "$path_pid"
path_status=$?
if [[ $path_status -ne 0 || ! -x $build/path/tb_member_path ]]; then
  echo "FAIL build tb_member_path, log $build/build_path.log"
  grep -m 10 -E "%Error" "$build/build_path.log" | sed 's/^/  /'
  failed=$((failed + ${#path_seeds[@]}))
elif (($# == 0)) || [[ " $* " == *" member_path "* ]]; then
  echo "== member path"
  for seed in "${path_seeds[@]}"; do
    log=$build/member_path_$seed.log
    timeout 600 "$build/path/tb_member_path" +verilator+rand+reset+2 +verilator+seed+"$seed" \
      +test=member_path +seed="$seed" +verilator+coverage+file+"$build/cov/member_path_$seed.dat" \
      > "$log" 2>&1
    rc=$?
    sed -i "s/^member_path: /member_path_$seed: /" "$log"
    record "member_path_$seed" $rc "$log"
  done
fi

echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
