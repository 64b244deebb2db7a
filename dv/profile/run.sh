#!/usr/bin/env bash
# Build the profile unit testbench and run its tests
set -uo pipefail
cd "$(dirname "$0")/../.."
build=${1:-build/profile}
jobs=${JOBS:-2}
mkdir -p "$build"
build=$(cd "$build" && pwd)

tests=("list 201" "share 202" "llr 203" "reset 204" "map 205" "map_ports 206" "enc_rules 207"
  "enc_shapes 208" "enc_life 209" "enc_acquire 210" "enc_race 211" "stray_entry 212"
  "llr_write 213" "llr_race 214")
max_z_list=(256 128)
rtl=(rtl/ks_pkg.sv rtl/enc/ks_enc_pkg.sv rtl/lib/ks_ram_sp.sv rtl/lib/ks_rr_arb.sv
  rtl/profile/ks_profile_fetch.sv rtl/profile/ks_profile_list.sv rtl/profile/ks_profile_llr.sv
  rtl/profile/ks_profile_parity.sv rtl/profile/ks_profile_use.sv rtl/profile/ks_profile.sv)
passed=0
failed=0
rm -rf "$build/cov"
mkdir -p "$build/cov"

source dv/lib/record.sh

for max_z in "${max_z_list[@]}"; do
  obj=$build/z$max_z

  # Give the unit a map port per hard decoder of the build and one for the encoder
  ports=$((max_z == 256 ? 4 : 2))

  # Build from random initial state with assertions on
  echo "== build tb_profile with MAX_Z=$max_z and $ports map ports"
  if ! verilator --binary --timing --assert --x-initial unique --x-assign unique -Wno-fatal \
    --coverage-line --coverage-user dv/coverage/rtl_only.vlt \
    -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
    --build-jobs "$jobs" -Irtl/lib -Idv/profile -GMAX_Z="$max_z" -GNUM_MAP_PORTS="$ports" \
    -Mdir "$obj" -o tb_profile "${rtl[@]}" \
    dv/lib/ks_unit_tb_pkg.sv dv/lib/ks_tb_reset.sv dv/profile/tb_profile.sv --top-module tb_profile \
    >"$obj.build.log" 2>&1; then
    tail -n 20 "$obj.build.log"
    echo "build failed, log $obj.build.log"
    failed=$((failed + ${#tests[@]}))
    continue
  fi

  # Run each test on its fixed seed
  for entry in "${tests[@]}"; do
    name=${entry% *}
    seed=${entry#* }
    log=$build/${name}_z$max_z.log
    echo "== run $name (seed $seed)"
    timeout 600 "$obj/tb_profile" +verilator+rand+reset+2 +verilator+seed+"$seed" \
      +test="$name" +seed="$seed" +verilator+coverage+file+"$build/cov/${name}_z$max_z.dat" \
      >"$log" 2>&1
    rc=$?
    grep -E "^\[[0-9]+\]" "$log" | sed 's/^/  /'
    sed -i "s/^$name: /${name}_z$max_z: /" "$log"
    record "${name}_z$max_z" $rc "$log"
  done
done

echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
