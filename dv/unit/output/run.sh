#!/usr/bin/env bash
# Build and run the output unit tests in both builds
set -u

HERE="$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)"
export DTX_ROOT="${DTX_ROOT:-$(cd "${HERE}/../../.." && pwd)}"
BUILD_DIR="${BUILD_DIR:-/work/build/fe-out}"
TESTS=(realign credits backpressure cpu_merge punt_drop trunc)
SEEDS=(1 2 3)
BUILDS=(ingress egress)

passed=0
failed=0
for build in "${BUILDS[@]}"; do
  obj="${BUILD_DIR}/output_${build}"
  define=""
  [[ ${build} == egress ]] && define="-DEGRESS"
  echo "Building output testbench (${build}) in ${obj}"
  mkdir -p "${obj}"
  if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style ${define} \
      -O2 -j 2 --top-module tb_output -Mdir "${obj}" \
      -f "${DTX_ROOT}/rtl/common.f" -f "${DTX_ROOT}/rtl/frontend/frontend.f" \
      -f "${DTX_ROOT}/rtl/output/output.f" \
      "${HERE}/tb_output.sv" > "${obj}/build.log" 2>&1; then
    tail -30 "${obj}/build.log"
    failed=$((failed + ${#TESTS[@]} * ${#SEEDS[@]}))
    continue
  fi
  for test in "${TESTS[@]}"; do
    for seed in "${SEEDS[@]}"; do
      log="${obj}/${test}_${seed}.log"
      "${obj}/Vtb_output" "+TEST=${test}" "+SEED=${seed}" > "${log}" 2>&1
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
