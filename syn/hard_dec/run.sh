#!/usr/bin/env bash
# Hard decoder synthesis and timing
set -euo pipefail

here=$(cd "$(dirname "$0")" && pwd)
repo=$(cd "$here/../.." && pwd)
work=$(mkdir -p "${1:-$repo/build/syn}" && cd "${1:-$repo/build/syn}" && pwd)
: "${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow scripts}"

# Short TMPDIR, because abc can hang on a long one
export TMPDIR=/tmp

flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$here/config.mk" WORK_HOME="$work")
reports=$work/reports/asap7/hard_dec/base
logs=$work/logs/asap7/hard_dec/base

# Synthesize
echo "== synth ks_hard_dec into $work"
start=$(date +%s)
if ! "${flow[@]}" synth >"$work/synth.log" 2>&1; then
  tail -n 30 "$work/synth.log"
  echo "synth FAILED (see $work/synth.log)"
  exit 1
fi
echo "synth done in $(($(date +%s) - start)) s"

# Time the netlist at the slow corner
echo "== timing at WC"
if ! "${flow[@]}" run RUN_SCRIPT="$here/timing.tcl" RUN_LOG_NAME_STEM=timing \
  >"$work/timing.log" 2>&1; then
  tail -n 30 "$work/timing.log"
  echo "timing FAILED (see $work/timing.log)"
  exit 1
fi
if ! grep -q '^== summary' "$logs/timing.log"; then
  echo "timing FAILED (no summary in $logs/timing.log)"
  exit 1
fi
sed -n '/^== summary/,$p' "$logs/timing.log"
echo "full paths in $reports/timing_paths.rpt"
echo "total $(($(date +%s) - start)) s"
