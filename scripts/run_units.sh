#!/usr/bin/env bash
# Run every unit testbench, several at a time, and total the results
set -u
jobs="${UNIT_JOBS:-$(( $(nproc) / 2 ))}"
[ "${jobs}" -lt 1 ] && jobs=1
logs="${BUILD}/unit/logs"
mkdir -p "${logs}"

run_one() {
  local unit="$1"
  local script="dv/unit/${unit}/run.sh"
  if [ ! -f "${script}" ]; then
    echo "unit: ${unit} has no run.sh" > "${logs}/${unit}.log"
    echo 1 > "${logs}/${unit}.status"
    return
  fi
  BUILD_DIR="${BUILD}/unit/${unit}" bash "${script}" > "${logs}/${unit}.log" 2>&1
  echo $? > "${logs}/${unit}.status"
}

echo "units: running $# testbenches, ${jobs} at a time"
running=0
for unit in "$@"; do
  rm -f "${logs}/${unit}.status"
  run_one "${unit}" &
  running=$((running + 1))
  if [ "${running}" -ge "${jobs}" ]; then
    wait -n
    running=$((running - 1))
  fi
done
wait

passed=0
failed=0
for unit in "$@"; do
  status=$(cat "${logs}/${unit}.status" 2>/dev/null || echo 1)
  result=$(grep -E "^[0-9]+ passed, [0-9]+ failed" "${logs}/${unit}.log" | tail -n 1)
  if [ "${status}" = "0" ]; then
    echo "unit: ${unit} passed (${result})"
    passed=$((passed + 1))
  else
    echo "unit: ${unit} FAILED (${result:-no result line}), log follows"
    tail -n 20 "${logs}/${unit}.log"
    failed=$((failed + 1))
  fi
done
echo "units: ${passed} passed, ${failed} failed"
echo "${passed} ${failed}" > "${BUILD}/unit/summary"
[ "${failed}" -eq 0 ]
