#!/usr/bin/env bash
# Build the encoder datapath testbench and run its tests
set -uo pipefail
cd "$(dirname "$0")/../.."
build=${1:-build/enc_core}
jobs=${JOBS:-2}
cases=${CASES:-dv/tests/cases}
mkdir -p "$build"
build=$(cd "$build" && pwd)

tests=("each 301" "random 302" "alternate 303" "rotate 304" "reload 305" "reset 306"
  "generated 308" "throughput 307")
max_z_list=(256 128)
rtl=(rtl/ks_pkg.sv rtl/lib/ks_ram_1r1w.sv rtl/lib/ks_fifo.sv rtl/lib/ks_cshift.sv
  rtl/enc/ks_enc_core_pkg.sv rtl/enc/ks_enc_map.sv rtl/enc/ks_enc_gear.sv rtl/enc/ks_enc_acc.sv
  rtl/enc/ks_enc_solve.sv rtl/enc/ks_enc_pack.sv rtl/enc/ks_enc_core.sv)
passed=0
failed=0
rm -rf "$build/cov"
mkdir -p "$build/cov"

source dv/lib/record.sh

for max_z in "${max_z_list[@]}"; do
  obj=$build/z$max_z

  # Build from random initial state with assertions on
  echo "== build tb_enc_core with MAX_Z=$max_z"
  if ! verilator --binary --timing --assert --x-initial unique --x-assign unique -Wno-fatal \
    --coverage-line --coverage-user dv/coverage/rtl_only.vlt \
    -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
    --build-jobs "$jobs" -Irtl/lib -GMAX_Z="$max_z" -Mdir "$obj" -o tb_enc_core "${rtl[@]}" \
    dv/ref/ks_ref_code_pkg.sv dv/lib/ks_unit_tb_pkg.sv dv/lib/ks_tb_reset.sv \
    dv/lib/ks_tb_stream_source.sv dv/enc/tb_enc_core.sv --top-module tb_enc_core \
    > "$obj.build.log" 2>&1; then
    tail -n 20 "$obj.build.log"
    echo "build failed, log $obj.build.log"
    failed=$((failed + ${#tests[@]}))
    continue
  fi

  # Run each test on its fixed seed; the throughput needs Z = 256
  for entry in "${tests[@]}"; do
    name=${entry% *}
    seed=${entry#* }
    [[ $name == throughput && $max_z -lt 256 ]] && continue
    log=$build/${name}_z$max_z.log
    echo "== run $name (seed $seed)"
    timeout 600 "$obj/tb_enc_core" +verilator+rand+reset+2 +verilator+seed+"$seed" \
      +test="$name" +seed="$seed" +cases="$cases" \
      +verilator+coverage+file+"$build/cov/${name}_z$max_z.dat" > "$log" 2>&1
    rc=$?
    grep -h "^THROUGHPUT" "$log"
    sed -i "s/^$name: /${name}_z$max_z: /" "$log"
    record "${name}_z$max_z" $rc "$log"
  done
done

echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
