#!/usr/bin/env bash
# Staging buffer and soft-bit assembler tests
set -uo pipefail
cd "$(dirname "$0")/../.."
build=${1:-build/staging}
jobs=${JOBS:-2}
mkdir -p "$build"
build=$(cd "$build" && pwd)

# Builds: name, slots, contexts, tests with their seeds
configs=(
  "ent 272 264"
  "small 12 16"
)
ent_tests=("hard 201" "soft 202" "conflict 203" "errors 204" "release 205" "pressure 206"
  "reset 207" "random 208" "rate 209" "bank_rate 210" "long_plane 215" "release_wait 217")
small_tests=("pressure 211" "release 212" "reset 213" "random 214" "long_plane 216" "release_wait 218")
flags=(--binary --timing --assert --x-initial unique --x-assign unique -Wno-fatal -Irtl/lib
  --coverage-line --coverage-user dv/coverage/rtl_only.vlt
  -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0")
rtl=(rtl/ks_pkg.sv rtl/lib/*.sv rtl/staging/*.sv)
passed=0
failed=0
rm -rf "$build/cov"
mkdir -p "$build/cov"

if ! command -v verilator > /dev/null; then
  echo "verilator not found"
  echo "0 passed, 1 failed"
  exit 1
fi

source dv/lib/record.sh

# Build both configurations side by side
share=$((jobs / 2 > 1 ? jobs / 2 : 1))
pids=()
for config in "${configs[@]}"; do
  read -r name slots ctx <<< "$config"
  echo "== build $name ($slots slots, $ctx contexts)"
  verilator "${flags[@]}" --build-jobs "$share" --Mdir "$build/$name" -o tb_staging \
    -GNUM_SLOTS="$slots" -GNUM_CTX="$ctx" "${rtl[@]}" dv/lib/ks_unit_tb_pkg.sv dv/lib/ks_tb_reset.sv \
    dv/staging/tb_staging.sv \
    --top-module tb_staging > "$build/build_$name.log" 2>&1 &
  pids+=($!)
done
status=()
for pid in "${pids[@]}"; do
  wait "$pid"
  status+=($?)
done

# Run every case of each configuration on its own
for index in "${!configs[@]}"; do
  read -r name slots ctx <<< "${configs[$index]}"
  if [[ $name == ent ]]; then
    tests=("${ent_tests[@]}")
  else
    tests=("${small_tests[@]}")
  fi
  if [[ ${status[$index]} -ne 0 ]]; then
    echo "FAIL build $name, log $build/build_$name.log"
    grep -m 10 -E "%Error" "$build/build_$name.log" | sed 's/^/  /'
    failed=$((failed + ${#tests[@]}))
    continue
  fi
  echo "== $name"
  for entry in "${tests[@]}"; do
    read -r test seed <<< "$entry"
    log=$build/${test}_$name.log
    timeout 600 "$build/$name/tb_staging" +verilator+rand+reset+2 "+verilator+seed+$seed" \
      +test="$test" +seed="$seed" +verilator+coverage+file+"$build/cov/${test}_$name.dat" \
      > "$log" 2>&1
    rc=$?
    grep -h "^RATE" "$log"
    sed -i "s/^$test: /${test}_$name: /" "$log"
    record "${test}_$name" $rc "$log"
  done
done

echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
