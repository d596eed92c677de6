#!/usr/bin/env bash
# Synthesize one block with the stock ASAP7 flow and time it at both corners
set -euo pipefail

if [[ $# -ne 1 ]]; then
  echo "usage: syn/run.sh stage|deparser|output|parser|ingress|egress" >&2
  exit 2
fi
block="$1"
root="$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)"
export DTX_ROOT="${DTX_ROOT:-${root}}"
export BUILD_DIR="${BUILD_DIR:-/work/build/syn}"
export TMPDIR=/tmp
export TERM="${TERM:-xterm}"
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow scripts}"

stage_lists="rtl/stage/exact.f rtl/stage/lpm.f rtl/stage/stateful.f rtl/stage/stage.f"

# Choose top, file lists and parameters
case "${block}" in
  stage)
    top=dtx_stage
    lists="rtl/common.f ${stage_lists}"
    # A stage with the exact table only (exact, ternary, lpm, stateful = 4'b1000)
    params="FEATURES 8"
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
  parser_table)
    top=dtx_parse_state_table
    lists="rtl/common.f rtl/parser/parser.f"
    params=""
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
  ingress | egress)
    top="dtx_${block}_top"
    lists="rtl/${block}.f"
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
mapfile -t files < <(printf '%s\n' "${files[@]}" | awk '!seen[$0]++')
mapfile -t include_dirs < <(printf '%s\n' "${include_dirs[@]}" | awk '!seen[$0]++')

work="${BUILD_DIR}/${block}"
mkdir -p "${work}"
flow=(make -C "${FLOW_HOME}" -f "${FLOW_HOME}/Makefile"
  "DESIGN_CONFIG=${DTX_ROOT}/syn/config.mk"
  "WORK_HOME=${work}"
  "DESIGN_NAME=${top}"
  "DESIGN_NICKNAME=${block}"
  "DTX_VERILOG_FILES=${files[*]}"
  "VERILOG_INCLUDE_DIRS=${include_dirs[*]}"
  "VERILOG_TOP_PARAMS=${params}")

# Synthesize
echo "run: synthesizing ${top} (${#files[@]} files) in ${work}"
start=${SECONDS}
"${flow[@]}" synth >"${work}/synth.log" 2>&1 || {
  tail -n 30 "${work}/synth.log"
  echo "run: synthesis of ${top} failed, see ${work}/synth.log" >&2
  exit 1
}
echo "run: synthesis done in $((SECONDS - start)) s"

# Time at both corners
reports="${work}/reports/asap7/${block}/base"
rm -f "${reports}"/synth_timing_*.rpt
"${flow[@]}" run "RUN_SCRIPT=${DTX_ROOT}/syn/timing.tcl" >"${work}/timing.log" 2>&1 || {
  tail -n 30 "${work}/timing.log"
  echo "run: timing of ${top} failed, see ${work}/timing.log" >&2
  exit 1
}
if grep -q "^\[ERROR" "${work}/timing.log"; then
  grep "^\[ERROR" "${work}/timing.log" >&2
  echo "run: timing of ${top} failed, see ${work}/timing.log" >&2
  exit 1
fi

# Check every report and summarise
for report in synth_stat.txt synth_timing_wc.rpt synth_timing_bc.rpt \
  synth_timing_wc_buffered.rpt synth_timing_bc_buffered.rpt; do
  if [[ ! -s "${reports}/${report}" ]]; then
    echo "run: missing report ${reports}/${report}" >&2
    exit 1
  fi
done
grep -E "Chip area|cells$" "${reports}/synth_stat.txt" | tail -n 3 | sed 's/^/run: /'

# List register arrays that Yosys saw as memories
python3 "${FLOW_HOME}/scripts/mem_dump.py" --max-bits 4096 \
  "${work}/results/asap7/${block}/base/mem.json" 2>/dev/null |
  awk -F'|' '$1 + 0 > 0 && $1 * $2 > 4096 { printf "run: register array %d x %d\n", $1, $2 }' || true

echo "run: ${block} done, reports in ${reports}"
