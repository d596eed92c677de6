#!/usr/bin/env bash
# Build the top-level testbench for each build and run its regression list in parallel
set -uo pipefail

root="$(cd "$(dirname "$0")/../.." && pwd)"
top="${BUILD:-$root/build}/top"
export DTX_ROOT="${DTX_ROOT:-$root}"

# Regression lists: name[:seed], each a separate run of its build's binary
ingress_tests=(smoke programs
               line_rate_64 line_rate_65 line_rate_1518 tunnel_rate_64 tunnel_rate_65 tunnel_rate_1518
               backpressure input_errors reset_traffic first_cycle slverr
               commit_traffic commit_deep token_race insert_stream cpu_slow
               random_traffic:1
               ingress_tables lpm_routes acl_epochs counters_traffic meter_colors register_program
               register_same_index lpm_swap_inflight commit_stalled_deep hdr_end_256 hdr_cross_256
               ipv4_ihl_low mpls_five full_rate_65 random_ingress:1 random_ingress:2
               hitless_update deep_then_burst commit_barrier spare_slots_64 spare_slots_65
               key_layout_change)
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

cores="$(nproc)"
jobs="${TOP_JOBS:-$cores}"
if [ -z "${BUILD_JOBS:-}" ]; then
  BUILD_JOBS=$((cores / ${#builds[@]}))
  [ "$BUILD_JOBS" -lt 1 ] && BUILD_JOBS=1
fi
export BUILD_JOBS

# Share object files between builds through ccache when it is installed
if command -v ccache >/dev/null 2>&1; then
  export CCACHE_DIR="${CCACHE_DIR:-${BUILD:-$root/build}/ccache}"
  export CCACHE_NOHASHDIR=1
  export TB_OBJCACHE=ccache
fi

passed=0
failed=0
mkdir -p "$top"

# Build the binaries side by side
declare -A build_pid
for name in "${builds[@]}"; do
  build="$top/$name"
  case "$name" in
    ingress) sources=(-f "$root/rtl/ingress.f") ;;
    egress) sources=(+define+DTX_EGRESS -f "$root/rtl/egress.f") ;;
    *)
      echo "top: unknown build $name"
      failed=$((failed + 1))
      continue
      ;;
  esac
  echo "top: building the $name testbench in $build with $BUILD_JOBS jobs"
  mkdir -p "$build"
  (
    start=$SECONDS
    bash "$root/dv/scripts/tb_build.sh" "$build" "$root/rtl/lint/sim.vlt" "${sources[@]}" \
      > "$build.build.log" 2>&1
    status=$?
    echo "top: $name build took $((SECONDS - start)) s" >> "$build.build.log"
    exit $status
  ) &
  build_pid[$name]=$!
done

# List every test of every build that built
queue="$top/queue"
: > "$queue"
for name in "${!build_pid[@]}"; do
  build="$top/$name"
  if ! wait "${build_pid[$name]}"; then
    tail -n 30 "$build.build.log"
    echo "top: the $name build failed"
    failed=$((failed + 1))
    continue
  fi
  tail -n 1 "$build.build.log"
  if [ "$name" = ingress ]; then
    tests=("${ingress_tests[@]}")
  else
    tests=("${egress_tests[@]}")
  fi
  rm -rf "$build/results"
  mkdir -p "$build/results"
  for entry in "${tests[@]}"; do
    echo "$name $entry" >> "$queue"
  done
done

# Run one test per job slot, each from its own build's binary
run_one() {
  local name="$1" entry="$2" build="$top/$1" start=$SECONDS
  LOG_DIR="$build/logs" bash "$root/dv/scripts/tb_run.sh" "$build/Vtb_top" "$entry" \
    > "$build/results/${entry/:/_}.log" 2>&1
  echo "top: $name $entry finished in $((SECONDS - start)) s"
}
export -f run_one
export top root
echo "top: running $(wc -l < "$queue") tests in $jobs jobs"
xargs -P "$jobs" -L 1 bash -c 'run_one "$0" "$1"' < "$queue"

# Total the results
while read -r name entry; do
  log="$top/$name/results/${entry/:/_}.log"
  cat "$log" 2>/dev/null
  line=$(grep -E "^[0-9]+ passed, [0-9]+ failed" "$log" 2>/dev/null | tail -n 1)
  if [ -z "$line" ]; then
    echo "top: $name $entry ended without a result line"
    failed=$((failed + 1))
    continue
  fi
  passed=$((passed + $(echo "$line" | awk '{print $1}')))
  failed=$((failed + $(echo "$line" | awk '{print $3}')))
done < "$queue"
echo "top: ${passed} passed, ${failed} failed"
echo "${passed} ${failed}" > "${top}/summary"
[ "$failed" -eq 0 ]
