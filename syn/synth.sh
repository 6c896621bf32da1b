#!/usr/bin/env bash
# Synthesis and pre-placement timing of each unit at the slow corner

set -euo pipefail

syn_dir=$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)
repo=$(cd "$syn_dir/.." && pwd)
source_root=$(cd "${BDN_ROOT:-$repo}" && pwd)
work=${SYNTH_WORK:-$repo/build/synth}
num_cores=${NUM_CORES:-2}
jobs=${SYNTH_JOBS:-1}
path_count=${SYNTH_PATH_COUNT:-10}
default_units="bdn_decompressor_parser bdn_compressor bdn_decompressor bdn_aperture
  bdn_fetch bdn_ring bdn_header_mgr bdn_write_engine bdn_job_ctrl bdn_fbc"
read -r -a units <<< "$(echo ${UNIT:-$default_units})"

if [[ -z "${FLOW_HOME:-}" || ! -f "$FLOW_HOME/Makefile" ]]; then
  echo "synth: FLOW_HOME does not point at OpenROAD-flow-scripts" >&2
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
    NUM_CORES="$num_cores" BDN_PATH_COUNT="$path_count" "$@"
}

run_unit() {
  local unit=$1
  local log=$work/logs/$unit.log
  local reports=$work/reports/asap7/$unit/base

  # Stale results must never be reported, so each run starts clean.
  rm -rf "$work"/{logs,objects,reports,results}/asap7/"$unit"
  echo "synth: $unit started $(date +%T)"
  if ! flow "$unit" synth > "$log" 2>&1; then
    echo "synth: $unit synthesis failed, see $log" >&2
    return 1
  fi
  if ! flow "$unit" run RUN_SCRIPT="$syn_dir/timing.tcl" \
    RUN_LOG_NAME_STEM=bdn_timing >> "$log" 2>&1; then
    echo "synth: $unit timing failed, see $log" >&2
    return 1
  fi
  if grep -q '^\[ERROR' "$log"; then
    echo "synth: $unit flow reported an error, see $log" >&2
    return 1
  fi
  if ! grep -q '^complete 1$' "$reports/bdn_summary.txt" 2> /dev/null; then
    echo "synth: $unit timing summary is missing or cut short" >&2
    return 1
  fi
  echo "synth: $unit done $(date +%T)"
}
export -f flow run_unit
export syn_dir work source_root num_cores path_count

main() {
  local status=0
  printf '%s\n' "${units[@]}" | xargs -P "$jobs" -I{} bash -c 'run_unit {}' || status=1
  python3 "$syn_dir/report.py" "$work" "${units[@]}" || status=1
  return $status
}

# Bash reads a script as it runs it, so main and exit share one line to keep
# an edit during a long run from changing what this run does.
main; exit $?
