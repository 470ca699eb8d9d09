#!/usr/bin/env bash
# ============================================================================
# run_sweep.sh : run and time every step of the swept builds
# ============================================================================
set -u
cd "$(dirname "$0")/../.."

known_file=dv/known_issues.txt
failed=0
known=0

for build in "$@"; do
  for step in lint elab top; do
    target=sweep-${step}-${build}
    start=$(date +%s)
    if make --no-print-directory "$target" > /dev/null 2> >(tail -20 >&2); then
      verdict=PASS
    elif [ -f "$known_file" ] && grep -q "^${target} " "$known_file"; then
      verdict=KNOWN-FAIL
      known=$((known + 1))
    else
      verdict=FAIL
      failed=$((failed + 1))
    fi
    printf '%-10s %-24s %5d s\n' "$verdict" "$target" $(($(date +%s) - start))
  done
done

echo "known failures: ${known}"
echo "${failed} failed"
[ "$failed" -eq 0 ]
