#!/usr/bin/env bash
# Elaborate one build in Yosys and fail on latches, loops, undriven or multiply driven nets
set -euo pipefail
build=$1
out=${2:-build/elab}
top=ks_ldpc_${build}
cd "$(dirname "$0")/.."
mkdir -p "$out"

echo "== elab $top"
yosys -q -l "$out/$top.log" -p "
  read_slang -DSYNTHESIS -Irtl/lib -f rtl/$top.f --top $top;
  hierarchy -check -top $top;
  proc;
  flatten;
  opt_clean;
  tee -o $out/$top.check.txt check -assert;
  select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr;
  tee -o $out/$top.stat.txt stat
" || { echo "elab $top FAILED (see $out/$top.log)"; exit 1; }
echo "elab $top passed"
