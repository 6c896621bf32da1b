#!/usr/bin/env bash
# Synthesize one decompressor submodule alone (the lane parser by default)
# and time it at the ASAP7 slow corner, RVT cells, 2.5 ns clock
set -euo pipefail

top=${1:-bdn_decompressor_parser}
root=$(cd "$(dirname "$0")/../../.." && pwd)
build=$root/build/decompressor/timing_$top
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
mkdir -p "$build"
export TMPDIR=/tmp

libs=()
for cell_set in SIMPLE INVBUF AO OA; do
  src=$(ls "$lib_dir"/asap7sc7p5t_${cell_set}_RVT_SS_nldm_*.lib.gz | head -1)
  dst=$build/$(basename "${src%.gz}")
  [ -f "$dst" ] || gunzip -c "$src" > "$dst"
  libs+=("$dst")
done
seq_lib=$(ls "$lib_dir"/asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib | head -1)
libs+=("$seq_lib")

abc_libs=""
read_libs=""
for lib in "${libs[@]}"; do
  abc_libs+=" -liberty $lib"
  read_libs+="read_liberty $lib"$'\n'
done

yosys -q -l "$build/yosys.log" -p "
  read_slang $root/rtl/bdn_pkg.sv $root/rtl/lib/bdn_fifo.sv $root/rtl/units/$top.sv --top $top
  synth -top $top -flatten
  dfflibmap -liberty $seq_lib
  abc -D 2500 $abc_libs
  opt_clean
  stat $abc_libs
  write_verilog -noattr $build/netlist.v
  write_verilog $build/netlist_src.v
"

cat > "$build/sta.tcl" <<STA
${read_libs}
read_verilog $build/netlist.v
link_design $top
create_clock -name clk -period 2500 [get_ports clk]
set_input_delay 0 -clock clk [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_output_delay 0 -clock clk [all_outputs]
report_checks -path_delay max -group_path_count 1 -format full
report_wns
report_tns
exit
STA
sta -no_init -exit "$build/sta.tcl" > "$build/sta.log"
# Buffering and sizing for slew, load and fanout (no placement, no
# timing-driven repair), as a closer estimate
platform=$FLOW_HOME/platforms/asap7
{
  echo "read_lef $platform/lef/asap7_tech_1x_201209.lef"
  echo "read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef"
  sed -e '/^report_checks/,$d' "$build/sta.tcl"
  echo "source $platform/setRC.tcl"
  echo "set_max_fanout 12 [current_design]"
  echo "repair_design"
  echo "report_checks -path_delay max -group_path_count 1 -format full -fields {net fanout}"
  echo "report_wns"
  echo "exit"
} > "$build/repair.tcl"
timeout 600 openroad -no_init -exit "$build/repair.tcl" > "$build/repair.log" 2>&1 || true
grep -E "^wns|slack" "$build/sta.log" "$build/repair.log"
grep -E "Chip area|cells" "$build/yosys.log" | tail -3
