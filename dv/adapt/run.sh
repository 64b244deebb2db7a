#!/usr/bin/env bash
# LLR adaptation unit tests
set -uo pipefail
cd "$(dirname "$0")/../.."
source dv/lib/record.sh
source dv/lib/unit_suite.sh

# Seeds follow the place in this list, so add new tests at its end
all_tests=(basic random verdict_order unmatched failed not_converged clear disable clip saturation
  window decay min_count strobes credit reset member reg_wait mask_live collide stat_timing groups
  rule_values verdict_gap)
known_list=dv/adapt/known_failing.txt
tb=(dv/lib/ks_unit_tb_pkg.sv dv/lib/ks_tb_reset.sv dv/ref/ks_ref_adapt_pkg.sv dv/adapt/tb_adapt.sv)
sizes=(ent:256:256 cli:64:128)
suite_setup build/adapt "$@"

# Build the enterprise and client sizes
for size in "${sizes[@]}"; do
  IFS=: read -r name host_ctx max_z <<< "$size"
  echo "== build tb_adapt $name (HOST_CTX $host_ctx, MAX_Z $max_z)"
  suite_build "$name" tb_adapt -GHOST_CTX="$host_ctx" -GMAX_Z="$max_z" -f rtl/adapt/ks_adapt.f \
    "${tb[@]}" --top-module tb_adapt
done

# Run every test on its own seed at both sizes
for size in "${sizes[@]}"; do
  name=${size%%:*}
  suite_run "$name" "$([[ $name == ent ]] && echo 7 || echo 9)" 900 tb_adapt
done

suite_finish
