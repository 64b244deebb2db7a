# Build and run steps of the unit suites, sourced by their run scripts after
# dv/lib/record.sh. A script sets all_tests, known_list and sizes first.

# Take the build folder and the tests from the script's arguments, all of
# all_tests when none are named, and empty the coverage folder: default build
# folder, then the arguments
suite_setup() {
  local default_build=$1
  shift
  build=${1:-$default_build}
  shift $(($# > 0 ? 1 : 0))
  jobs=${JOBS:-2}
  mkdir -p "$build"
  build=$(cd "$build" && pwd)
  tests=("${all_tests[@]}")
  if [[ $# -gt 0 ]]; then
    tests=("$@")
  fi
  flags=(--binary --timing --assert --x-initial unique --x-assign unique -Wno-fatal
    --coverage-line --coverage-user dv/coverage/rtl_only.vlt
    -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0")
  passed=0
  failed=0
  known=0
  rm -rf "$build/cov"
  mkdir -p "$build/cov"
}

# Build one size of the testbench, or fail every test and stop: size name,
# testbench name, then the parameters, sources and top module
suite_build() {
  local name=$1 top=$2
  shift 2
  if ! verilator "${flags[@]}" --build-jobs "$jobs" --Mdir "$build/obj_$name" -o "$top" "$@" \
    > "$build/build_$name.log" 2>&1; then
    echo "FAIL build $name, log $build/build_$name.log"
    grep -m 10 -E "%Error" "$build/build_$name.log" | sed 's/^/  /'
    echo "0 passed, $((${#tests[@]} * ${#sizes[@]})) failed"
    exit 1
  fi
}

# Give a test the seed of its place in all_tests: test, seed base
suite_seed() {
  local index
  for index in "${!all_tests[@]}"; do
    if [[ ${all_tests[$index]} == "$1" ]]; then
      echo $(($2 + 10 * (index + 1)))
      return 0
    fi
  done
  return 1
}

# Run every chosen test on its own seed at one size: size name, seed base,
# time limit in seconds, testbench name
suite_run() {
  local name=$1 base=$2 limit=$3 top=$4
  local test log seed
  for test in "${tests[@]}"; do
    log=$build/${test}_$name.log
    if ! seed=$(suite_seed "$test" "$base"); then
      echo "FAIL ${test}_$name (not a test of this suite)"
      failed=$((failed + 1))
      continue
    fi
    echo "== ${test}_$name (seed $seed)"
    timeout "$limit" "$build/obj_$name/$top" +verilator+rand+reset+2 +verilator+seed+$seed \
      +test="$test" +seed=$seed +verilator+coverage+file+"$build/cov/${test}_$name.dat" \
      > "$log" 2>&1
    record "${test}_$name" $? "$log" "$test"
  done
}

# Print the totals and fail on any failed test
suite_finish() {
  echo "$known known failing"
  echo "$passed passed, $failed failed"
  [[ $failed -eq 0 ]]
}
