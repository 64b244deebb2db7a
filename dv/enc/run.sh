#!/usr/bin/env bash
# Encoder unit tests on the enterprise and client sizes
set -uo pipefail
cd "$(dirname "$0")/../.."
build=${1:-build/enc}
shift $(($# > 0 ? 1 : 0))
jobs=${JOBS:-2}
mkdir -p "$build"
build=$(cd "$build" && pwd)

all_tests=(random read_errors backpressure desc_error reset boundary reload mixed stream slow_ports enable
  throughput throughput2)
ent_only=" throughput throughput2 "
tests=("${@:-${all_tests[@]}}")
known_list=dv/enc/known_failing.txt
sizes=(ent cli)
flags=(--binary --timing --assert --x-initial unique --x-assign unique -Wno-fatal -Irtl/lib
  --coverage-line --coverage-user dv/coverage/rtl_only.vlt
  -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0")
passed=0
failed=0
known=0
rm -rf "$build/cov"
mkdir -p "$build/cov"

# Take the encoder files in the order of the build's file list
mapfile -t enc_rtl < <(grep -E '^rtl/enc/' rtl/ks_ldpc_ent.f)
rtl=(rtl/ks_pkg.sv rtl/lib/*.sv "${enc_rtl[@]}")
tb=(dv/ref/ks_ref_code_pkg.sv dv/lib/ks_unit_tb_pkg.sv dv/lib/ks_tb_reset.sv dv/enc/tb_enc.sv)

# Parameters of each size
params() {
  case $1 in
    ent) echo "-GMAX_Z=256 -GNUM_DIES=128" ;;
    cli) echo "-GMAX_Z=128 -GNUM_DIES=32" ;;
  esac
}

source dv/lib/record.sh

# Build the reference self-test and both sizes side by side
share=$((jobs / 2 > 1 ? jobs / 2 : 1))
echo "== build tb_ref_enc and tb_enc for ${sizes[*]} (${#enc_rtl[@]} encoder files)"
verilator "${flags[@]}" --build-jobs 1 --Mdir "$build/ref" -o tb_ref_enc rtl/ks_pkg.sv \
  dv/ref/ks_ref_code_pkg.sv dv/lib/ks_unit_tb_pkg.sv dv/enc/tb_ref_enc.sv \
  --top-module tb_ref_enc > "$build/build_ref.log" 2>&1 &
pids=($!)
for size in "${sizes[@]}"; do
  # shellcheck disable=SC2046
  verilator "${flags[@]}" --build-jobs "$share" --Mdir "$build/$size" -o tb_enc \
    $(params "$size") "${rtl[@]}" "${tb[@]}" --top-module tb_enc \
    > "$build/build_$size.log" 2>&1 &
  pids+=($!)
done
status=()
for pid in "${pids[@]}"; do
  wait "$pid"
  status+=($?)
done

# Compare the reference encoder with every generated codeword
if [[ ${status[0]} -eq 0 && -x $build/ref/tb_ref_enc ]]; then
  echo "== reference encoder self-test"
  # Keep its empty coverage data out of the working folder and the cov folder
  timeout 300 "$build/ref/tb_ref_enc" +cases=dv/tests/cases \
    +verilator+coverage+file+"$build/ref/coverage.dat" > "$build/ref.log" 2>&1
  rc=$?
  grep -E "profiles, .* re-encoded" "$build/ref.log" | sed 's/^/  /'
  record ref_enc $rc "$build/ref.log"
else
  failed=$((failed + 1))
  echo "FAIL build tb_ref_enc, log $build/build_ref.log"
fi

# Run every test on each size with its own seed
for index in "${!sizes[@]}"; do
  size=${sizes[$index]}
  if [[ ${status[$((index + 1))]} -ne 0 || ! -x $build/$size/tb_enc ]]; then
    echo "FAIL build $size, log $build/build_$size.log"
    grep -m 10 -E "%Error" "$build/build_$size.log" | sed 's/^/  /'
    failed=$((failed + ${#tests[@]}))
    continue
  fi
  echo "== $size"
  seed=600
  for test in "${tests[@]}"; do
    seed=$((seed + 1))
    [[ $size != ent && $ent_only == *" $test "* ]] && continue
    log=$build/${test}_$size.log
    timeout 600 "$build/$size/tb_enc" +verilator+rand+reset+2 +verilator+seed+"$seed" \
      +cases=dv/tests/cases +test="$test" +seed="$seed" \
      +verilator+coverage+file+"$build/cov/${test}_$size.dat" > "$log" 2>&1
    rc=$?
    grep -h "^THROUGHPUT" "$log" | sed 's/^/  /'
    sed -i "s/^$test: /${test}_$size: /" "$log"
    record "${test}_$size" $rc "$log"
  done
done

echo "$known known failing"
echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
