#!/usr/bin/env bash
# Top-level test on the synthesized netlist of bdn_fbc in Verilator: dv/netlist/run_block.sh [test] [seed]

set -uo pipefail

test=${1:-smoke_nv12}
seed=${2:-1}
root=$(cd "$(dirname "$0")/../.." && pwd)
results=${SYNTH_WORK:-$root/build/synth}/results/asap7/bdn_fbc/base
build=$(cd "$root" && mkdir -p "${BUILD:-build}" && cd "${BUILD:-build}" && pwd)/netlist/bdn_fbc_tb
binary=$build/obj/Vbdn_tb_top
memory_floor_kb=$((${NETLIST_MEMORY_FLOOR_GB:-4} * 1024 * 1024))
export TMPDIR=/tmp

fail() {
  echo "FAIL netlist $test: $*"
  exit 1
}

available_kb() {
  awk '/^MemAvailable:/ { print $2 }' /proc/meminfo
}

# Netlist
netlist=${NETLIST:-}
if [[ -z "$netlist" ]]; then
  for name in 1_2_yosys.v 1_synth.v; do
    if [[ -f "$results/$name" ]]; then
      netlist=$results/$name
      break
    fi
  done
fi
[[ -n "$netlist" && -f "$netlist" ]] ||
  fail "no netlist ${netlist:-in $results}, run make synth UNIT=bdn_fbc first"
netlist=$(cd "$(dirname "$netlist")" && pwd)/$(basename "$netlist")
grep -q '^module bdn_fbc\b' "$netlist" || fail "$netlist holds no module bdn_fbc"
[[ -n "${FLOW_HOME:-}" ]] || fail "FLOW_HOME is not set"
command -v verilator > /dev/null || fail "verilator is not installed"

# Cell and macro models
#
# Verilator slows down with the square of the number of instances of one
# module, which stops a build of the whole block, so expand_cells.py writes
# each standard cell out as its logic. Combinational cells take theirs from
# the gate primitives of the PDK's models and sequential cells from our own
# models, because the PDK's flops are UDPs and the ones ORFS ships for
# Verilator have no asynchronous reset. The RAM macros stay instances of our
# models.
stdcell=$FLOW_HOME/platforms/asap7/verilog/stdcell
cells=(
  "$stdcell"/asap7sc7p5t_AO_RVT_TT_201020.v
  "$stdcell"/asap7sc7p5t_INVBUF_RVT_TT_201020.v
  "$stdcell"/asap7sc7p5t_OA_RVT_TT_201020.v
  "$stdcell"/asap7sc7p5t_SIMPLE_RVT_TT_201020.v
  "$root"/dv/netlist/models/asap7_seq.v
)
macros=()
for macro in $(sed -e 's|.*/||' -e 's|\.sv$||' "$root/syn/macros.f"); do
  macros+=("$root/dv/netlist/models/$macro.v")
done
for file in "${cells[@]}" "${macros[@]}"; do
  [[ -f "$file" ]] || fail "no model file $file"
done

mkdir -p "$build"
expanded=$build/netlist_expanded.v
expand=0
[[ -f "$expanded" && "$(cat "$build/expanded_from" 2> /dev/null)" == "$netlist" ]] || expand=1
for file in "$netlist" "$root/dv/netlist/expand_cells.py" "${cells[@]}"; do
  [[ "$file" -nt "$expanded" ]] && expand=1
done
if [[ $expand -eq 1 ]]; then
  python3 "$root/dv/netlist/expand_cells.py" "$netlist" "$expanded.next" "${cells[@]}" ||
    fail "cells could not be expanded"
  mv "$expanded.next" "$expanded"
  echo "$netlist" > "$build/expanded_from"
fi

# What is left must be macros or the netlist's own modules
grep -hoE '^module (\\[^ ]+|[A-Za-z_][A-Za-z0-9_$]*)' "$expanded" "${macros[@]}" | cut -d' ' -f2 |
  sort -u > "$build/defined.txt"
grep -oE '^  (\\[^ ]+|[A-Za-z_][A-Za-z0-9_$]*) +(\\[^ ]+|[A-Za-z_][A-Za-z0-9_$]*) +\($' "$netlist" |
  awk '{ print $1 }' | sort | uniq -c | sort -rn > "$build/cells.txt"
grep -oE '^  (\\[^ ]+|[A-Za-z_][A-Za-z0-9_$]*) +(\\[^ ]+|[A-Za-z_][A-Za-z0-9_$]*) +\($' "$expanded" |
  awk '{ print $1 }' | sort -u > "$build/left.txt"
missing=$(comm -23 "$build/left.txt" "$build/defined.txt")
[[ -z "$missing" ]] || fail "no model of $(echo $missing)"
echo "netlist $netlist: $(awk '{ n += $1 } END { print n }' "$build/cells.txt") instances of $(wc -l < "$build/cells.txt") kinds"

# Testbench without the cover binds and the ring fault hooks, which reach into
# the RTL hierarchy. The port checkers stay.
tb_sources=()
while read -r file; do
  case $file in
    dv/tb/bdn_tb_ring_flip.sv | dv/tb/bdn_tb_ring_sweep.sv | dv/tb/checkers/bdn_tb_bind.sv | \
      dv/tb/checkers/bdn_tb_cover*.sv) ;;
    ?*) tb_sources+=("$root/$file") ;;
  esac
done < "$root/dv/tb/files.f"

# Build, again when the netlist, a model or the testbench changes
stamp=$build/obj/build.stamp
rebuild=0
[[ -x "$binary" && -f "$stamp" ]] || rebuild=1
[[ $rebuild -eq 1 ]] || [[ "$(cat "$stamp")" == "$netlist" ]] || rebuild=1
for file in "$expanded" "${macros[@]}" "${tb_sources[@]}" "$root"/dv/tb/*.svh "$0"; do
  [[ "$file" -nt "$stamp" ]] && rebuild=1
done
if [[ $rebuild -eq 1 ]]; then
  (($(available_kb) >= memory_floor_kb)) ||
    fail "less than ${NETLIST_MEMORY_FLOOR_GB:-4} GB of memory available, build not started"
  rm -rf "$build/obj"
  mkdir -p "$build/obj"
  echo "$netlist" > "$stamp.next"
  start=$SECONDS
  # The C++ is compiled at -O1, which takes far less time and memory than
  # -O2 for generated code of this size
  setsid nice /usr/bin/time -f '%M' -o "$build/build.peak" verilator --binary --timing --assert \
    --timescale 1ps/1ps --x-assign unique --x-initial unique \
    -Wno-fatal -Wno-lint -Wno-style \
    -j 4 --build-jobs 4 --output-split 20000 --output-split-cfuncs 2000 -CFLAGS -O1 \
    -DBDN_TB_NETLIST ${NETLIST_VERILATOR_FLAGS:-} --top-module bdn_tb_top -I"$root/dv/tb" \
    -Mdir "$build/obj" "$expanded" "${macros[@]}" "${tb_sources[@]}" > "$build/build.log" 2>&1 &
  builder=$!

  # A build of this size can take most of the machine's memory, so it is
  # stopped rather than let other jobs run out
  stopped=0
  while kill -0 "$builder" 2> /dev/null; do
    if (($(available_kb) < memory_floor_kb)); then
      kill -- -"$builder" 2> /dev/null
      stopped=1
    fi
    sleep 5
  done
  wait "$builder"
  status=$?
  ((stopped == 0)) ||
    fail "build stopped after $((SECONDS - start)) s, less than ${NETLIST_MEMORY_FLOOR_GB:-4} GB of memory was left"
  if ((status != 0)); then
    grep -E '%Error' "$build/build.log" | head -20
    fail "build failed, see $build/build.log"
  fi
  mv "$stamp.next" "$stamp"
  echo "build took $((SECONDS - start)) s, peak $(($(cat "$build/build.peak") / 1024)) MB in one process"
fi

# The run itself is the top-level testbench's, with its checks
start=$SECONDS
TB_BINARY=$binary TB_CASES=$build bash "$root/dv/tb/run.sh" "$test" "$seed"
status=$?
echo "run took $((SECONDS - start)) s"
exit $status
