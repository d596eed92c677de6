#!/usr/bin/env bash
# Build and run the output unit tests in both builds
set -u

HERE="$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)"
export DTX_ROOT="${DTX_ROOT:-$(cd "${HERE}/../../.." && pwd)}"
BUILD_DIR="${BUILD_DIR:-${DTX_ROOT}/build/unit/output}"
TESTS=(realign credits backpressure cpu_merge punt_drop trunc)
SEEDS=(1 2 3)
BUILDS=(ingress egress)
source "${DTX_ROOT}/scripts/unit_lib.sh"

# Build both variants side by side
build_one() {
  local build="$1"
  local define=()
  local BUILD_JOBS=$(( BUILD_JOBS > 1 ? BUILD_JOBS / 2 : 1 ))
  [[ ${build} == egress ]] && define=(-DEGRESS)
  unit_build "${BUILD_DIR}/output_${build}" tb_output "${define[@]}" \
    -f "${DTX_ROOT}/rtl/common.f" -f "${DTX_ROOT}/rtl/frontend/frontend.f" \
    -f "${DTX_ROOT}/rtl/output/output.f" \
    "${HERE}/tb_output.sv" > "${BUILD_DIR}/output_${build}.build.out" 2>&1
}

mkdir -p "${BUILD_DIR}"
for build in "${BUILDS[@]}"; do
  build_one "${build}" &
done
build_failed=0
for build in "${BUILDS[@]}"; do
  wait -n || build_failed=1
done
for build in "${BUILDS[@]}"; do
  cat "${BUILD_DIR}/output_${build}.build.out"
done
if [[ ${build_failed} -ne 0 ]]; then
  echo "0 passed, $(( ${#BUILDS[@]} * ${#TESTS[@]} * ${#SEEDS[@]} )) failed"
  exit 3
fi

# Give every run its own initial state
passed=0
failed=0
run=0
for build in "${BUILDS[@]}"; do
  obj="${BUILD_DIR}/output_${build}"
  for test in "${TESTS[@]}"; do
    for seed in "${SEEDS[@]}"; do
      run=$((run + 1))
      log="${obj}/${test}_${seed}.log"
      "${obj}/tb_output" "+TEST=${test}" "+SEED=${seed}" \
        +verilator+seed+"${run}" +verilator+rand+reset+2 > "${log}" 2>&1
      status=$?
      if [[ ${status} -eq 0 ]] && grep -q '^PASS$' "${log}" && ! grep -q '%Error' "${log}"; then
        passed=$((passed + 1))
        echo "PASS ${build} ${test} seed ${seed}"
      else
        failed=$((failed + 1))
        echo "FAIL ${build} ${test} seed ${seed} (${log})"
        grep -m 5 -E 'ERROR|%Error' "${log}"
      fi
    done
  done
done

echo "${passed} passed, ${failed} failed"
[[ ${failed} -eq 0 ]]
