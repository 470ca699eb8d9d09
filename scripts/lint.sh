#!/usr/bin/env bash
# ============================================================================
# lint.sh : Verilator and slang lint of every build
# ============================================================================
set -uo pipefail
cd "$(dirname "$0")/.."

source scripts/builds.sh

# Builds named on the command line, or every shipped and swept build
if [ $# -gt 0 ]; then
  selected=("$@")
else
  selected=("${BUILDS[@]}" "${SWEEP_BUILDS[@]}" testbench)
fi

jobs=${JOBS:-$(nproc)}
logs=build/lint
mkdir -p "$logs"

lint_one() {
  local build=$1 defines status=0
  defines=$(build_defines "$build") || return 1
  # shellcheck disable=SC2086
  verilator --lint-only -Wall rtl/lint/waivers.vlt $defines -f rtl/dbk_top.f \
    --top-module dbk_top > "build/lint/${build}.verilator.log" 2>&1 || status=1
  # shellcheck disable=SC2086
  slang --quiet $defines -f rtl/dbk_top.f --top dbk_top \
    > "build/lint/${build}.slang.log" 2>&1 || status=1
  echo "$status" > "build/lint/${build}.status"
}

# Top-level testbench at the default build
lint_testbench() {
  local status=0
  verilator --lint-only -Wall -Wno-UNUSEDPARAM --timing --timescale 1ps/1ps \
    rtl/lint/waivers.vlt dv/top/tb_lint.vlt -f rtl/dbk_top.f -f dv/top/tb.f -f dv/checkers/checkers.f \
    --top-module tb_top > build/lint/testbench.verilator.log 2>&1 || status=1
  slang --quiet --timescale=1ps/1ps -f rtl/dbk_top.f -f dv/top/tb.f -f dv/checkers/checkers.f --top tb_top \
    > build/lint/testbench.slang.log 2>&1 || status=1
  echo "$status" > build/lint/testbench.status
}
export -f lint_one lint_testbench build_defines sweep_defines

rm -f "$logs"/*.status
printf '%s\n' "${selected[@]}" | xargs -P "$jobs" -I{} bash -c \
  'if [ "$1" = testbench ]; then lint_testbench; else lint_one "$1"; fi' _ {}

status=0
for build in "${selected[@]}"; do
  if [ "$(cat "${logs}/${build}.status" 2> /dev/null)" = "0" ]; then
    echo "lint ${build}: verilator -Wall and slang clean"
  else
    echo "lint ${build}: FAIL"
    cat "${logs}/${build}.verilator.log" "${logs}/${build}.slang.log" 2> /dev/null | grep -v "^- " | head -30
    status=1
  fi
done
exit $status
