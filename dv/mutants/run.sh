#!/usr/bin/env bash
# Mutant run
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
here=$root/dv/mutants
out=${1:?usage: dv/mutants/run.sh OUT_DIR [ID...]}
shift
chosen=" $* "
mkdir -p "$out"
out=$(cd "$out" && pwd)
table=${MUTANT_TABLE:-$here/mutants.tsv}
# Run one mutant a core. Verilator's own pass is single-threaded and takes most
# of a mutant's build once ccache holds the objects of the unchanged files. A
# top-level build gets half the cores, because a fault that removes a signal
# changes the header of every generated file and so misses the cache.
cores=${MUTANT_CORES:-$(nproc)}
jobs=$cores
build_jobs=1
top_jobs=$(((cores + 1) / 2))
run_limit=${MUTANT_RUN_LIMIT:-600}
build_limit=${MUTANT_BUILD_LIMIT:-1800}
started=$SECONDS

# Check the tools and inputs, failing on any that is absent
for tool in verilator python3 timeout; do
  if ! command -v "$tool" >/dev/null; then
    echo "required tool missing: $tool"
    echo "0 passed, 1 failed"
    exit 1
  fi
done
for file in "$table" "$here/ci_units.txt" "$here/waived.txt"; do
  if [[ ! -f $file ]]; then
    echo "missing $file"
    echo "0 passed, 1 failed"
    exit 1
  fi
done

# Reuse the objects of unchanged files through ccache. Verilator must not
# group its output files, or a one-line change misses the cache everywhere.
if command -v ccache >/dev/null; then
  export OBJCACHE=ccache
  export CCACHE_DIR=${CCACHE_DIR:-$out/ccache}
  export CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime
  export CCACHE_NOHASHDIR=1
  echo "ccache in $CCACHE_DIR"
else
  echo "ccache not found, so every mutant builds from scratch (about four times slower)"
fi

# Name the model that a suite and test run on
model_of() {
  case $1:$2 in
    lib:ram_macro) echo lib_macro ;;
    *) echo "$1" ;;
  esac
}

# Print the fixed seed of a test, taken from the suite's own run script where it has one
seed_of() {
  local suite=$1 test=$2 tree=$3 seed script list
  case $suite in
    lib) seed=1 ;;
    hard_dec) seed=11 ;;
    soft_dec) seed=31 ;;
    tracker) seed=7 ;;
    stripe) seed=301 ;;
    regs) seed=301 ;;
    member_path) seed=401 ;;
    top | profile | timer | enc_core)
      script=$tree/dv/$suite/run.sh
      [[ $suite == timer ]] && script=$tree/dv/recovery/run.sh
      [[ $suite == enc_core ]] && script=$tree/dv/enc/run_core.sh
      seed=$(grep -oE "\"$test [0-9]+\"" "$script" | grep -oE '[0-9]+' | head -n 1)
      ;;
    enc)
      # Count from 600 in the order of the suite's test list, as its script does
      seed=$(sed -n '/^all_tests=(/,/)/p' "$tree/dv/enc/run.sh" | sed -e 's/all_tests=//' |
        tr -d '()' | tr -s ' \n' '\n' | grep -v '^$' | awk -v t="$test" '$1 == t { print 600 + NR }')
      ;;
    staging)
      seed=$(grep -E '^ent_tests=' -A 2 "$tree/dv/staging/run.sh" | grep -oE "\"$test [0-9]+\"" |
        grep -oE '[0-9]+' | head -n 1)
      ;;
    staging_small)
      seed=$(grep -E '^small_tests=' "$tree/dv/staging/run.sh" | grep -oE "\"$test [0-9]+\"" |
        grep -oE '[0-9]+' | head -n 1)
      ;;
    health)
      # Count the enterprise seed from 3 in steps of 10 in the order of the
      # suite's full test list, as its script does. The client seed is two above it.
      script=$tree/dv/health/run.sh
      list=tests
      grep -q '^all_tests=(' "$script" && list=all_tests
      seed=$(sed -n "/^$list=(/,/)/p" "$script" | sed -e "s/^$list=//" | tr -d '()' |
        tr -s ' \n' '\n' | grep -v '^$' | awk -v t="$test" '$1 == t { print 3 + 10 * NR }')
      ;;
    adapt)
      # Count the enterprise seed from 7 in steps of 10 in the order of the suite's test list
      seed=$(sed -n '/^all_tests=(/,/)/p' "$tree/dv/adapt/run.sh" | sed -e 's/all_tests=//' |
        tr -d '()' | tr -s ' \n' '\n' | grep -v '^$' |
        awk -v t="$test" '$1 == t { print 7 + 10 * NR }')
      ;;
  esac
  echo "${seed:-}"
}

# Build one model in a tree: tree, model, object folder, build jobs
build_model() {
  local tree=$1 model=$2 obj=$3 build_jobs=$4 params name value
  local vflags=(--binary --timing --assert --x-initial unique --x-assign unique
    --build-jobs "$build_jobs" --output-groups 0 -Wno-fatal -Wno-lint -Wno-style
    -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" -Mdir "$obj" -o sim)
  cd "$tree" || return 1
  mkdir -p "$obj"
  case $model in
    hard_dec)
      verilator "${vflags[@]}" -Irtl/lib -GLANES=256 rtl/ks_pkg.sv rtl/lib/*.sv \
        rtl/hard_dec/*.sv dv/ref/ks_ref_code_pkg.sv dv/lib/ks_unit_tb_pkg.sv dv/lib/ks_tb_reset.sv \
        dv/hard_dec/tb_hard_dec.sv \
        --top-module tb_hard_dec
      ;;
    top)
      verilator "${vflags[@]}" --timescale 1ps/1ps -Irtl/lib -Idv/top -f rtl/ks_ldpc_ent.f \
        dv/ref/ks_ref_code_pkg.sv dv/ref/ks_ref_soft_pkg.sv dv/tb/ks_nand_vt_pkg.sv \
        dv/tb/ks_tb_pkg.sv dv/tb/ks_tb_spec_pkg.sv dv/tb/ks_nand_pkg.sv dv/ref/ks_ref_pkg.sv \
        dv/ref/ks_ref_stripe_pkg.sv dv/ref/ks_ref_prog_pkg.sv dv/ref/ks_ref_adapt_pkg.sv \
        dv/tb/ks_tb_apb.sv dv/tb/ks_tb_desc.sv dv/tb/ks_tb_cpl.sv dv/tb/ks_tb_pdesc.sv \
        dv/tb/ks_tb_pcpl.sv dv/tb/ks_tb_axi_mem.sv dv/tb/ks_tb_chan.sv dv/tb/ks_tb_health.sv \
        dv/tb/ks_tb_adapt.sv dv/top/tb_top.sv --top-module tb_top
      ;;
    lib)
      verilator "${vflags[@]}" --timescale 1ns/1ps +incdir+rtl/lib dv/lib/ks_lib_tb_pkg.sv \
        dv/lib/ks_tb_reset.sv rtl/lib/ks_*.sv dv/lib/ks_ram_check.sv \
        dv/lib/ks_{fifo,reg_slice,rr_arb,cshift,popcount,crc32,rst_sync,ram}_test.sv \
        dv/lib/ks_lib_tb.sv --top-module ks_lib_tb
      ;;
    lib_macro)
      verilator "${vflags[@]}" --timescale 1ns/1ps +incdir+rtl/lib -DKS_ASAP7_MACROS \
        dv/lib/ks_lib_tb_pkg.sv dv/lib/ks_tb_reset.sv rtl/lib/ks_*.sv syn/asap7/models/*.sv \
        dv/lib/ks_fifo_test.sv \
        dv/lib/ks_ram_check.sv dv/lib/ks_ram_test.sv dv/lib/ks_ram_tb.sv --top-module ks_ram_tb
      ;;
    soft_dec)
      verilator "${vflags[@]}" -Irtl/lib -GLANES=32 -GMAX_Z=128 -f rtl/soft_dec/ks_soft_dec.f \
        dv/ref/ks_ref_code_pkg.sv dv/ref/ks_ref_soft_pkg.sv dv/lib/ks_unit_tb_pkg.sv dv/lib/ks_tb_reset.sv \
        dv/soft_dec/tb_soft_dec.sv --top-module tb_soft_dec
      ;;
    tracker)
      verilator "${vflags[@]}" -Irtl/lib rtl/ks_pkg.sv rtl/lib/ks_ram_1r1w.sv rtl/lib/ks_fifo.sv \
        rtl/lib/ks_ram_banked.sv rtl/tracker/*.sv dv/lib/ks_unit_tb_pkg.sv dv/lib/ks_tb_reset.sv \
        dv/tracker/tb_tracker.sv --top-module tb_tracker
      ;;
    stripe)
      verilator "${vflags[@]}" -Irtl/lib -GHOST_CTX=64 -GMEMBER_CTX=4 -GNUM_DIES=32 -GMAX_Z=128 \
        rtl/ks_pkg.sv rtl/lib/ks_fifo.sv rtl/lib/ks_ram_sp.sv rtl/lib/ks_ram_1r1w.sv \
        rtl/lib/ks_crc32.sv rtl/stripe/*.sv dv/lib/ks_unit_tb_pkg.sv dv/lib/ks_tb_reset.sv \
        dv/lib/ks_tb_stream_source.sv dv/stripe/tb_stripe.sv --top-module tb_stripe
      ;;
    health)
      # Build the enterprise table in the object folder and the client table below it
      verilator "${vflags[@]}" -GSETS=1024 -f rtl/health/ks_health.f dv/lib/ks_unit_tb_pkg.sv \
        dv/lib/ks_tb_reset.sv dv/ref/ks_ref_health_pkg.sv dv/health/tb_health.sv \
        --top-module tb_health || return 1
      verilator "${vflags[@]}" -Mdir "$obj/cli" -GSETS=256 -f rtl/health/ks_health.f \
        dv/lib/ks_unit_tb_pkg.sv dv/lib/ks_tb_reset.sv dv/ref/ks_ref_health_pkg.sv \
        dv/health/tb_health.sv --top-module tb_health
      ;;
    adapt)
      verilator "${vflags[@]}" -GHOST_CTX=256 -GMAX_Z=256 -f rtl/adapt/ks_adapt.f \
        dv/lib/ks_unit_tb_pkg.sv dv/lib/ks_tb_reset.sv dv/ref/ks_ref_adapt_pkg.sv \
        dv/adapt/tb_adapt.sv --top-module tb_adapt
      ;;
    member_path)
      verilator "${vflags[@]}" -Irtl/lib rtl/ks_pkg.sv rtl/lib/*.sv rtl/intake/ks_intake.sv \
        rtl/postdec/*.sv rtl/stripe/*.sv dv/lib/ks_unit_tb_pkg.sv dv/lib/ks_tb_reset.sv \
        dv/lib/ks_tb_stream_source.sv dv/stripe/tb_member_path.sv --top-module tb_member_path
      ;;
    profile)
      verilator "${vflags[@]}" -Irtl/lib -Idv/profile -GMAX_Z=256 rtl/ks_pkg.sv \
        rtl/enc/ks_enc_pkg.sv rtl/lib/ks_ram_sp.sv rtl/lib/ks_rr_arb.sv \
        rtl/profile/ks_profile_fetch.sv rtl/profile/ks_profile_list.sv \
        rtl/profile/ks_profile_llr.sv rtl/profile/ks_profile_parity.sv \
        rtl/profile/ks_profile_use.sv rtl/profile/ks_profile.sv dv/lib/ks_unit_tb_pkg.sv \
        dv/lib/ks_tb_reset.sv dv/profile/tb_profile.sv --top-module tb_profile
      ;;
    staging | staging_small)
      params=(-GNUM_SLOTS=272 -GNUM_CTX=264)
      [[ $model == staging_small ]] && params=(-GNUM_SLOTS=12 -GNUM_CTX=16)
      verilator "${vflags[@]}" -Irtl/lib "${params[@]}" rtl/ks_pkg.sv rtl/lib/*.sv \
        rtl/staging/*.sv dv/lib/ks_unit_tb_pkg.sv dv/lib/ks_tb_reset.sv \
        dv/staging/tb_staging.sv --top-module tb_staging
      ;;
    regs)
      # Take the parameters of the enterprise build and the expected values from the header
      params=()
      for name in MAX_Z NUM_HARD_DEC SOFT_LANES HOST_CTX MEMBER_CTX NUM_SLOTS NUM_DIES; do
        local_name=$(sed -nE "s/^\s*\.$name\s*\((\w+)\).*/\1/p" rtl/ks_ldpc_ent.sv | head -n 1)
        value=$(sed -nE "s/^\s*localparam int unsigned $local_name = ([0-9]+);.*/\1/p" \
          rtl/ks_ldpc_ent.sv | head -n 1)
        if [[ -z $value ]]; then
          echo "cannot find $name in rtl/ks_ldpc_ent.sv"
          return 1
        fi
        params+=("-G$name=$value")
      done
      python3 dv/regs/check_header.py sw/ks_ldpc_regs.h rtl/ks_pkg.sv ent \
        "$obj/regs_expected.svh" || return 1
      verilator "${vflags[@]}" -Irtl/lib -I"$obj" "${params[@]}" rtl/ks_pkg.sv \
        rtl/enc/ks_enc_pkg.sv rtl/lib/ks_ram_sp.sv rtl/lib/ks_rr_arb.sv \
        rtl/regs/ks_regs_stat.sv rtl/regs/ks_regs_log.sv rtl/regs/ks_regs.sv \
        rtl/profile/ks_profile.sv rtl/profile/ks_profile_fetch.sv \
        rtl/profile/ks_profile_list.sv rtl/profile/ks_profile_llr.sv \
        rtl/profile/ks_profile_parity.sv rtl/profile/ks_profile_use.sv dv/lib/ks_unit_tb_pkg.sv \
        dv/tb/ks_tb_spec_pkg.sv \
        dv/lib/ks_tb_reset.sv dv/regs/tb_regs_header.sv --top-module tb_regs_header
      ;;
    enc)
      mapfile -t enc_rtl < <(grep -E '^rtl/enc/' rtl/ks_ldpc_ent.f)
      verilator "${vflags[@]}" -Irtl/lib -GMAX_Z=256 -GNUM_DIES=128 rtl/ks_pkg.sv rtl/lib/*.sv \
        "${enc_rtl[@]}" dv/ref/ks_ref_code_pkg.sv dv/lib/ks_unit_tb_pkg.sv dv/lib/ks_tb_reset.sv \
        dv/enc/tb_enc.sv --top-module tb_enc
      ;;
    enc_core)
      verilator "${vflags[@]}" -Irtl/lib -GMAX_Z=256 rtl/ks_pkg.sv rtl/lib/ks_ram_1r1w.sv \
        rtl/lib/ks_fifo.sv rtl/lib/ks_cshift.sv rtl/enc/ks_enc_core_pkg.sv rtl/enc/ks_enc_map.sv \
        rtl/enc/ks_enc_gear.sv rtl/enc/ks_enc_acc.sv rtl/enc/ks_enc_solve.sv \
        rtl/enc/ks_enc_pack.sv rtl/enc/ks_enc_core.sv dv/ref/ks_ref_code_pkg.sv \
        dv/lib/ks_unit_tb_pkg.sv dv/lib/ks_tb_reset.sv dv/lib/ks_tb_stream_source.sv \
        dv/enc/tb_enc_core.sv --top-module tb_enc_core
      ;;
    timer)
      verilator "${vflags[@]}" -Irtl/lib -GNUM_CTX=6 rtl/ks_pkg.sv rtl/lib/ks_ram_1r1w.sv \
        rtl/recovery/ks_recovery_timer.sv dv/lib/ks_unit_tb_pkg.sv dv/lib/ks_tb_reset.sv \
        dv/recovery/tb_recovery_timer.sv --top-module tb_recovery_timer
      ;;
    *)
      echo "unknown model $model"
      return 1
      ;;
  esac
}

# Run one test and print pass, fail, timeout or error: tree, suite, test, object folder, log
run_test() {
  local tree=$1 suite=$2 test=$3 obj=$4 log=$5 rc seed cycles
  local args=()
  cd "$tree" || return 1
  seed=$(seed_of "$suite" "$test" "$tree")
  if [[ -z $seed ]]; then
    echo "no seed for $suite:$test" >"$log"
    echo error
    return
  fi
  if [[ $suite == health ]]; then
    run_health "$tree" "$test" "$obj" "$log" "$seed"
    return
  fi
  case $suite in
    lib) ;;
    hard_dec) args=(+verilator+seed+7 +test="$test" +cycles=400000) ;;
    soft_dec) args=(+test="$test" +cycles=2000000) ;;
    tracker | stripe) args=(+test="$test" +cycles=200000) ;;
    top)
      # Stop a hung mutant at three times its test's baseline length
      cycles=$(grep -oE "^summary: [0-9]+ cycles" "$out/baseline/top_$test.log" 2>/dev/null |
        grep -oE "[0-9]+")
      args=(+test="$test")
      [[ $tree != "$out/baseline/tree" && -n $cycles ]] && args+=(+watchdog=$((3 * cycles + 200000)))
      ;;
    regs) ;;
    *) args=(+test="$test") ;;
  esac
  [[ $suite != hard_dec ]] && args=(+verilator+seed+"$seed" "${args[@]}")
  timeout "$run_limit" "$obj/sim" +verilator+rand+reset+2 +seed="$seed" +cases=dv/tests/cases \
    "${args[@]}" >"$log" 2>&1
  rc=$?
  if ((rc == 124)); then
    echo timeout
  elif ((rc == 0)) && grep -qE "^($test: )?[0-9]+ passed, 0 failed|^TEST PASSED" "$log" &&
    ! grep -qE "^ERROR|%Error|%Fatal|[Aa]ssertion .*failed|^FAIL" "$log"; then
    echo pass
  else
    echo fail
  fi
}

# Run one health test at the enterprise size, then the client size, in one
# log, and print pass only when both pass: tree, test, object folder, log, seed
run_health() {
  local tree=$1 test=$2 obj=$3 log=$4 seed=$5 size sim rc runs=0 cycles args
  local baseline_log=$out/baseline/health_$test.log
  : >"$log"
  for size in ent cli; do
    runs=$((runs + 1))
    sim=$obj/sim
    if [[ $size == cli ]]; then
      sim=$obj/cli/sim
      seed=$((seed + 2))
    fi
    echo "== ${test}_$size (seed $seed)" >>"$log"

    # Stop a hung mutant at three times the cycle of the last line that its
    # test printed unmutated, plus 20,000 cycles. The testbench simulates
    # about 1,000 cycles a second, so its own limit of 3,000,000 cycles would
    # end at the wall clock, which is no kill.
    args=()
    if [[ $tree != "$out/baseline/tree" ]]; then
      cycles=$(awk -v head="== ${test}_$size " 'index($0, head) == 1 { on = 1; next }
        /^== / { on = 0 }
        on && match($0, /^\[[0-9]+\]/) { last = substr($0, 2, RLENGTH - 2) }
        END { print last }' "$baseline_log" 2>/dev/null)
      [[ -n $cycles ]] && args=(+cycles=$((3 * cycles + 20000)))
    fi
    timeout "$run_limit" "$sim" +verilator+rand+reset+2 +verilator+seed+"$seed" +test="$test" \
      +seed="$seed" "${args[@]}" >>"$log" 2>&1
    rc=$?
    if ((rc == 124)); then
      echo timeout
      return
    fi
    if ((rc != 0)) || (($(grep -cE "^$test: [0-9]+ passed, 0 failed$" "$log") != runs)) ||
      grep -qE "^ERROR|%Error|%Fatal|[Aa]ssertion .*failed" "$log"; then
      echo fail
      return
    fi
  done
  echo pass
}

# Name what stopped a failing run: a check, the cycle watchdog, or nothing recognised
kill_cause() {
  local log=$1 line
  line=$(grep -m 1 -E "watchdog:|FAIL watchdog" "$log")
  if [[ -n $line ]]; then
    echo "watchdog|$line"
    return
  fi
  line=$(grep -m 1 -E "FAIL|^ERROR|%Error|%Fatal|[Aa]ssertion .*failed|[1-9][0-9]* failed" "$log")
  if [[ -n $line ]]; then
    echo "check|$line"
  else
    echo "none|$(tail -n 1 "$log")"
  fi
}

# Copy the product tree, leaving the product untouched
copy_tree() {
  local source=$1 dest=$2
  rm -rf "$dest"
  mkdir -p "$dest/syn"
  cp -r "$source/rtl" "$source/dv" "$source/sw" "$dest/"
  cp -r "$source/syn/asap7" "$dest/syn/"
}

# Mutate a copy of the baseline: its own rtl, the rest linked
mutant_tree() {
  local base=$1 dest=$2
  rm -rf "$dest"
  mkdir -p "$dest/syn"
  cp -r "$base/rtl" "$dest/"
  ln -s "$base/dv" "$dest/dv"
  ln -s "$base/sw" "$dest/sw"
  ln -s "$base/syn/asap7" "$dest/syn/asap7"
}

# Apply one row at its line, failing when the old text is not exactly there
apply_row() {
  local file=$1 line=$2 old=$3 new=$4
  OLD=$old NEW=$new LINE=$line python3 - "$file" <<'EOF'
import os, sys
path = sys.argv[1]
old, new, line = os.environ["OLD"], os.environ["NEW"], int(os.environ["LINE"])
if not os.path.isfile(path):
    sys.exit(2)
lines = open(path).read().split("\n")
if not (0 < line <= len(lines) and lines[line - 1].strip() == old):
    sys.exit(1)
text = lines[line - 1]
lines[line - 1] = text[:len(text) - len(text.lstrip())] + new
open(path, "w").write("\n".join(lines))
EOF
}

# Build one baseline model and run every test of the table on it: build jobs,
# top build jobs, model
baseline_model() {
  local jobs=$1 model=$3 start=$SECONDS pair suite test result
  [[ $model == top ]] && jobs=$2
  rm -rf "${base:?}/$model"
  if timeout "$build_limit" bash -c 'build_model "$@"' _ "$base/tree" "$model" "$base/$model" \
    "$jobs" >"$base/$model.log" 2>&1; then
    echo "baseline $model built in $((SECONDS - start)) s"
  else
    echo "baseline build of $model failed, log $base/$model.log"
  fi
  for pair in $pair_list; do
    suite=${pair%%:*}
    test=${pair#*:}
    [[ $(model_of "$suite" "$test") == "$model" ]] || continue
    result="not built"
    [[ -x $base/$model/sim ]] &&
      result=$(run_test "$base/tree" "$suite" "$test" "$base/$model" "$base/${suite}_$test.log")
    echo "$result" >"$base/${suite}_$test.result"
    echo "baseline $pair $result"
  done
}

# Apply, build and run one mutant, leaving its verdict in a file
mutant() {
  local id=$1 unit=$2 file=$3 line=$4 old=$5 new=$6 suite=$7 test=$8
  local dir=$out/$id
  local tree=$dir/tree obj=$dir/obj status detail="" result cause build_time=0 run_time=0 start rc
  local jobs=$build_jobs
  [[ $suite == top ]] && jobs=$top_jobs
  rm -rf "$dir"
  mkdir -p "$dir"
  start=$SECONDS

  # Mutate a copy of the baseline snapshot, so that edits made to the working
  # tree during the run cannot reach the mutants
  mutant_tree "$out/baseline/tree" "$tree"
  apply_row "$tree/$file" "$line" "$old" "$new"
  rc=$?
  if ((rc == 2)); then
    status="file gone"
  elif ((rc != 0)); then
    status="line moved"
    detail="old text not at $file:$line, see draw.py --repoint"
  elif timeout "$build_limit" bash -c 'build_model "$@"' _ "$tree" "$(model_of "$suite" "$test")" \
    "$obj" "$jobs" >"$dir/build.log" 2>&1; then
    build_time=$((SECONDS - start))
    start=$SECONDS
    result=$(run_test "$tree" "$suite" "$test" "$obj" "$dir/run.log")
    run_time=$((SECONDS - start))
    case $result in
      fail)
        cause=$(kill_cause "$dir/run.log")
        case ${cause%%|*} in
          check) status=killed ;;
          watchdog) status="killed by watchdog" ;;
          *) status="failed without a check" ;;
        esac
        detail=${cause#*|}
        ;;
      pass) status=survived ;;
      timeout) status="timed out" detail="wall clock limit of $run_limit s, no kill" ;;
      *) status="not run" detail=$(head -n 1 "$dir/run.log") ;;
    esac
  else
    build_time=$((SECONDS - start))
    status="not built"
    detail="log $dir/build.log"
  fi
  rm -rf "$tree" "$obj"
  echo "$status|$build_time|$run_time|${detail//|/ }" >"$dir/verdict"
  printf '%-4s %-9s %-24s %-22s build %3d s, run %3d s  %s\n' "$id" "$unit" "$status" \
    "$suite:$test" "$build_time" "$run_time" "${detail:0:110}"
}
export -f model_of seed_of build_model run_test run_health kill_cause copy_tree mutant_tree apply_row \
  baseline_model mutant
export root out run_limit build_limit build_jobs top_jobs

# Read the admitted units, the waivers and the table
mapfile -t admitted < <(sed -e 's/#.*//' -e 's/[[:space:]]//g' "$here/ci_units.txt" | grep -v '^$')
mapfile -t waived < <(sed -e 's/#.*//' "$here/waived.txt" | awk 'NF { print $1 }')
rows=()
not_run=0
while IFS=$'\t' read -r id unit file line _ old new _ test _; do
  [[ $id == id || $id == \#* || -z $id ]] && continue

  # Named rows run whether or not their unit is admitted
  if [[ $chosen != "  " && $chosen != *" $id "* ]]; then
    continue
  elif [[ $chosen != "  " || " ${admitted[*]} " == *" $unit "* ]]; then
    rows+=("$id"$'\t'"$unit"$'\t'"$file"$'\t'"$line"$'\t'"$old"$'\t'"$new"$'\t'"${test%%:*}"$'\t'"${test#*:}")
  else
    echo "$id $unit not run (unit not admitted to CI)"
    not_run=$((not_run + 1))
  fi
done <"$table"

# Count a named row that the table lacks as failed
missing=0
for id in $chosen; do
  if ! printf '%s\n' "${rows[@]}" | grep -q "^$id"$'\t'; then
    echo "$id is not in the table"
    missing=$((missing + 1))
  fi
done
echo "== ${#rows[@]} rows, $not_run not admitted, $jobs at a time with $build_jobs build jobs each"
if ((${#rows[@]} == 0)); then
  echo "no rows to run"
  echo "0 passed, $((missing + 1)) failed"
  exit 1
fi

# Check every test on the unmutated tree first, so that a kill means something
start=$SECONDS
base=$out/baseline
copy_tree "$root" "$base/tree"
rm -f "$base"/*.result
mapfile -t pairs < <(printf '%s\n' "${rows[@]}" | cut -f7,8 | sort -u | tr '\t' ':')
mapfile -t models < <(for pair in "${pairs[@]}"; do model_of "${pair%%:*}" "${pair#*:}"; done |
  sort -u)

# Build each baseline model and run its tests on it, side by side, the top first
echo "== baseline builds of ${models[*]}"
export base pair_list="${pairs[*]}"
printf '%s\n' "${models[@]}" | awk '{ print ($1 == "top" ? 0 : 1), $1 }' | sort -k1,1n |
  cut -d' ' -f2 | xargs -P "$jobs" -n 1 bash -c 'baseline_model "$@"' _ "$build_jobs" "$top_jobs"
bad_pairs=" "
for pair in "${pairs[@]}"; do
  result=$(cat "$base/${pair/:/_}.result" 2>/dev/null)
  [[ $result == pass ]] || bad_pairs+="$pair "
done
echo "== baselines in $((SECONDS - start)) s"

# Run the mutants whose test passes unmutated, the top-level rows first
start=$SECONDS
echo "== mutants"
for row in "${rows[@]}"; do
  IFS=$'\t' read -r _ _ _ _ _ _ suite test <<<"$row"
  [[ $bad_pairs != *" $suite:$test "* ]] && printf '%s\t%s\n' "$([[ $suite == top ]]; echo $?)" "$row"
done | sort -s -k1,1n | cut -f2- | xargs -P "$jobs" -d '\n' -n 1 bash -c \
  'IFS=$'"'"'\t'"'"' read -r a b c d e f g h <<< "$0"; mutant "$a" "$b" "$c" "$d" "$e" "$f" "$g" "$h"'
elapsed=$((SECONDS - start))

# Tally in table order: a killed row passes, a waived one is named
echo "== results"
passed=0
failed=$missing
killed=0
waived_count=0
for row in "${rows[@]}"; do
  IFS=$'\t' read -r id unit file line _ _ suite test <<<"$row"
  detail=""
  if [[ $bad_pairs == *" $suite:$test "* ]]; then
    status="test fails unmutated"
  elif ! IFS='|' read -r status _ _ detail <"$out/$id/verdict" 2>/dev/null; then
    status="no verdict"
  fi
  case $status in
    killed | "killed by watchdog")
      verdict=pass
      killed=$((killed + 1))
      ;;
    *)
      if [[ " ${waived[*]} " == *" $id "* ]]; then
        verdict=waived
        waived_count=$((waived_count + 1))
        detail=$(grep -E "^$id[[:space:]]" "$here/waived.txt" | cut -f2-)
      else
        verdict=FAIL
        failed=$((failed + 1))
      fi
      ;;
  esac
  [[ $verdict == pass ]] && passed=$((passed + 1))
  printf '%-6s %-4s %-9s %-22s %-20s %s\n' "$verdict" "$id" "$unit" "$status" "$suite:$test" \
    "${detail:0:120}"
done
echo "$killed killed, $waived_count waived (not counted as passed)"
echo "mutants in $elapsed s, whole run in $((SECONDS - started)) s on $cores cores"
echo "$passed passed, $failed failed"
((failed == 0))
