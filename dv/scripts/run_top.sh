#!/usr/bin/env bash
# Build the top-level testbench on the ingress build and run the regression list in parallel
set -uo pipefail

root="$(cd "$(dirname "$0")/../.." && pwd)"
build="${BUILD:-$root/build}/top"
jobs="${TOP_JOBS:-$(nproc)}"
[ "$jobs" -gt 4 ] && jobs=4
export DTX_ROOT="${DTX_ROOT:-$root}"

# Regression list: name[:seed], each a separate run of the same binary
tests=(smoke programs
       line_rate_64 line_rate_65 line_rate_1518 tunnel_rate_64 tunnel_rate_65 tunnel_rate_1518
       backpressure input_errors reset_traffic first_cycle slverr
       commit_traffic commit_deep token_race insert_stream cpu_slow
       random_traffic:1
       ingress_tables lpm_routes acl_epochs counters_traffic meter_colors register_program
       register_same_index lpm_swap_inflight commit_stalled_deep hdr_end_256 hdr_cross_256
       ipv4_ihl_low mpls_five full_rate_65 random_ingress:1 random_ingress:2)
if [ -n "${TOP_TESTS:-}" ]; then
  read -r -a tests <<<"$TOP_TESTS"
fi

if [ -z "${SCAPY_PYTHON:-}" ]; then
  if [ -x "${BUILD:-$root/build}/venv/bin/python" ]; then
    export SCAPY_PYTHON="${BUILD:-$root/build}/venv/bin/python"
  else
    echo "top: no Python with Scapy (set SCAPY_PYTHON), so the run fails"
    echo "0 passed, 1 failed"
    exit 1
  fi
fi

echo "top: building the testbench in $build"
if ! bash "$root/dv/scripts/tb_build.sh" "$build" "$root/rtl/lint/sim.vlt" -f "$root/rtl/ingress.f" > "$build.build.log" 2>&1; then
  tail -n 30 "$build.build.log"
  echo "0 passed, 1 failed"
  exit 1
fi

# Deal the tests round-robin to the jobs
echo "top: running ${#tests[@]} tests in $jobs jobs"
pids=()
for ((j = 0; j < jobs; j++)); do
  share=()
  for ((i = j; i < ${#tests[@]}; i += jobs)); do
    share+=("${tests[$i]}")
  done
  [ ${#share[@]} -eq 0 ] && continue
  LOG_DIR="$build/logs" bash "$root/dv/scripts/tb_run.sh" "$build/Vtb_top" "${share[@]}" \
    > "$build/job$j.log" 2>&1 &
  pids+=($!)
done
for pid in "${pids[@]}"; do
  wait "$pid"
done

passed=0
failed=0
for ((j = 0; j < jobs; j++)); do
  [ -f "$build/job$j.log" ] || continue
  cat "$build/job$j.log"
  line=$(grep -E "^[0-9]+ passed, [0-9]+ failed" "$build/job$j.log" | tail -n 1)
  if [ -z "$line" ]; then
    echo "top: job $j ended without a result line"
    failed=$((failed + 1))
    continue
  fi
  passed=$((passed + $(echo "$line" | awk '{print $1}')))
  failed=$((failed + $(echo "$line" | awk '{print $3}')))
done
echo "top: ${passed} passed, ${failed} failed"
echo "${passed} ${failed}" > "${build}/summary"
[ "$failed" -eq 0 ]
