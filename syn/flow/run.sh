#!/usr/bin/env bash
# Synthesize and time units on ASAP7
set -uo pipefail

here=$(cd "$(dirname "$0")" && pwd)
repo=$(cd "$here/../.." && pwd)
work=$(mkdir -p "${1:-$repo/build/syn}" && cd "${1:-$repo/build/syn}" && pwd)
shift $(($# > 0 ? 1 : 0))
: "${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow scripts}"
jobs=${KS_SYN_JOBS:-2}

# Short TMPDIR, because abc can hang on a long one
export TMPDIR=/tmp

# Read the unit table
declare -A unit_top unit_sources unit_params unit_blackboxes unit_hierarchy
order=()
linked=()
while read -r unit top sources params blackboxes hierarchy; do
  [[ -z $unit || $unit == \#* ]] && continue
  [[ $hierarchy == flat ]] && order+=("$unit")
  [[ $hierarchy == linked ]] && linked+=("$unit")
  unit_top[$unit]=$top
  unit_sources[$unit]=$sources
  unit_params[$unit]=$params
  unit_blackboxes[$unit]=$blackboxes
  unit_hierarchy[$unit]=$hierarchy
done < "$here/units.txt"

selected=("$@")
if [[ ${#selected[@]} -eq 0 ]]; then
  selected=("${order[@]}" "${linked[@]}")
fi
for unit in "${selected[@]}"; do
  if [[ -z ${unit_top[$unit]:-} ]]; then
    echo "unknown unit $unit (see $here/units.txt)"
    exit 1
  fi
done

# List a unit's sources in order: package, library, then each entry of the spec
expand_sources() {
  local spec=$1 entry file line
  local -a files=("$repo/rtl/ks_pkg.sv")
  for file in "$repo"/rtl/lib/*.sv; do
    files+=("$file")
  done
  IFS=, read -ra entries <<< "$spec"
  for entry in "${entries[@]}"; do
    if [[ $entry == *.f ]]; then
      if [[ ! -f $repo/$entry ]]; then
        echo "missing file list $entry" >&2
        return 1
      fi
      while read -r line; do
        [[ -z $line || $line == +* || $line == //* || $line == \#* || $line == *.vlt ]] && continue
        files+=("$repo/$line")
      done < "$repo/$entry"
    else
      local -a matched=()
      for file in $repo/$entry; do
        [[ -f $file ]] && matched+=("$file")
      done
      if [[ ${#matched[@]} -eq 0 ]]; then
        echo "no source matches $entry" >&2
        return 1
      fi
      files+=("${matched[@]}")
    fi
  done

  # Keep the first mention of each file
  printf '%s\n' "${files[@]}" | awk '!seen[$0]++' | tr '\n' ' '
}

# Synthesize one unit and time it
run_unit() {
  local unit=$1
  local dir=$work/$unit
  local start sources
  rm -rf "$dir"
  mkdir -p "$dir"
  start=$(date +%s)
  if ! sources=$(expand_sources "${unit_sources[$unit]}" 2> "$dir/sources.err"); then
    echo "FAIL $unit: $(cat "$dir/sources.err")" | tee "$dir/failed"
    return 1
  fi

  tr ' ' '\n' <<< "$sources" | sed '/^$/d' > "$dir/sources.txt"

  export KS_REPO=$repo
  export KS_UNIT=$unit
  export KS_TOP=${unit_top[$unit]}
  export KS_SOURCES=$sources
  export KS_PARAMS=""
  export KS_BLACKBOXES=""
  export KS_HIER=""
  [[ ${unit_hierarchy[$unit]} == keep ]] && KS_HIER=1
  if [[ ${unit_params[$unit]} != - ]]; then
    KS_PARAMS=$(tr ',=' '  ' <<< "${unit_params[$unit]}")
  fi
  if [[ ${unit_blackboxes[$unit]} != - ]]; then
    KS_BLACKBOXES=$(tr ',' ' ' <<< "${unit_blackboxes[$unit]}")
  fi
  local flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$here/config.mk" WORK_HOME="$dir")

  echo "== $unit: synth $KS_TOP"
  local results=$dir/results/asap7/$unit/base

  # A black box needs an empty module in the netlist before OpenROAD reads it
  if [[ -n $KS_BLACKBOXES ]]; then
    if ! "${flow[@]}" "$results/1_2_yosys.v" > "$dir/synth.log" 2>&1; then
      echo "FAIL $unit: synth, see $dir/synth.log" | tee "$dir/failed"
      grep -m 5 -iE "error|fatal" "$dir/synth.log" | sed 's/^/  /'
      return 1
    fi
    # shellcheck disable=SC2086
    if ! "$here/blackbox_stubs.sh" "$results" $KS_BLACKBOXES >> "$dir/synth.log" 2>&1; then
      echo "FAIL $unit: black box stubs, see $dir/synth.log" | tee "$dir/failed"
      return 1
    fi
  fi
  # Read the netlist into OpenROAD as it stands, because the synth target
  # would remake it without the stubs whenever a source changed meanwhile
  local odb_target=synth
  [[ -n $KS_BLACKBOXES ]] && odb_target=do-1_synth
  if ! "${flow[@]}" "$odb_target" >> "$dir/synth.log" 2>&1; then
    echo "FAIL $unit: synth, see $dir/synth.log" | tee "$dir/failed"
    grep -m 5 -iE "error|fatal" "$dir/synth.log" | sed 's/^/  /'
    return 1
  fi
  echo "== $unit: synth done in $(($(date +%s) - start)) s, timing at WC"

  if ! "${flow[@]}" run RUN_SCRIPT="$here/timing.tcl" RUN_LOG_NAME_STEM=timing \
    > "$dir/timing.log" 2>&1; then
    echo "FAIL $unit: timing, see $dir/timing.log" | tee "$dir/failed"
    tail -n 5 "$dir/timing.log" | sed 's/^/  /'
    return 1
  fi

  # Split the cells of a hierarchical run by sub-block
  if [[ -n $KS_HIER ]]; then
    if ! python3 "$here/blocks.py" "$results/1_2_yosys.v" "$KS_TOP" > "$dir/blocks.txt" \
      2> "$dir/blocks.err"; then
      echo "FAIL $unit: sub-block count, see $dir/blocks.err" | tee "$dir/failed"
      return 1
    fi
    echo "== $unit: cells by sub-block"
    cat "$dir/blocks.txt"
  fi
  echo "== $unit: done in $(($(date +%s) - start)) s"
}

# Fill the black boxes of a top unit's netlist with other units' netlists and
# time the whole in one run
link_unit() {
  local unit=$1
  local dir=$work/$unit
  local top_unit=${unit_sources[$unit]}
  local start fill box from params
  local -a entries fills=()
  rm -rf "$dir"
  mkdir -p "$dir"
  start=$(date +%s)

  # Pair each black box with the netlist and parameters of its unit
  IFS=, read -ra entries <<< "${unit_blackboxes[$unit]}"
  for fill in "${entries[@]}"; do
    box=${fill%%=*}
    from=${fill#*=}
    if [[ $from == - && ${unit_hierarchy[$unit]} == partial ]]; then
      fills+=("$box==")
      continue
    fi
    if [[ -z ${unit_top[$from]:-} || ${unit_top[$from]} != "$box" ]]; then
      echo "FAIL $unit: $box is not the top of a unit named $from" | tee "$dir/failed"
      return 1
    fi
    params=""
    [[ ${unit_params[$from]} != - ]] && params=$(tr '=' ':' <<< "${unit_params[$from]}")
    fills+=("$box=$work/$from/results/asap7/$from/base/1_2_yosys.v=$params")
  done

  export KS_REPO=$repo
  export KS_UNIT=$unit
  export KS_TOP=${unit_top[$unit]}
  export KS_SOURCES
  KS_SOURCES=$(tr '\n' ' ' < "$work/$top_unit/sources.txt" 2> /dev/null)
  export KS_PARAMS=""
  export KS_BLACKBOXES=""
  export KS_HIER=""
  export KS_LINKED=1
  local results=$dir/results/asap7/$unit/base
  local top_results=$work/$top_unit/results/asap7/$top_unit/base
  mkdir -p "$results"
  printf '%s\n' $KS_SOURCES > "$dir/sources.txt"

  echo "== $unit: linking $top_unit with ${unit_blackboxes[$unit]}"
  if ! python3 "$here/link.py" "$results/1_2_yosys.v" "$top_results/1_2_yosys.v" \
    "$top_results/blackbox_params.txt" "${fills[@]}" > "$dir/link.log" 2>&1; then
    echo "FAIL $unit: link, see $dir/link.log" | tee "$dir/failed"
    sed 's/^/  /' "$dir/link.log"
    return 1
  fi
  cp "$here/constraint.sdc" "$results/1_2_yosys.sdc"

  echo "== $unit: timing the linked netlist at WC"
  if ! make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$here/config.mk" WORK_HOME="$dir" run \
    RUN_SCRIPT="$here/timing.tcl" RUN_LOG_NAME_STEM=timing > "$dir/timing.log" 2>&1; then
    echo "FAIL $unit: timing, see $dir/timing.log" | tee "$dir/failed"
    tail -n 5 "$dir/timing.log" | sed 's/^/  /'
    return 1
  fi
  echo "== $unit: done in $(($(date +%s) - start)) s"
}

# Run the synthesized units, at most $jobs at a time, then the linked ones
echo "== synthesizing ${selected[*]} into $work, $jobs at a time"
running=0
for unit in "${selected[@]}"; do
  [[ ${unit_hierarchy[$unit]} == linked || ${unit_hierarchy[$unit]} == partial ]] && continue
  if [[ $running -ge $jobs ]]; then
    wait -n
    running=$((running - 1))
  fi
  run_unit "$unit" &
  running=$((running + 1))
done
wait
for unit in "${selected[@]}"; do
  if [[ ${unit_hierarchy[$unit]} == linked || ${unit_hierarchy[$unit]} == partial ]]; then
    link_unit "$unit"
  fi
done

# Tabulate every selected unit; a missing or unparsed report fails the run
python3 "$here/summary.py" "$work" "$repo" "${selected[@]}"
