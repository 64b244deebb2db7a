#!/usr/bin/env bash
# Formal proofs
#
# Usage: dv/formal/run.sh BUILD_DIR [PROOF...]
set -uo pipefail
cd "$(dirname "$0")/../.."
build=${1:-build/formal}
shift || true
jobs=${FORMAL_JOBS:-4}
export TMPDIR=/tmp
mkdir -p "$build"
build=$(cd "$build" && pwd)

# Pick the proofs. Start the longest first, so that the run does not end on
# a long proof started last. Proofs missing from this list run after it.
longest=(health_table_cover health_table enc_buf adapt_queue adapt_credit soft_dec_read enc_order3 enc_order pool adapt_frame)
if [ $# -gt 0 ]; then
  proofs=("$@")
else
  proofs=("${longest[@]}")
  for file in dv/formal/*.sby; do
    proof=$(basename "$file" .sby)
    if [[ " ${longest[*]} " != *" $proof "* ]]; then
      proofs+=("$proof")
    fi
  done
fi

# Check the tools that the engines of these proofs need
missing=0
need=(sby yosys yosys-smtbmc)
for proof in "${proofs[@]}"; do
  file=dv/formal/$proof.sby
  if [ ! -f "$file" ]; then
    echo "FAIL $proof: no file $file"
    missing=1
    continue
  fi
  if ! grep -qE '^timeout [0-9]+' "$file"; then
    echo "FAIL $proof: no time limit in $file"
    missing=1
  fi
  engines=$(sed -n '/^\[engines\]/,/^\[/p' "$file")
  grep -q 'abc' <<<"$engines" && need+=(yosys-abc)
  grep -q 'yices' <<<"$engines" && need+=(yices-smt2)
  grep -q 'bitwuzla' <<<"$engines" && need+=(bitwuzla)
  grep -q 'boolector' <<<"$engines" && need+=(boolector)
done
for tool in $(printf '%s\n' "${need[@]}" | sort -u); do
  if ! command -v "$tool" > /dev/null; then
    echo "FAIL required tool missing: $tool"
    missing=1
  fi
done
if [ "$missing" -ne 0 ]; then
  echo "0 passed, ${#proofs[@]} failed"
  exit 1
fi

# Run one proof under its own time limit plus a margin for the tool to stop
run_proof() {
  local proof=$1 build=$2
  local file=dv/formal/$proof.sby
  local limit start status rc
  limit=$(sed -n 's/^timeout \([0-9]*\).*/\1/p' "$file" | head -n 1)
  start=$(date +%s)
  echo "== proof $proof started (limit ${limit} s)"
  (cd dv/formal && timeout -k 10 $((limit + 60)) sby -f -d "$build/$proof" "$proof.sby") \
    > "$build/$proof.log" 2>&1
  rc=$?
  status=$(grep -oE 'DONE \([A-Z]+, rc=[0-9]+\)' "$build/$proof.log" | tail -n 1)
  if [ "$rc" -eq 0 ] && [ "$status" = "DONE (PASS, rc=0)" ]; then
    echo "PASS $proof in $(($(date +%s) - start)) s"
  else
    echo "FAIL $proof: ${status:-no result} (exit $rc) after $(($(date +%s) - start)) s, log $build/$proof.log"
    grep -E 'failed assertion|summary: .*(returned|reached)' "$build/$proof.log" | head -n 5
  fi
}
export -f run_proof

printf '%s\n' "${proofs[@]}" | xargs -P "$jobs" -I{} bash -c 'run_proof "$@"' _ {} "$build" |
  tee "$build/results.txt"

# Total the results
passed=$(grep -c '^PASS ' "$build/results.txt")
failed=$((${#proofs[@]} - passed))
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
