# Pre-placement timing and size of one synthesized unit at the slow corner

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Resets are unbuffered until placement, so only data pins are timed here.
set sta_recovery_removal_checks_enabled 0

set report_dir $::env(REPORTS_DIR)
set path_count $::env(BDN_PATH_COUNT)

# Size
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set cell_count 0
set flop_count 0
set macro_count 0
set cell_area 0.0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
  if {[$master isBlock]} {
    incr macro_count
    set macro_area [expr {$macro_area + $area}]
  } else {
    incr cell_count
    set cell_area [expr {$cell_area + $area}]
    if {[regexp {^DFF} [$master getName]]} {
      incr flop_count
    }
  }
}

# Path groups
#
# Port budgets can hide the register loops, so paths are grouped by where
# they start and end. A group with both ends named outranks one with one end.
set data_inputs [lsearch -inline -all -not -exact [all_inputs -no_clocks] [get_ports -quiet rst_n]]
group_path -name in2out -from $data_inputs -to [all_outputs]
group_path -name input -from $data_inputs
group_path -name output -to [all_outputs]

# Paths
report_checks -path_delay max -group_path_count $path_count -endpoint_path_count 1 \
  -unique_paths_to_endpoint -format json > $report_dir/bdn_paths_max.json
report_checks -path_delay min -group_path_count 1 -format json \
  > $report_dir/bdn_paths_min.json
report_checks -path_delay max -group_path_count 5 -endpoint_path_count 1 \
  -unique_paths_to_endpoint -fields {fanout slew cap} -digits 1 \
  > $report_dir/bdn_paths_max.txt
report_tns -digits 1 > $report_dir/bdn_tns.txt
report_check_types -max_slew -max_capacitance -max_fanout -violators \
  > $report_dir/bdn_drv.txt

# Lane parsers inside a larger design
set parser_pins {}
foreach pin [all_registers -data_pins] {
  if {[string match {*u_parser[./]*} [get_full_name $pin]]} {
    lappend parser_pins $pin
  }
}
if {[llength $parser_pins] > 0} {
  report_checks -path_delay max -to $parser_pins -group_path_count 1 -format json \
    > $report_dir/bdn_paths_parser.json
} else {
  set parser_paths [open $report_dir/bdn_paths_parser.json w]
  puts $parser_paths {{"checks": []}}
  close $parser_paths
}

set summary [open $report_dir/bdn_summary.txt w]
puts $summary "design $::env(DESIGN_NAME)"
puts $summary "cells $cell_count"
puts $summary "flops $flop_count"
puts $summary "macros $macro_count"
puts $summary "cell_area [format %.1f $cell_area]"
puts $summary "macro_area [format %.1f $macro_area]"
puts $summary "complete 1"
close $summary
