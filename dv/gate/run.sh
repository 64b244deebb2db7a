#!/usr/bin/env bash
# Gate-level check of the reduced build on its ASAP7 netlist
set -uo pipefail

here=$(cd "$(dirname "$0")" && pwd)
repo=$(cd "$here/../.." && pwd)
work=$(mkdir -p "${1:-$repo/build/gate}" && cd "${1:-$repo/build/gate}" && pwd)
: "${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow scripts}"
export TMPDIR=/tmp
jobs=${BUILD_JOBS:-2}

# Top-level tests on the netlist, each with its seed of dv/top/run.sh. Each must
# need no wire inside the block, because the netlist keeps none.
read -ra top_tests <<< "${GATE_TESTS:-clean:103 health_disturb:213}"
top_watchdog=${GATE_WATCHDOG:-50000}
top=ks_ldpc_gate
netlist=$work/$top.v
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
models=$repo/syn/asap7/models
start=$SECONDS

fail() {
  echo "FAIL gate: $1"
  echo "gate check failed after $((SECONDS - start)) s"
  exit 1
}

# Check the tools, the test list and the cell and macro models
[[ ${#top_tests[@]} -gt 0 ]] || fail "no top-level test named in GATE_TESTS"
for tool in yosys iverilog vvp verilator; do
  command -v "$tool" > /dev/null || fail "$tool is not on PATH"
done
cell_models=("$cells"/*RVT*.v)
[[ -f ${cell_models[0]} ]] || fail "no ASAP7 RVT cell models in $cells"
[[ -f $cells/empty.v ]] || fail "missing $cells/empty.v"
ram_models=()
while read -r line; do
  [[ -z $line || $line == \#* ]] && continue
  [[ -f $repo/$line ]] || fail "missing RAM model $line"
  ram_models+=("$repo/$line")
done < "$models/ks_asap7_models.f"
[[ ${#ram_models[@]} -gt 0 ]] || fail "no RAM models listed in $models/ks_asap7_models.f"

# Synthesize, or reuse a netlist that is newer than every source
"$here/synth.sh" "$work" || fail "synthesis"
[[ -s $netlist ]] || fail "missing netlist $netlist"

# Require a model for every macro in the netlist
macros=$(grep -oE "^ *fake(ram7|regfile)_[0-9x]+ " "$netlist" | tr -d ' ' | sort -u)
for macro in $macros; do
  [[ -f $models/$macro.sv ]] || fail "no model for macro $macro"
done
echo "== macros in the netlist: $(echo "$macros" | tr '\n' ' ')"

# Check the reset from X in Icarus
echo "== from-X reset check in Icarus"
t0=$SECONDS
if ! iverilog -g2012 -gno-specify -o "$work/tb_gate_x.vvp" -s tb_gate_x \
  "$repo/rtl/ks_pkg.sv" "$netlist" "${ram_models[@]}" "${cell_models[@]}" "$cells/empty.v" \
  "$here/tb_gate_x.sv" > "$work/x_build.log" 2>&1; then
  tail -n 20 "$work/x_build.log"
  fail "Icarus build, see $work/x_build.log"
fi
vvp -n "$work/tb_gate_x.vvp" 2>&1 | tee "$work/x_check.log"
if ! grep -q "^TEST PASSED" "$work/x_check.log" || grep -q "^ERROR" "$work/x_check.log"; then
  fail "from-X reset check, see $work/x_check.log"
fi
echo "== from-X reset check passed in $((SECONDS - t0)) s"

# Replace each cell by its Liberty function for Verilator. Its build of the
# netlist with the cell models had not finished elaborating after 8 minutes,
# and in two-state simulation the functions and the models agree.
flat=$work/${top}_flat.v
libs=("$FLOW_HOME"/platforms/asap7/lib/NLDM/asap7sc7p5t_*_RVT_SS_nldm_2*.lib*)
macro_libs=("$FLOW_HOME"/platforms/asap7/lib/NLDM/fakeram7_*.lib
  "$FLOW_HOME"/platforms/asap7/lib/NLDM/fakeregfile_*.lib)
[[ ${#libs[@]} -eq 5 ]] || fail "expected 5 ASAP7 RVT Liberty files, found ${#libs[@]}"
if [[ ! -f $flat || $netlist -nt $flat ]]; then
  echo "== mapping the netlist's cells to their Liberty functions"
  t0=$SECONDS
  if ! yosys -q -l "$work/flat.log" -p "
    $(printf 'read_liberty -ignore_miss_func %s; ' "${libs[@]}")
    $(printf 'read_liberty -lib %s; ' "${macro_libs[@]}")
    read_verilog $netlist;
    hierarchy -check -top $top;
    flatten -noscopeinfo;
    opt_clean -purge;
    write_verilog -noattr $flat.tmp
  "; then
    fail "mapping the cells, see $work/flat.log"
  fi
  mv "$flat.tmp" "$flat"
  echo "== mapped in $((SECONDS - t0)) s"
fi

# Run the top-level test in Verilator on the netlist. Its C++ is compiled without
# optimization, because -Os on about 170 MB of netlist code takes far longer
# than the short test saves.
echo "== building tb_top on the netlist"
t0=$SECONDS
(
  cd "$repo" &&
    verilator --binary --timing --assert --x-initial unique --x-assign unique -j "$jobs" \
      --timescale 1ps/1ps -Wno-fatal -Wno-lint -Wno-style +define+KS_GATE \
      -Irtl/lib -Idv/top rtl/ks_pkg.sv "$flat" "${ram_models[@]}" \
      dv/ref/ks_ref_code_pkg.sv dv/ref/ks_ref_soft_pkg.sv dv/tb/ks_nand_vt_pkg.sv \
      dv/tb/ks_tb_pkg.sv dv/tb/ks_tb_spec_pkg.sv dv/tb/ks_nand_pkg.sv dv/ref/ks_ref_pkg.sv \
      dv/ref/ks_ref_stripe_pkg.sv dv/ref/ks_ref_prog_pkg.sv dv/tb/ks_tb_apb.sv dv/tb/ks_tb_desc.sv \
      dv/tb/ks_tb_cpl.sv dv/tb/ks_tb_pdesc.sv dv/tb/ks_tb_pcpl.sv dv/tb/ks_tb_axi_mem.sv \
      dv/tb/ks_tb_chan.sv dv/tb/ks_tb_health.sv dv/top/tb_top.sv \
      -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
      --top-module tb_top -Mdir "$work/top_obj" -o tb_top
) > "$work/top_build.log" 2>&1
if [[ $? -ne 0 || ! -x $work/top_obj/tb_top ]]; then
  tail -n 20 "$work/top_build.log"
  fail "Verilator build, see $work/top_build.log"
fi
echo "== built in $((SECONDS - t0)) s"

# Run each test, and go on after a failure so that every verdict is reported
passed=0
failed=0
for entry in "${top_tests[@]}"; do
  name=${entry%%:*}
  seed=${entry##*:}
  log=$work/top_$name.log
  echo "== running $name on the netlist (seed $seed)"
  t0=$SECONDS
  "$work/top_obj/tb_top" +test="$name" +seed="$seed" +verilator+seed+"$seed" \
    +verilator+rand+reset+2 +watchdog="$top_watchdog" +cases="$repo/dv/tests/cases" > "$log" 2>&1
  grep -E "^(summary|TEST|ERROR)|watchdog" "$log" | head -n 20
  if grep -q "^TEST PASSED" "$log" && ! grep -qE "^ERROR|%Error|Assertion failed" "$log"; then
    echo "== $name passed on the netlist in $((SECONDS - t0)) s"
    passed=$((passed + 1))
  else
    echo "FAIL gate: top-level test $name on the netlist, see $log"
    failed=$((failed + 1))
  fi
done
echo "$passed passed, $failed failed"
if ((failed > 0)); then
  echo "gate check failed after $((SECONDS - start)) s"
  exit 1
fi
echo "gate check passed in $((SECONDS - start)) s"
