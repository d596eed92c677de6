#!/usr/bin/env bash
# Run the unit testbenches side by side and total the results
set -u
cores="${JOBS:-$(nproc)}"
[ "${cores}" -lt 1 ] && cores=1
export BUILD_JOBS="${BUILD_JOBS:-2}"
[ "${BUILD_JOBS}" -gt "${cores}" ] && BUILD_JOBS="${cores}"
jobs="${UNIT_JOBS:-$(( cores / BUILD_JOBS ))}"
[ "${jobs}" -lt 2 ] && jobs=2
logs="${BUILD}/unit/logs"
mkdir -p "${logs}"
export CCACHE_DIR="${CCACHE_DIR:-${BUILD}/ccache}"

run_one() {
  local unit="$1"
  local script="dv/unit/${unit}/run.sh"
  local start="${SECONDS}"
  if [ ! -f "${script}" ]; then
    echo "unit: ${unit} has no run.sh" > "${logs}/${unit}.log"
    echo 1 > "${logs}/${unit}.status"
    return
  fi
  BUILD_DIR="${BUILD}/unit/${unit}" bash "${script}" > "${logs}/${unit}.log" 2>&1
  echo $? > "${logs}/${unit}.status"
  echo "$((SECONDS - start))" > "${logs}/${unit}.seconds"
  echo "unit: ${unit} finished in $((SECONDS - start)) s"
}

echo "units: running $# testbenches, ${jobs} at a time, ${BUILD_JOBS} compile threads each"
start="${SECONDS}"
running=0
for unit in "$@"; do
  rm -f "${logs}/${unit}.status" "${logs}/${unit}.seconds"
  run_one "${unit}" &
  running=$((running + 1))
  if [ "${running}" -ge "${jobs}" ]; then
    wait -n
    running=$((running - 1))
  fi
done
wait

# Report every unit with its build and run times
passed=0
failed=0
for unit in "$@"; do
  status=$(cat "${logs}/${unit}.status" 2>/dev/null || echo 1)
  seconds=$(cat "${logs}/${unit}.seconds" 2>/dev/null || echo "?")
  builds=$(grep -oE "built in [0-9]+ s" "${logs}/${unit}.log" | awk '{total += $3} END {print total + 0}')
  result=$(grep -E "^[0-9]+ passed, [0-9]+ failed" "${logs}/${unit}.log" | tail -n 1)
  if [ "${status}" = "0" ]; then
    echo "unit: ${unit} passed (${result}) in ${seconds} s, build ${builds:-?} s"
    passed=$((passed + 1))
  else
    echo "unit: ${unit} FAILED (${result:-no result line}) in ${seconds} s, log follows"
    tail -n 20 "${logs}/${unit}.log"
    failed=$((failed + 1))
  fi
done
if command -v ccache >/dev/null 2>&1; then
  echo "units: ccache $(ccache --print-stats 2>/dev/null | awk -F'\t' '/^direct_cache_hit|^preprocessed_cache_hit|^cache_miss/ {printf "%s=%s ", $1, $2}')"
fi
echo "units: ${passed} passed, ${failed} failed in $((SECONDS - start)) s"
echo "${passed} ${failed}" > "${BUILD}/unit/summary"
[ "${failed}" -eq 0 ]
