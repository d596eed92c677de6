#!/usr/bin/env bash
# Build the top-level testbench for each build and run its regression list in parallel
set -uo pipefail

root="$(cd "$(dirname "$0")/../.." && pwd)"
top="${BUILD:-$root/build}/top"
jobs="${TOP_JOBS:-$(nproc)}"
[ "$jobs" -gt 4 ] && jobs=4
export DTX_ROOT="${DTX_ROOT:-$root}"

# Regression lists: name[:seed], each a separate run of its build's binary
ingress_tests=(smoke programs
               line_rate_64 line_rate_65 line_rate_1518 tunnel_rate_64 tunnel_rate_65 tunnel_rate_1518
               backpressure input_errors reset_traffic first_cycle slverr
               commit_traffic commit_deep token_race insert_stream cpu_slow
               random_traffic:1
               ingress_tables lpm_routes acl_epochs counters_traffic meter_colors register_program
               register_same_index lpm_swap_inflight commit_stalled_deep hdr_end_256 hdr_cross_256
               ipv4_ihl_low mpls_five full_rate_65 random_ingress:1 random_ingress:2)
egress_tests=(egress_smoke egress_rate_64 egress_rate_65 egress_rate_1518
              egress_backpressure egress_truncate egress_drop egress_punt egress_punt_cut
              egress_input_errors egress_reset_traffic egress_first_cycle egress_overflow
              random_egress:1 random_egress:2 random_egress:3)
if [ -n "${TOP_TESTS:-}" ]; then
  read -r -a ingress_tests <<<"$TOP_TESTS"
fi
if [ -n "${EGRESS_TESTS:-}" ]; then
  read -r -a egress_tests <<<"$EGRESS_TESTS"
fi
read -r -a builds <<<"${TOP_BUILDS:-ingress egress}"

if [ -z "${SCAPY_PYTHON:-}" ]; then
  if [ -x "${BUILD:-$root/build}/venv/bin/python" ]; then
    export SCAPY_PYTHON="${BUILD:-$root/build}/venv/bin/python"
  else
    echo "top: no Python with Scapy (set SCAPY_PYTHON), so the run fails"
    echo "0 passed, 1 failed"
    exit 1
  fi
fi

passed=0
failed=0
mkdir -p "$top"
for name in "${builds[@]}"; do
  build="$top/$name"
  case "$name" in
    ingress)
      sources=(-f "$root/rtl/ingress.f")
      tests=("${ingress_tests[@]}")
      ;;
    egress)
      sources=(+define+DTX_EGRESS -f "$root/rtl/egress.f")
      tests=("${egress_tests[@]}")
      ;;
    *)
      echo "top: unknown build $name"
      failed=$((failed + 1))
      continue
      ;;
  esac

  # Build one binary per build
  echo "top: building the $name testbench in $build"
  mkdir -p "$build"
  if ! bash "$root/dv/scripts/tb_build.sh" "$build" "$root/rtl/lint/sim.vlt" "${sources[@]}" \
      > "$build.build.log" 2>&1; then
    tail -n 30 "$build.build.log"
    failed=$((failed + 1))
    continue
  fi

  # Deal the tests round-robin to the jobs
  echo "top: running ${#tests[@]} $name tests in $jobs jobs"
  rm -f "$build"/job*.log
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

  for ((j = 0; j < jobs; j++)); do
    [ -f "$build/job$j.log" ] || continue
    cat "$build/job$j.log"
    line=$(grep -E "^[0-9]+ passed, [0-9]+ failed" "$build/job$j.log" | tail -n 1)
    if [ -z "$line" ]; then
      echo "top: $name job $j ended without a result line"
      failed=$((failed + 1))
      continue
    fi
    passed=$((passed + $(echo "$line" | awk '{print $1}')))
    failed=$((failed + $(echo "$line" | awk '{print $3}')))
  done
done
echo "top: ${passed} passed, ${failed} failed"
echo "${passed} ${failed}" > "${top}/summary"
[ "$failed" -eq 0 ]
