#!/usr/bin/env bash
# Build the top-level testbench for one build and run its tests
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
usage="usage: [TIMING_CHECK=1] [REUSE_BUILD=1] [JOB_POOL=FIFO] dv/top/run.sh BUILD_DIR ent|cli [TEST...]"
build_dir=${1:?$usage}
build=${2:?$usage}
shift 2
parallel=${PARALLEL:-2}
job_pool=${JOB_POOL:-}
timing_check=${TIMING_CHECK:-0}
mkdir -p "$build_dir"
build_dir=$(cd "$build_dir" && pwd)
filelist=${FILELIST:-$root/rtl/ks_ldpc_$build.f}
known_list=$root/dv/top/known_failing.txt

# Test names with their fixed seeds. A third field names the test when an entry runs it on
# another seed.
tests=(
  "regs 101"
  "prof_load 102"
  "clean 103"
  "correctable 104"
  "uncorrectable 105"
  "mixed_z 106"
  "z48 107"
  "desc_error 108"
  "erased 109"
  "erased_run 110"
  "flash_error 111"
  "wrong_length 112"
  "stale_beats 113"
  "write_error 114"
  "miscorrect 115"
  "reload 116"
  "slot_pressure 117"
  "max_inflight 118"
  "timeout 119"
  "reset_mid 120"
  "random_mix 121"
  "release_race 122"
  "cpl_backpressure 123"
  "timeout_window 124"
  "log_saturate 125"
  "write_map 126"
  "rec_regs 140"
  "recovery_bound 141"
  "recovery_bound_2 241 recovery_bound"
  "recovery_bound_3 341 recovery_bound"
  "rec_steps 142"
  "valley_edges 143"
  "valley_start 150"
  "valley_wide 151"
  "fairness 144"
  "rec_flash_errors 145"
  "soft_settings 146"
  "soft_interleave 147"
  "rec_stats 148"
  "stripe_one 160"
  "stripe_wide 161"
  "stripe_two_fail 162"
  "stripe_own_die 163"
  "stripe_member_rec 164"
  "stripe_queue 165"
  "stripe_reload 166"
  "stripe_reset 167"
  "stripe_mix 168"
  "stripe_member_crc 169"
  "stripe_fairness 170"
  "stripe_stop_slot 171"
  "stripe_late_place 172"
  "stripe_verdicts 175"
  "stripe_stop_decode 176"
  "stripe_stop_seq 177"
  "stripe_stop_seq_2 277 stripe_stop_seq"
  "program_readback 180"
  "program_interleave 181"
  "program_read_error 182"
  "program_desc_error 183"
  "program_profile_open 184"
  "program_reset 185"
  "program_boundary 187"
  "program_enable 188"
  "program_cpl_held 189"
  "program_no_acquire 190"
  "program_boundary_error 191"
  "program_open_race 192"
  "health_regs 201"
  "health_hot_set 202"
  "health_held 203"
  "health_erase_tracker 204"
  "health_erase_disabled 205"
  "health_split 206"
  "health_same_block 207"
  "health_stripe 208"
  "health_refresh_bp 209"
  "health_reset 210"
  "health_clear 211"
  "health_meet 212"
  "health_disturb 213"
  "adapt_basic 220"
  "adapt_clip 222"
  "adapt_drop 224"
  "adapt_groups 225"
  "adapt_mask 226"
  "adapt_race 227"
  "adapt_reset 228"
  "adapt_converge 240"
  "adapt_stripe 241"
  "adapt_random 221"
  "adapt_reset_traffic 223"
  "adapt_window_edges 229"
)

case $build in
  ent)
    define=""
    # Compile the enterprise model at -O2 rather than the default -Os. Its read-rate tests
    # then take about a quarter less CPU time, which outweighs the longer compile.
    compile_opt="OPT_FAST=-O2 OPT_GLOBAL=-O2"
    tests+=("throughput 131" "throughput_2 132 throughput" "throughput_3 231 throughput"
      "throughput_4 331 throughput" "throughput_5 431 throughput"
      "throughput_health 132" "throughput_health_2 131 throughput_health"
      "throughput_health_3 232 throughput_health" "throughput_health_4 332 throughput_health"
      "throughput_health_5 432 throughput_health" "throughput_adapt 133" "soft_rate 149"
      "program_throughput 186")
    ;;
  cli)
    define="+define+KS_CLIENT"
    compile_opt=""
    tests+=("adapt_client 242")
    ;;
  *)
    echo "unknown build '$build'"
    echo "0 passed, 1 failed"
    exit 1
    ;;
esac

# Keep only the tests named on the command line
if (($# > 0)); then
  chosen=()
  unknown=0
  for name in "$@"; do
    found=0
    for entry in "${tests[@]}"; do
      if [[ ${entry%% *} == "$name" ]]; then
        chosen+=("$entry")
        found=1
      fi
    done
    if ((found == 0)); then
      echo "no test named $name on the $build build"
      unknown=$((unknown + 1))
    fi
  done
  if ((unknown > 0)); then
    echo "0 passed, $# failed"
    exit 1
  fi
  tests=("${chosen[@]}")
fi

if [[ ! -f $filelist ]]; then
  echo "missing file list $filelist"
  echo "0 passed, ${#tests[@]} failed"
  exit 1
fi

# Build once, or take the last build when REUSE_BUILD=1
if [[ ${REUSE_BUILD:-0} == 1 && -x $build_dir/obj/tb_top ]]; then
  echo "== reusing $build_dir/obj/tb_top"
else
  echo "== building tb_top for the $build build"
  start=$SECONDS
  (
    cd "$root" &&
      verilator --binary --timing --assert --x-initial unique --x-assign unique -j "${BUILD_JOBS:-2}" --timescale 1ps/1ps \
        ${compile_opt:+-MAKEFLAGS "$compile_opt"} \
        -Wno-fatal -Wno-lint -Wno-style $define -Irtl/lib -Idv/top \
        --coverage-line --coverage-user dv/coverage/rtl_only.vlt \
        -f "$filelist" \
        dv/ref/ks_ref_code_pkg.sv dv/ref/ks_ref_soft_pkg.sv dv/tb/ks_nand_vt_pkg.sv dv/tb/ks_tb_pkg.sv dv/tb/ks_tb_spec_pkg.sv dv/tb/ks_nand_pkg.sv dv/ref/ks_ref_pkg.sv dv/ref/ks_ref_stripe_pkg.sv dv/ref/ks_ref_prog_pkg.sv dv/ref/ks_ref_adapt_pkg.sv \
        dv/tb/ks_tb_apb.sv dv/tb/ks_tb_desc.sv dv/tb/ks_tb_cpl.sv dv/tb/ks_tb_pdesc.sv dv/tb/ks_tb_pcpl.sv dv/tb/ks_tb_axi_mem.sv \
        dv/tb/ks_tb_chan.sv dv/tb/ks_tb_health.sv dv/tb/ks_tb_adapt.sv dv/top/tb_top.sv \
        --top-module tb_top -Mdir "$build_dir/obj" -o tb_top
  ) >"$build_dir/build.log" 2>&1
  if [[ $? -ne 0 || ! -x $build_dir/obj/tb_top ]]; then
    tail -n 30 "$build_dir/build.log"
    echo "build failed, see $build_dir/build.log"
    echo "0 passed, ${#tests[@]} failed"
    exit 1
  fi
  echo "== built in $((SECONDS - start)) s"
fi

# Run the simulation of one entry, writing a digest of every read it makes and its CPU
# seconds (user and system) next to the log
simulate() {
  local seed=$1 test=$2 salt=$3 log=$4
  # Limit each test to 900 s of CPU time, so that a loaded machine cannot fail
  # it, and to an hour of wall clock in case it hangs without running
  (
    ulimit -t 900
    timeout 3600 "$build_dir/obj/tb_top" +test="$test" +seed="$seed" \
      +verilator+seed+"$seed" +verilator+rand+reset+2 +cases="$root/dv/tests/cases" \
      +timing_salt="$salt" +read_digest="${log%.log}.digest" \
      +verilator+coverage+file+"$build_dir/cov/$(basename "${log%.log}").dat"
    status=$?
    # Take the times here, because a pipe would run them in a child of its own
    times >"${log%.log}.cpu"
    awk 'NR == 2 { printf "%.1f\n", cpu_seconds($1) + cpu_seconds($2) }
      function cpu_seconds(t) { split(t, part, "m"); return part[1] * 60 + part[2] }' \
      "${log%.log}.cpu" >"${log%.log}.cpu.new" && mv "${log%.log}.cpu.new" "${log%.log}.cpu"
    exit $status
  ) >"$log" 2>&1
  local rc=$?
  [[ $rc -eq 0 ]] && grep -q "^TEST PASSED" "$log" &&
    ! grep -qE "^ERROR|%Error|Assertion failed" "$log"
}

# Compare the read digests of two runs that differ only in their timing draws. Reads are
# matched by stripe or job tag, die, wordline page and read number; a pair that asked for the
# same offsets, strobes and spacing must carry the same data.
compare_digests() {
  awk '
    { key = $1 " " $2 " " $3 " " $4 " " $5 " " $6 " " $7; n = ++seen[FILENAME, key]; key = key " " n }
    FNR == NR { want[key] = $8 " " $9 " " $10; data[key] = $11; first++; next }
    {
      second++
      if (!(key in want)) { only++; next }
      if (want[key] != $8 " " $9 " " $10) { asked++; next }
      same++
      if (data[key] != $11) { wrong++; if (wrong <= 5) print "    data differs: " key }
    }
    END {
      printf "    %d and %d reads, %d compared, %d with other requests, %d in one run only, %d with other data\n", first, second, same, asked, only + first - same - asked, wrong
      exit (wrong > 0 || same == 0)
    }' "$1" "$2"
}

# Run one entry and leave its verdict in a file. With a job pool, the entry waits for a
# token from it and gives the token back when done.
run_one() {
  local name=$1 seed=$2 test=${3:-$1}
  local log=$build_dir/$name.log
  local t0
  local verdict=FAIL
  local note=""
  local token="" pool_fd cpu
  if [[ -n $job_pool ]]; then
    exec {pool_fd}<>"$job_pool"
    read -r -n 1 -u "$pool_fd" token
  fi
  t0=$SECONDS
  if simulate "$seed" "$test" 0 "$log"; then
    verdict=PASS
  fi
  cpu=$(cat "$build_dir/$name.cpu" 2>/dev/null)

  # Run again with other timing, require the same data on every read both runs made and the
  # test to pass both times
  if [[ $timing_check == 1 ]]; then
    local salted=$build_dir/$name.salted.log
    local cycles cycles_salted salted_verdict=PASS
    simulate "$seed" "$test" 7919 "$salted" || salted_verdict=FAIL
    cycles=$(grep -m1 -oE "^summary: [0-9]+ cycles" "$log" | grep -oE "[0-9]+")
    cycles_salted=$(grep -m1 -oE "^summary: [0-9]+ cycles" "$salted" | grep -oE "[0-9]+")
    echo "  $name: $cycles cycles, $cycles_salted with salted timing, salted run $salted_verdict" \
      >"$build_dir/$name.timing"
    if ! compare_digests "$build_dir/$name.digest" "$build_dir/$name.salted.digest" \
      >>"$build_dir/$name.timing"; then
      verdict=FAIL
      note="read data moved with the timing"
    elif [[ -z $cycles || $cycles == "$cycles_salted" ]]; then
      verdict=FAIL
      note="salted run did not change the timing"
    elif [[ $salted_verdict == FAIL ]]; then
      verdict=FAIL
      note="failed with salted timing, see $salted"
    fi
  fi
  if [[ -n $job_pool ]]; then
    printf '%s' "$token" >&"$pool_fd"
    exec {pool_fd}>&-
  fi
  echo "$verdict $((SECONDS - t0)) ${cpu:-?}" >"$build_dir/$name.verdict"
  [[ -z $note ]] && note=$(grep -m1 -E "^ERROR|%Error|Assertion failed|watchdog" "$log" || true)
  echo "  $name: $verdict in $((SECONDS - t0)) s, ${cpu:-?} s CPU${note:+  ($note)}"
  [[ -f $build_dir/$name.timing ]] && cat "$build_dir/$name.timing"
}
export -f simulate compare_digests run_one
export build_dir root timing_check job_pool

# Start the longest tests first, so that the run does not end on one of them. The order is
# that of their CPU time on the enterprise build.
longest=(throughput_adapt throughput throughput_4 throughput_health_2 throughput_health_3
  throughput_5 throughput_3 throughput_health_5 throughput_health throughput_health_4 throughput_2
  log_saturate soft_rate cpl_backpressure adapt_converge random_mix correctable uncorrectable
  erased soft_interleave stripe_one stripe_verdicts adapt_race program_reset erased_run write_map
  reset_mid slot_pressure stripe_stop_decode release_race fairness)
ordered=()
for name in "${longest[@]}"; do
  for entry in "${tests[@]}"; do
    [[ ${entry%% *} == "$name" ]] && ordered+=("$entry")
  done
done
for entry in "${tests[@]}"; do
  [[ " ${longest[*]} " == *" ${entry%% *} "* ]] || ordered+=("$entry")
done

if [[ -n $job_pool ]]; then
  echo "== running ${#tests[@]} tests, up to $parallel at a time as the job pool allows"
else
  echo "== running ${#tests[@]} tests, $parallel at a time"
fi
rm -rf "$build_dir"/*.verdict "$build_dir/cov"
mkdir -p "$build_dir/cov"
rm -f "$build_dir"/*.timing "$build_dir"/*.cpu
printf '%s\n' "${ordered[@]}" | xargs -P "$parallel" -L 1 bash -c 'run_one "$0" "$1" "$2"'

# Tally, keeping known failures apart
passed=0
failed=0
known=0
for entry in "${tests[@]}"; do
  name=${entry%% *}
  verdict=$(cut -d' ' -f1 "$build_dir/$name.verdict" 2>/dev/null || echo FAIL)
  listed=0
  if [[ -f $known_list ]] && grep -qE "^($name|$build:$name)([[:space:]]|$)" "$known_list"; then
    listed=1
  fi
  if [[ $verdict == PASS ]]; then
    passed=$((passed + 1))
    [[ $listed -eq 1 ]] && echo "note: $name passes but is listed as known failing"
  elif [[ $listed -eq 1 ]]; then
    known=$((known + 1))
    echo "known failing: $name"
  else
    failed=$((failed + 1))
    echo "failed: $name (log $build_dir/$name.log)"
  fi
done

echo "$known known failing"
echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
