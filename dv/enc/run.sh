#!/usr/bin/env bash
# Encoder unit and datapath tests on the enterprise and client sizes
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
core_tests=("each 301" "random 302" "alternate 303" "rotate 304" "reload 305" "reset 306"
  "generated 308" "throughput 307")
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
tb=(dv/ref/ks_ref_code_pkg.sv dv/lib/ks_unit_tb_pkg.sv dv/lib/ks_tb_reset.sv)

# Parameters of each size
params() {
  case $1 in
    ent) echo "-GMAX_Z=256 -GNUM_DIES=128" ;;
    cli) echo "-GMAX_Z=128 -GNUM_DIES=32" ;;
  esac
}

source dv/lib/record.sh

# Build one bench into its folder: name, top, then the Verilator arguments
build_one() {
  local name=$1 top=$2
  shift 2
  verilator "${flags[@]}" --build-jobs 1 --Mdir "$build/$name" -o "$top" "$@" \
    --top-module "$top" > "$build/build_$name.log" 2>&1
}

# Build the reference self-test, the unit bench and the datapath bench of
# both sizes, at most as many at once as the job budget allows
echo "== build tb_ref_enc, tb_enc and tb_enc_core for ${sizes[*]} (${#enc_rtl[@]} encoder files)"
targets=(ref)
build_one ref tb_ref_enc rtl/ks_pkg.sv dv/ref/ks_ref_code_pkg.sv dv/lib/ks_unit_tb_pkg.sv \
  dv/enc/tb_ref_enc.sv &
pids=($!)
for size in "${sizes[@]}"; do
  for bench in unit core; do
    while (($(jobs -rp | wc -l) >= (jobs > 2 ? jobs : 2))); do wait -n; done
    # shellcheck disable=SC2046
    if [[ $bench == unit ]]; then
      build_one "$size" tb_enc $(params "$size") "${rtl[@]}" "${tb[@]}" dv/enc/tb_enc.sv &
    else
      build_one "core_$size" tb_enc_core $(params "$size" | cut -d' ' -f1) "${rtl[@]}" "${tb[@]}" \
        dv/lib/ks_tb_stream_source.sv dv/enc/tb_enc_core.sv &
    fi
    pids+=($!)
    targets+=("$([[ $bench == unit ]] && echo "$size" || echo "core_$size")")
  done
done
declare -A built=()
for index in "${!pids[@]}"; do
  wait "${pids[$index]}"
  built[${targets[$index]}]=$?
done

# Compare the reference encoder with every generated codeword
if [[ ${built[ref]} -eq 0 && -x $build/ref/tb_ref_enc ]]; then
  echo "== reference encoder self-test"
  timeout 300 "$build/ref/tb_ref_enc" +cases=dv/tests/cases > "$build/ref.log" 2>&1
  rc=$?
  grep -E "profiles, .* re-encoded" "$build/ref.log" | sed 's/^/  /'
  record ref_enc $rc "$build/ref.log"
else
  failed=$((failed + 1))
  echo "FAIL build tb_ref_enc, log $build/build_ref.log"
fi

# Run every unit test on each size with its own seed
for size in "${sizes[@]}"; do
  if [[ ${built[$size]} -ne 0 || ! -x $build/$size/tb_enc ]]; then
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

# Run the datapath tests when every test is asked for, the throughput on the enterprise size
if (($# == 0)); then
  for size in "${sizes[@]}"; do
    if [[ ${built[core_$size]} -ne 0 || ! -x $build/core_$size/tb_enc_core ]]; then
      echo "FAIL build core_$size, log $build/build_core_$size.log"
      grep -m 10 -E "%Error" "$build/build_core_$size.log" | sed 's/^/  /'
      failed=$((failed + ${#core_tests[@]}))
      continue
    fi
    echo "== datapath $size"
    for entry in "${core_tests[@]}"; do
      name=${entry% *}
      seed=${entry#* }
      [[ $name == throughput && $size != ent ]] && continue
      log=$build/core_${name}_$size.log
      timeout 600 "$build/core_$size/tb_enc_core" +verilator+rand+reset+2 +verilator+seed+"$seed" \
        +test="$name" +seed="$seed" +cases=dv/tests/cases \
        +verilator+coverage+file+"$build/cov/core_${name}_$size.dat" > "$log" 2>&1
      rc=$?
      grep -h "^THROUGHPUT" "$log" | sed 's/^/  /'
      sed -i "s/^$name: /core_${name}_$size: /" "$log"
      record "core_${name}_$size" $rc "$log"
    done
  done
fi

echo "$known known failing"
echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
