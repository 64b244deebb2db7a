#!/usr/bin/env bash
# Cell count of units before layout
set -uo pipefail

here=$(cd "$(dirname "$0")" && pwd)
work=$(mkdir -p "${1:-build/pnr-count}" && cd "${1:-build/pnr-count}" && pwd)
shift $(($# > 0 ? 1 : 0))
: "${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow scripts}"
export TMPDIR=/tmp

# Pick the units, all of the table by default
units=("$@")
if [[ ${#units[@]} -eq 0 ]]; then
  mapfile -t units < <(awk '!/^#/ && NF { print $1 }' "$here/units.txt")
fi

# Run the flow's synthesis step only, then read its statistics
failed=0
printf '%s\n' "unit | top | cells | macros"
for unit in "${units[@]}"; do
  top=$(awk -v unit="$unit" '$1 == unit { print $2; exit }' "$here/units.txt")
  if [[ -z $top ]]; then
    echo "$unit | ERROR unknown unit (see $here/units.txt)"
    failed=$((failed + 1))
    continue
  fi
  dir=$work/$unit
  rm -rf "$dir"
  mkdir -p "$dir"
  echo "== $unit: synthesis started $(date -u +%H:%M), log $dir/synth.log" >&2
  if ! make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$here/config.mk" KS_UNIT="$unit" \
    WORK_HOME="$dir" NUM_CORES="${NUM_CORES:-1}" synth > "$dir/synth.log" 2>&1; then
    echo "$unit | ERROR synthesis failed, see $dir/synth.log"
    failed=$((failed + 1))
    continue
  fi

  # A flat run has the count in the top's own section, macros included. With
  # SYNTH_HIERARCHICAL=1 the hierarchy section gives the total, and the count
  # of every module instance goes to modules.txt.
  stat=$dir/reports/asap7/$unit/base/synth_stat.txt
  if grep -q "^=== design hierarchy ===" "$stat" 2> /dev/null; then
    awk '/^=== design hierarchy ===/ { found = 1; next } found && / wires$/ { exit } found && $1 ~ /^[0-9]+$/ && NF == 3 { print }' \
      "$stat" > "$dir/modules.txt"
    cells=$(awk -v top="$top" '$3 == top { print $1; exit }' "$dir/modules.txt")
    macros=$(awk '/^=== design hierarchy ===/ { found = 1 } found && $NF ~ /^fake/ { n += $1 } END { print n + 0 }' "$stat")
  else
    cells=$(awk -v top="=== $top ===" '$0 == top { found = 1 } found && $NF == "cells" { print $1; exit }' "$stat" 2> /dev/null)
    macros=$(awk -v top="=== $top ===" '$0 == top { found = 1 } found && $NF ~ /^fake/ { n += $1 } found && /^$/ && n { exit } END { print n + 0 }' "$stat" 2> /dev/null)
  fi
  if [[ ! $cells =~ ^[0-9]+$ ]]; then
    echo "$unit | ERROR no cell count for $top in $stat"
    failed=$((failed + 1))
    continue
  fi
  echo "$unit | $top | $cells | $macros"
  [[ -f $dir/modules.txt ]] && echo "== $unit: module counts in $dir/modules.txt" >&2
done
echo "== $((${#units[@]} - failed)) of ${#units[@]} units counted"
exit $((failed > 0))
