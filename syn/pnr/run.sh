#!/usr/bin/env bash
# Lay out units on ASAP7
set -uo pipefail

here=$(cd "$(dirname "$0")" && pwd)
repo=$(cd "$here/../.." && pwd)
work=$(mkdir -p "${1:-$repo/build/pnr}" && cd "${1:-$repo/build/pnr}" && pwd)
shift $(($# > 0 ? 1 : 0))
: "${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow scripts}"
cores=${NUM_CORES:-3}
# Free memory in GB that a unit needs before it starts, 3 GB of it spare
need_gb=${KS_PNR_MEMORY_GB:-9}

# Short TMPDIR, because abc can hang on a long one
export TMPDIR=/tmp

# Pick the units, by default the rows of the table marked for layout
units=("$@")
if [[ ${#units[@]} -eq 0 ]]; then
  mapfile -t units < <(awk '!/^#/ && NF && $7 == "yes" { print $1 }' "$here/units.txt")
fi
if [[ ${#units[@]} -eq 0 ]]; then
  echo "no unit marked for layout in $here/units.txt"
  exit 1
fi
for unit in "${units[@]}"; do
  if ! awk -v unit="$unit" '$1 == unit { found = 1 } END { exit !found }' "$here/units.txt"; then
    echo "unknown unit $unit (see $here/units.txt)"
    exit 1
  fi
done

# Wait until the machine has the memory for one more flow
wait_for_memory() {
  local free_gb
  while true; do
    free_gb=$(awk '/MemAvailable/ { printf "%d", $2 / 1048576 }' /proc/meminfo)
    [[ $free_gb -ge $need_gb ]] && return
    echo "== waiting for memory: $free_gb GB free, $need_gb GB needed"
    sleep 60
  done
}

# Run the flow to the final database, then the result script
run_unit() {
  local unit=$1
  local dir=$work/$unit
  local start
  local flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$here/config.mk" KS_UNIT="$unit"
    WORK_HOME="$dir" NUM_CORES="$cores")
  rm -rf "$dir"
  mkdir -p "$dir"
  start=$(date +%s)

  echo "== $unit: flow started $(date -u +%H:%M), log $dir/flow.log"
  if ! "${flow[@]}" > "$dir/flow.log" 2>&1; then
    echo "FAIL $unit: flow stopped after $(($(date +%s) - start)) s, see $dir/flow.log"
    grep -m 5 -E "^\[ERROR|^Error|Error:" "$dir/flow.log" | sed 's/^/  /'
    return 1
  fi
  echo "== $unit: routed in $(($(date +%s) - start)) s, reading results"

  # Check the log too, because the flow's run target pipes OpenROAD into tee
  if ! "${flow[@]}" run RUN_SCRIPT="$here/results.tcl" RUN_LOG_NAME_STEM=ks_results \
    > "$dir/results.log" 2>&1 || ! grep -q "^== wrote" "$dir/results.log"; then
    echo "FAIL $unit: result script, see $dir/results.log"
    tail -n 5 "$dir/results.log" | sed 's/^/  /'
    return 1
  fi
  echo "== $unit: done in $(($(date +%s) - start)) s"
}

# Lay out one unit at a time
echo "== laying out ${units[*]} into $work on $cores cores"
for unit in "${units[@]}"; do
  wait_for_memory
  run_unit "$unit"
done

# Tabulate every unit; a missing or unparsed report fails the run
python3 "$here/report.py" "$work" "${units[@]}"
