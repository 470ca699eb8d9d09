#!/usr/bin/env bash
# ============================================================================
# lint.sh : Verilator and slang lint of every shipped build
# ============================================================================
set -euo pipefail
cd "$(dirname "$0")/.."

source scripts/builds.sh

# Builds named on the command line, or every shipped build
if [ $# -gt 0 ]; then
  selected=("$@")
else
  selected=("${BUILDS[@]}")
fi

status=0
for build in "${selected[@]}"; do
  defines=$(build_defines "$build") || exit 1
  echo "lint ${build}: verilator -Wall"
  # shellcheck disable=SC2086
  if ! verilator --lint-only -Wall rtl/lint/waivers.vlt $defines -f rtl/dbk_top.f \
      --top-module dbk_top; then
    status=1
  fi
  echo "lint ${build}: slang"
  # shellcheck disable=SC2086
  if ! slang --quiet $defines -f rtl/dbk_top.f --top dbk_top; then
    status=1
  fi
done
exit $status
