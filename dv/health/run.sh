#!/usr/bin/env bash
# Health monitor tests
set -uo pipefail
cd "$(dirname "$0")/../.."
source dv/lib/record.sh
source dv/lib/unit_suite.sh

# Seeds follow the place in this list, so add new tests at its end
all_tests=(basic hot_sets many_sets backpressure held_port walk_traffic queue_timing pending_window
  settings saturation erase clear split back_to_back arbiter reset init random sweep_edges
  clear_full)
known_list=dv/health/known_failing.txt
tb=(dv/lib/ks_unit_tb_pkg.sv dv/lib/ks_tb_reset.sv
  dv/ref/ks_ref_health_pkg.sv dv/health/tb_health.sv)
sizes=(ent:1024 cli:256)
suite_setup build/health "$@"

# Build the enterprise and client sizes
for size in "${sizes[@]}"; do
  name=${size%%:*}
  sets=${size#*:}
  echo "== build tb_health $name ($sets sets)"
  suite_build "$name" tb_health -GSETS="$sets" -f rtl/health/ks_health.f "${tb[@]}" \
    --top-module tb_health
done

# Run every test on its own seed at both sizes
for size in "${sizes[@]}"; do
  name=${size%%:*}
  suite_run "$name" "$([[ $name == ent ]] && echo 3 || echo 5)" 600 tb_health
done

suite_finish
