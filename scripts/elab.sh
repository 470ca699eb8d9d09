#!/usr/bin/env bash
# ============================================================================
# elab.sh : Yosys structural checks of the whole design
# ============================================================================
set -euo pipefail
cd "$(dirname "$0")/.."

source scripts/builds.sh
export TMPDIR=/tmp

build=${1:-default}
defines=$(build_defines "$build") || exit 1
defines=${defines//+define+/-D }
mkdir -p build/elab
log=build/elab/${build}.log

# The sorters unroll all-pairs compare loops past the default unroll limit
# check -assert fails on undriven or multiply driven nets and on logic loops
yosys -q -l "$log" -p "
  read_slang ${defines} --unroll-limit=100000 -f rtl/dbk_top.f --top dbk_top
  hierarchy -check -top dbk_top
  proc
  opt_clean
  check -assert
  select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
  stat
" > /dev/null

grep -Eq "Number of cells|^ +[0-9]+ +cells" "$log" || { echo "elab ${build}: no statistics in log"; exit 1; }
echo "elab ${build}: no latch, loop, undriven or multiply driven net"
