#!/usr/bin/env bash
# Gate-level reset check of one unit or the block in Icarus, from all flops unknown

set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
unit=${1:?usage: dv/netlist/run.sh <unit> [final|synth]}
stage=${2:-final}
build=$root/${BUILD:-build}/netlist/$unit
export TMPDIR=/tmp

if [[ -z "${FLOW_HOME:-}" ]]; then
  echo "FAIL $unit netlist: FLOW_HOME is not set" >&2
  exit 1
fi
models=$FLOW_HOME/platforms/asap7/verilog

# The laid-out netlist comes from make pnr and the synthesized one from make
# synth, unless NETLIST names a file
case $stage in
  final)
    results=${PNR_WORK:-$root/build/pnr}/results/asap7/$unit/base
    netlist=${NETLIST:-$results/6_final.v}
    flow="make pnr"
    ;;
  synth)
    results=${SYNTH_WORK:-$root/build/synth}/results/asap7/$unit/base
    netlist=${NETLIST:-$results/1_2_yosys.v}
    [[ -f "$netlist" || -n "${NETLIST:-}" || ! -f "$results/1_synth.v" ]] ||
      netlist=$results/1_synth.v
    flow="make synth"
    ;;
  *)
    echo "FAIL $unit netlist: unknown stage $stage" >&2
    exit 1
    ;;
esac
if [[ ! -f "$netlist" ]]; then
  echo "FAIL $unit netlist: no $netlist, run $flow first" >&2
  exit 1
fi
mkdir -p "$build"

python3 "$root/dv/netlist/gen_tb.py" "$netlist" "$unit" \
  "$root/dv/netlist/control_outputs.txt" "$build/tb.v"

# The PDK's own cell models, with their UDP flops, rather than the
# simplified flops that ORFS keeps for Verilator, because only the UDPs
# start from X and hold the asynchronous reset.
cells=(
  "$models"/stdcell/asap7sc7p5t_AO_RVT_TT_201020.v
  "$models"/stdcell/asap7sc7p5t_INVBUF_RVT_TT_201020.v
  "$models"/stdcell/asap7sc7p5t_OA_RVT_TT_201020.v
  "$models"/stdcell/asap7sc7p5t_SEQ_RVT_TT_220101.v
  "$models"/stdcell/asap7sc7p5t_SIMPLE_RVT_TT_201020.v
)
macros=()
for macro in $(sed -e 's|.*/||' -e 's|\.sv$||' "$root/syn/macros.f"); do
  if grep -q "\b$macro\b" "$netlist"; then
    # The platform's register file models have other pins than their
    # liberty views, and its single-port models OR a write into the old
    # word, so those come from our own models.
    if [[ -f "$root/dv/netlist/models/$macro.v" ]]; then
      macros+=("$root/dv/netlist/models/$macro.v")
    else
      echo "FAIL $unit netlist: no simulation model of $macro" >&2
      exit 1
    fi
  fi
done

iverilog -g2012 -o "$build/sim" -s tb "$build/tb.v" "$netlist" "${cells[@]}" \
  "${macros[@]}" > "$build/build.log" 2>&1 || {
  cat "$build/build.log"
  echo "FAIL $unit netlist: iverilog build failed"
  exit 1
}
vvp -n "$build/sim" > "$build/sim.log" 2>&1 || true
grep -E '^(PASS|FAIL|X on|note)' "$build/sim.log" | head -80
grep -q "^PASS $unit netlist" "$build/sim.log"
