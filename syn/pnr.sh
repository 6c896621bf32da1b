#!/usr/bin/env bash
# Layout of each unit through routing, with a pass or fail line per unit

set -euo pipefail

syn_dir=$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)
repo=$(cd "$syn_dir/.." && pwd)
source_root=$(cd "${BDN_ROOT:-$repo}" && pwd)
work=${PNR_WORK:-$repo/build/pnr}
num_cores=${NUM_CORES:-2}

# Units above 40,000 cells go as their sub-modules, each whole. The
# smallest pieces go first, so that a run cut short still has pass lines.
default_units="bdn_fetch_lookup bdn_ring_load bdn_fetch_verify bdn_ring_bank
  bdn_fetch_prefetch bdn_ring_alloc bdn_decompressor_parser
  bdn_fetch_dispatch bdn_ring_index bdn_fetch_miss bdn_decompressor_output
  bdn_compressor_lane bdn_job_ctrl bdn_fetch_tracker bdn_aperture
  bdn_write_engine bdn_header_mgr bdn_compressor_assembler"
read -r -a units <<< "$(echo ${UNIT:-$default_units})"

if [[ -z "${FLOW_HOME:-}" || ! -f "$FLOW_HOME/Makefile" ]]; then
  echo "pnr: FLOW_HOME does not point at OpenROAD-flow-scripts" >&2
  exit 1
fi
export TMPDIR=/tmp
export TERM=${TERM:-xterm}
[[ "$TERM" == dumb ]] && export TERM=xterm
mkdir -p "$work/logs"

flow() {
  local unit=$1
  shift
  make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$syn_dir/config.mk" \
    WORK_HOME="$work" BDN_ROOT="$source_root" UNIT="$unit" \
    NUM_CORES="$num_cores" "$@"
}

run_unit() {
  local unit=$1
  local log=$work/logs/$unit.log

  # Stale results must never be reported, so each run starts clean unless
  # PNR_RESUME=1 asks the flow to pick up where it stopped.
  if [[ "${PNR_RESUME:-0}" != 1 ]]; then
    rm -rf "$work"/{logs,objects,reports,results}/asap7/"$unit"
  fi
  echo "pnr: $unit started $(date +%T)"
  if ! flow "$unit" finish > "$log" 2>&1; then
    echo "pnr: $unit flow failed, see $log" >&2
    return 1
  fi
  if ! flow "$unit" run RUN_SCRIPT="$syn_dir/pnr_report.tcl" \
    RUN_LOG_NAME_STEM=bdn_pnr >> "$log" 2>&1; then
    echo "pnr: $unit sign-off timing failed, see $log" >&2
    return 1
  fi
  if ! PNR_WORK="$work" bash "$repo/dv/netlist/run.sh" "$unit" final \
    > "$work/reports/asap7/$unit/base/bdn_netlist.txt" 2>&1; then
    echo "pnr: $unit netlist reset check failed" >&2
  fi
  echo "pnr: $unit done $(date +%T)"
}

# One unit at a time, because each flow already takes NUM_CORES
main() {
  local status=0
  for unit in "${units[@]}"; do
    run_unit "$unit" || status=1
  done
  python3 "$syn_dir/pnr_report.py" "$work" "${units[@]}" || status=1
  return $status
}

# Bash reads a script as it runs it, so main and exit share one line to keep
# an edit during a long run from changing what this run does.
main; exit $?
