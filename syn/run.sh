#!/usr/bin/env bash
# Synthesize one unit with the stock ASAP7 flow and time it at both corners
set -euo pipefail

if [[ $# -ne 1 ]]; then
  echo "usage: syn/run.sh stage-exact|stage-lpm|stage-ternary|frontend|entry|deparser|output|config|parser" >&2
  exit 2
fi
block="$1"
root="$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)"
export DTX_ROOT="${DTX_ROOT:-${root}}"
export BUILD_DIR="${BUILD_DIR:-/work/build/syn}"
export TMPDIR=/tmp
export TERM="${TERM:-xterm}"
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow scripts}"
timeout_s="${SYN_TIMEOUT:-10800}"

stage_lists="rtl/stage/exact.f rtl/stage/lpm.f rtl/stage/stateful.f rtl/stage/stage.f"
extra_files=""

# Choose top, file lists and parameters
case "${block}" in
  # Stage features are packed as exact, ternary, lpm, stateful
  stage-exact)
    top=dtx_stage
    lists="rtl/common.f ${stage_lists}"
    params="FEATURES 9"
    ;;
  stage-lpm)
    top=dtx_stage
    lists="rtl/common.f ${stage_lists}"
    params="FEATURES 11"
    ;;
  stage-ternary)
    top=dtx_stage
    lists="rtl/common.f ${stage_lists}"
    params="FEATURES 13"
    ;;
  frontend)
    top=dtx_front_end
    lists="rtl/common.f rtl/frontend/frontend.f"
    params=""
    ;;
  entry)
    top=dtx_syn_entry
    lists="rtl/common.f rtl/reorder/reorder.f rtl/deparser/deparser.f"
    extra_files="${DTX_ROOT}/syn/wrap/dtx_syn_entry.sv"
    params=""
    ;;
  deparser)
    top=dtx_deparser
    lists="rtl/common.f rtl/deparser/deparser.f"
    params=""
    ;;
  output)
    top=dtx_output
    lists="rtl/common.f rtl/output/output.f"
    params=""
    ;;
  config)
    top=dtx_config
    lists="rtl/common.f rtl/config/config.f"
    params=""
    ;;
  parser_table)
    top=dtx_parse_state_table
    lists="rtl/common.f rtl/parser/parser.f"
    params=""
    ;;
  parser_table_port)
    # The state table with the search port of one engine
    top=dtx_parse_state_table
    lists="rtl/common.f rtl/parser/parser.f"
    params="PORTS 1"
    ;;
  parser_engine)
    # One engine with its own state table port
    top=dtx_parser
    lists="rtl/common.f rtl/parser/parser.f"
    params="ENGINES 1"
    ;;
  parser)
    top=dtx_parser
    lists="rtl/common.f rtl/parser/parser.f"
    params=""
    ;;
  *)
    echo "run: unknown block ${block}" >&2
    exit 2
    ;;
esac

# Flatten the file lists, expanding nested lists and DTX_ROOT
flatten() {
  local list="$1" line
  while read -r line || [[ -n "${line}" ]]; do
    line="${line//\$\{DTX_ROOT\}/${DTX_ROOT}}"
    case "${line}" in
      "" | //*) ;;
      +incdir+*) include_dirs+=("${line#+incdir+}") ;;
      +define+*) ;;
      "-f "*) flatten "${line#-f }" ;;
      *) files+=("${line}") ;;
    esac
  done <"${list}"
}

files=()
include_dirs=()
for list in ${lists} rtl/prim/asap7/asap7.f; do
  flatten "${DTX_ROOT}/${list}"
done
files+=(${extra_files})
mapfile -t files < <(printf '%s\n' "${files[@]}" | awk '!seen[$0]++')
mapfile -t include_dirs < <(printf '%s\n' "${include_dirs[@]}" | awk '!seen[$0]++')

work="${BUILD_DIR}/${block}"
reports="${work}/reports/asap7/${block}/base"
flow=(make -C "${FLOW_HOME}" -f "${FLOW_HOME}/Makefile"
  "DESIGN_CONFIG=${DTX_ROOT}/syn/config.mk"
  "NUM_CORES=2"
  "WORK_HOME=${work}"
  "DESIGN_NAME=${top}"
  "DESIGN_NICKNAME=${block}"
  "DTX_VERILOG_FILES=${files[*]}"
  "VERILOG_INCLUDE_DIRS=${include_dirs[*]}"
  "VERILOG_TOP_PARAMS=${params}")

# Run one flow step under a time limit and record its peak memory
step() {
  local name="$1"
  shift
  local start=${SECONDS} status=0
  /usr/bin/time -v -o "${work}/${name}.time" timeout "${timeout_s}" "${flow[@]}" "$@" \
    >"${work}/${name}.log" 2>&1 || status=$?
  if [[ ${status} -ne 0 ]]; then
    tail -n 30 "${work}/${name}.log"
    [[ ${status} -eq 124 ]] && echo "run: ${name} of ${top} timed out after ${timeout_s} s" >&2
    echo "run: ${name} of ${top} failed, see ${work}/${name}.log" >&2
    exit 1
  fi
  if grep -q "^\[ERROR" "${work}/${name}.log"; then
    grep "^\[ERROR" "${work}/${name}.log" >&2
    echo "run: ${name} of ${top} failed, see ${work}/${name}.log" >&2
    exit 1
  fi
  echo "run: ${name} done in $((SECONDS - start)) s," \
    "peak memory $(awk -F': ' '/Maximum resident/ { printf "%.1f GB", $2 / 1048576 }' "${work}/${name}.time")"
}

# Synthesize from scratch, or time an earlier netlist again with SYN_TIMING_ONLY=1
if [[ "${SYN_TIMING_ONLY:-0}" != 1 ]]; then
  rm -rf "${work}"
  mkdir -p "${work}"
  echo "run: synthesizing ${top} (${#files[@]} files) in ${work}"
  step synth synth
fi

# Time at both corners and check the unit boundary
rm -f "${reports}"/synth_timing_*.rpt "${reports}"/synth_boundary*.rpt
echo "run: timing ${top} at WC and BC"
step timing run "RUN_SCRIPT=${DTX_ROOT}/syn/timing.tcl"

# Collect the figures, failing on any missing report or section
python3 "${DTX_ROOT}/syn/summary.py" --unit "${block}" --top "${top}" --params "${params}" \
  --work "${work}" --reports "${reports}" --out "${work}/summary.txt"
sed 's/^/run: /' "${work}/summary.txt"
echo "run: ${block} done, reports in ${reports}"
