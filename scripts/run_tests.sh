#!/usr/bin/env bash
# ============================================================================
# run_tests.sh : build the models once, run tests in parallel
# ============================================================================
set -u
cd "$(dirname "$0")/.."

jobs=${JOBS:-$(nproc)}
build=${BUILD:-build}
known_file=dv/known_issues.txt
results=${build}/results
times_file=${build}/test_times.txt

# With --missing-coverage only the tests without fresh coverage data run
missing_only=0
if [ "${1:-}" = "--missing-coverage" ]; then
  missing_only=1
  shift
fi
targets=("$@")

mkdir -p "$results"

# ----------------------------------------------------------------------------
# Models
# ----------------------------------------------------------------------------
# The default top model uses up to eight jobs, so it builds alone. The other
# models then take one job each, and no more than JOBS compilers run at any
# time. Each build also waits for its memory share (see the Makefile).
build_start=$(date +%s)
models=$(make --no-print-directory -s list-models TARGETS="${targets[*]}")
default_model=${build}/top/default/Vtb_top
build_status=0
: > "${build}/models.log"
if [[ " ${models} " == *" ${default_model} "* ]]; then
  make --no-print-directory JOBS="$jobs" "$default_model" >> "${build}/models.log" 2>&1 \
    || build_status=1
  models=$(printf '%s\n' $models | grep -vxF "$default_model")
fi
if [ -n "$models" ]; then
  # shellcheck disable=SC2086
  make --no-print-directory -k -j "$jobs" JOBS="$jobs" MODEL_JOBS=1 $models \
    >> "${build}/models.log" 2>&1 || build_status=1
fi
build_seconds=$(($(date +%s) - build_start))
echo "models built in ${build_seconds} s with ${jobs} jobs (log ${build}/models.log)"
if [ "$build_status" -ne 0 ]; then
  echo "model build failed, tests without a model will fail:"
  grep -E "^make.*Error|%Error" "${build}/models.log" | head -20
fi

# Model and coverage data of each target, as make defines them
declare -A model_of coverage_of
while read -r target model data; do
  [ "$model" = - ] && model=""
  [ "$data" = - ] && data=""
  model_of[$target]=$model
  coverage_of[$target]=$data
done < <(make --no-print-directory -s list-test-files TARGETS="${targets[*]}")

# A known failure leaves no data and would only fail again, so it is not rerun
if [ "$missing_only" -eq 1 ]; then
  selected=()
  for target in "${targets[@]}"; do
    data=${coverage_of[$target]-}
    model=${model_of[$target]-}
    if [ -f "$known_file" ] && grep -q "^${target} " "$known_file"; then
      continue
    fi
    if [ -z "$data" ] || [ ! -f "$data" ] || [ -z "$model" ] || [ "$model" -nt "$data" ]; then
      selected+=("$target")
    fi
  done
  targets=("${selected[@]+"${selected[@]}"}")
  echo "${#targets[@]} tests need coverage data"
fi

# ----------------------------------------------------------------------------
# Tests, longest first by the times of the last run
# ----------------------------------------------------------------------------
ordered=()
if [ ${#targets[@]} -gt 0 ]; then
  mapfile -t ordered < <(
    for target in "${targets[@]}"; do
      seconds=$(awk -v name="$target" '$1 == name { print $2 }' "$times_file" 2> /dev/null)
      echo "${seconds:-100000} ${target}"
    done | sort -s -k1,1nr | awk '{ print $2 }'
  )
fi

run_one() {
  local target=$1
  local start
  local status
  start=$(date +%s)
  rm -f "${results}/${target}.status"
  make --no-print-directory RUN_ONLY=1 "$target" > "${results}/${target}.log" 2>&1
  status=$?
  echo "${status} $(($(date +%s) - start))" > "${results}/${target}.status"
}
export -f run_one
export results

run_start=$(date +%s)
if [ ${#ordered[@]} -gt 0 ]; then
  printf '%s\n' "${ordered[@]}" | xargs -P "$jobs" -I{} bash -c 'run_one "$1"' _ {}
fi
run_seconds=$(($(date +%s) - run_start))

# ----------------------------------------------------------------------------
# Results in the order given
# ----------------------------------------------------------------------------
passed=0
failed=0
known=0
failures=()
touch "$times_file"
for target in "${targets[@]+"${targets[@]}"}"; do
  status=1
  seconds=0
  if [ -f "${results}/${target}.status" ]; then
    read -r status seconds < "${results}/${target}.status"
  fi
  awk -v name="$target" '$1 != name' "$times_file" > "${times_file}.new"
  echo "${target} ${seconds}" >> "${times_file}.new"
  mv "${times_file}.new" "$times_file"

  if [ "$status" -eq 0 ]; then
    echo "PASS ${target} (${seconds} s)"
    passed=$((passed + 1))
  elif [ -f "$known_file" ] && grep -q "^${target} " "$known_file"; then
    echo "KNOWN-FAIL ${target} (listed in ${known_file})"
    known=$((known + 1))
  else
    echo "FAIL ${target} (log ${results}/${target}.log)"
    tail -20 "${results}/${target}.log" 2> /dev/null | sed 's/^/  /'
    failed=$((failed + 1))
    failures+=("$target")
  fi
done

echo "tests ran in ${run_seconds} s with ${jobs} jobs"
[ ${#failures[@]} -gt 0 ] && echo "failed: ${failures[*]}"
echo "known failures: ${known}"
echo "${passed} passed, ${failed} failed"
[ "$failed" -eq 0 ]
