#!/usr/bin/env bash
# Run top-level tests from one testbench binary
#
# Usage: tb_run.sh BINARY [TEST[:SEED]...]
# With no test named, every test runs on its fixed seeds. Output dumps are written next to the
# logs, and checked with Scapy when SCAPY_PYTHON names a Python that has Scapy. Egress tests
# are checked by their own script.
set -uo pipefail

root="$(cd "$(dirname "$0")/../.." && pwd)"
binary="${1:?usage: tb_run.sh BINARY [TEST[:SEED]...]}"
shift
logs="${LOG_DIR:-$(dirname "$binary")/logs}"
mkdir -p "$logs"

tests=("$@")
if [ ${#tests[@]} -eq 0 ]; then
  tests=(smoke programs
         line_rate_64 line_rate_65 line_rate_128 line_rate_512 line_rate_1518
         tunnel_rate_64 tunnel_rate_65 tunnel_rate_128 tunnel_rate_512 tunnel_rate_1518
         backpressure input_errors reset_traffic first_cycle slverr
         commit_traffic commit_deep token_race insert_stream cpu_slow
         random_traffic:1 random_traffic:2 random_traffic:3 random_traffic:4)
fi

passed=0
failed=0
known=0
for entry in "${tests[@]}"; do
  test="${entry%%:*}"
  seed=1
  [ "$entry" != "$test" ] && seed="${entry##*:}"
  log="$logs/${test}_${seed}.log"
  dump="$logs/${test}_${seed}.dump"
  rm -f "$dump"
  echo "tb_run: $test seed $seed"
  (cd "$root" && "$binary" +TEST="$test" +SEED="$seed" +CASES=dv/tests/cases \
      +DUMP="$dump" +verilator+rand+reset+2 +verilator+seed+"$seed") > "$log" 2>&1
  status=$?
  grep -E "line rate|latency|offered" "$log" || true
  if [ $status -eq 0 ] && grep -q "^0 failed\|, 0 failed$" "$log" && grep -q "PASS" "$log"; then
    result=PASS
  else
    result=FAIL
  fi
  checker=scapy_check.py
  case "$test" in
    egress_* | random_egress) checker=scapy_check_egress.py ;;
  esac
  if [ "$result" = PASS ] && [ -n "${SCAPY_PYTHON:-}" ] && [ -s "$dump" ]; then
    if ! "$SCAPY_PYTHON" "$root/dv/scripts/$checker" "$dump" > "$log.scapy" 2>&1; then
      result=FAIL
      tail -n 3 "$log.scapy"
    fi
  fi
  if [ "$result" = FAIL ] && grep -q "^${test}[[:space:]]" "$root/dv/tests/known_failures.txt"; then
    result="FAIL (known failure, listed in dv/tests/known_failures.txt)"
    known=$((known + 1))
  elif [ "$result" = PASS ]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
    grep -m 5 "ERROR" "$log" || tail -n 5 "$log"
  fi
  echo "tb_run: $test seed $seed: $result"
done
[ $known -gt 0 ] && echo "tb_run: $known known failures"
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
