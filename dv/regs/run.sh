#!/usr/bin/env bash
# Check the register header against the RTL of both builds
set -uo pipefail
cd "$(dirname "$0")/../.."
out=${1:-build/regs}
mkdir -p "$out"

rtl=(
  rtl/ks_pkg.sv
  rtl/enc/ks_enc_pkg.sv
  rtl/lib/ks_ram_sp.sv
  rtl/lib/ks_rr_arb.sv
  rtl/regs/ks_regs_stat.sv
  rtl/regs/ks_regs_log.sv
  rtl/regs/ks_regs.sv
  rtl/profile/ks_profile.sv
  rtl/profile/ks_profile_fetch.sv
  rtl/profile/ks_profile_list.sv
  rtl/profile/ks_profile_llr.sv
  rtl/profile/ks_profile_parity.sv
  rtl/profile/ks_profile_use.sv
)

total_pass=0
total_fail=0
rm -rf "$out/cov"
mkdir -p "$out/cov"

# Add the counts of a log's last result line, or one failure if it has none
count() {
  local log=$1 line
  line=$(grep -E '[0-9]+ passed, [0-9]+ failed' "$log" | tail -n 1)
  if [[ -z "$line" ]]; then
    echo "no result line in $log, counted as failed"
    total_fail=$((total_fail + 1))
    return
  fi
  total_pass=$((total_pass + $(grep -oE '[0-9]+ passed' <<< "$line" | cut -d' ' -f1)))
  total_fail=$((total_fail + $(grep -oE '[0-9]+ failed' <<< "$line" | cut -d' ' -f1)))
}

for build in ent cli; do
  dir=$out/$build
  rm -rf "$dir"
  mkdir -p "$dir"
  echo "== build $build"

  # Take the build parameters from the build's top-level wrapper, which passes
  # each one as a named localparam
  params=()
  wrapper=rtl/ks_ldpc_$build.sv
  for name in MAX_Z NUM_HARD_DEC SOFT_LANES HOST_CTX MEMBER_CTX NUM_SLOTS NUM_DIES; do
    local_name=$(sed -nE "s/^\s*\.$name\s*\((\w+)\).*/\1/p" "$wrapper" | head -n 1)
    value=$(sed -nE "s/^\s*localparam int unsigned $local_name = ([0-9]+);.*/\1/p" "$wrapper" |
      head -n 1)
    if [[ -z "$value" ]]; then
      echo "FAIL cannot find $name in rtl/ks_ldpc_$build.sv"
      total_fail=$((total_fail + 1))
      continue 2
    fi
    params+=("-G$name=$value")
  done
  echo "parameters: ${params[*]}"

  # Check the header and extract its values
  python3 dv/regs/check_header.py sw/ks_ldpc_regs.h rtl/ks_pkg.sv "$build" "$dir/regs_expected.svh" \
    2>&1 | tee "$dir/header.log"
  count "$dir/header.log"
  if [[ ! -s "$dir/regs_expected.svh" ]]; then
    echo "FAIL no expected values for $build"
    total_fail=$((total_fail + 1))
    continue
  fi

  # Build and run the testbench from random initial state
  echo "building testbench"
  if ! verilator --binary --timing --assert --x-initial unique --x-assign unique -j 2 \
      --coverage-line --coverage-user dv/coverage/rtl_only.vlt \
      -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
      -Wno-fatal -Irtl/lib -I"$dir" -Mdir "$dir/obj" -o sim "${params[@]}" \
      "${rtl[@]}" dv/lib/ks_unit_tb_pkg.sv dv/tb/ks_tb_spec_pkg.sv dv/lib/ks_tb_reset.sv \
      dv/regs/tb_regs_header.sv \
      --top-module tb_regs_header \
      > "$dir/build.log" 2>&1; then
    tail -n 20 "$dir/build.log"
    echo "FAIL testbench build for $build"
    total_fail=$((total_fail + 1))
    continue
  fi
  timeout 300 "$dir/obj/sim" +verilator+rand+reset+2 +verilator+seed+301 +seed=301 \
    +verilator+coverage+file+"$out/cov/$build.dat" 2>&1 |
    tee "$dir/sim.log" | grep -E "^\[|FAIL|passed"
  count "$dir/sim.log"
done

echo "regs_header: $total_pass passed, $total_fail failed"
[[ $total_fail -eq 0 ]]
