#!/usr/bin/env bash
# ============================================================================
# run_tests.sh : run make test targets and print the totals
# ============================================================================
set -u
cd "$(dirname "$0")/.."

known_file=dv/known_issues.txt
passed=0
failed=0
known=0
failures=()

for target in "$@"; do
  if make --no-print-directory "$target" > /dev/null 2> >(tail -20 >&2); then
    echo "PASS ${target}"
    passed=$((passed + 1))
  elif [ -f "$known_file" ] && grep -q "^${target} " "$known_file"; then
    echo "KNOWN-FAIL ${target} (listed in ${known_file})"
    known=$((known + 1))
  else
    echo "FAIL ${target}"
    failed=$((failed + 1))
    failures+=("$target")
  fi
done

[ ${#failures[@]} -gt 0 ] && echo "failed: ${failures[*]}"
echo "known failures: ${known}"
echo "${passed} passed, ${failed} failed"
[ "$failed" -eq 0 ]
