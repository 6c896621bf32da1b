# Pre-placement timing and size of one synthesized unit at the slow corner

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Reset nets are unbuffered until placement, so only data pins are timed
# here. The release of the synchronized reset is timed in the layout of each
# piece against its reset budget, and the block's net from the synchronizer
# to the pieces is not timed by any run.
set sta_recovery_removal_checks_enabled 0

set report_dir $::env(REPORTS_DIR)
set path_count $::env(BDN_PATH_COUNT)
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]

# Sub-unit of an instance name: the first level of the hierarchy, with the
# generate scope of the two decompressors kept apart
#
# Flattened names separate the levels with '.' or '/', and the database
# escapes the brackets of generate scopes.
proc unit_of {name} {
  if {[regexp {^g_decompressor\\?\[(\d+)\\?\][./]} $name -> index]} {
    return "decompressor$index"
  }
  if {![regexp {^([^./]+)[./]} $name -> first]} {
    return top
  }
  return [regsub {^u_} $first {}]
}

# Size, as synthesized
set cell_count 0
set flop_count 0
set macro_count 0
set cell_area 0.0
set macro_area 0.0
array set unit_size {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
  set unit [unit_of [$inst getName]]
  if {![info exists unit_size($unit)]} {
    set unit_size($unit) {0 0 0 0.0}
  }
  lassign $unit_size($unit) unit_cells unit_flops unit_macros unit_area
  set unit_area [expr {$unit_area + $area}]
  if {[$master isBlock]} {
    incr macro_count
    incr unit_macros
    set macro_area [expr {$macro_area + $area}]
  } else {
    incr cell_count
    incr unit_cells
    set cell_area [expr {$cell_area + $area}]
    if {[regexp {^DFF} [$master getName]]} {
      incr flop_count
      incr unit_flops
    }
  }
  set unit_size($unit) [list $unit_cells $unit_flops $unit_macros $unit_area]
}

# Buffering before placement
#
# The stock flow buffers high-fanout and long nets with repair_design once
# cells have locations. We give every cell the core's centre, so wires have
# no length and only pin loads drive the repair, then time the result. No
# placement parasitics are estimated, because the Steiner trees of the
# block's reset and clock nets with every pin on one point take hours. The
# reset nets are left to the flow's later steps, because buffering the
# block's 67,000-pin reset net on one point crashes repair_design, and reset
# pins are not timed here anyway.
set unrepaired_slack [sta::worst_slack_cmd max]
initialize_floorplan -utilization 30 -aspect_ratio 1 -core_space 2 -site $::env(PLACE_SITE)
set core [$block getCoreArea]
set centre_x [expr {([$core xMin] + [$core xMax]) / 2}]
set centre_y [expr {([$core yMin] + [$core yMax]) / 2}]
foreach inst [$block getInsts] {
  $inst setLocation $centre_x $centre_y
  $inst setPlacementStatus PLACED
}
set reset_pins [get_pins -quiet -hierarchical -filter "name == RESETN || name == SETN"]
set reset_nets [get_nets -quiet -of_objects $reset_pins]
if {[llength $reset_nets] > 0} {
  set_dont_touch $reset_nets
}
repair_design -verbose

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

# Sub-units
#
# A design built of units gets the worst path inside each unit and between
# each ordered pair, from the registers and macros of one to those of the
# other. A pair with no path between them writes no checks.
set unit_dir $report_dir/bdn_units
file delete -force $unit_dir
file mkdir $unit_dir
array set unit_ends {}
foreach cell [concat [all_registers -cells] [get_cells -quiet -filter "is_macro"]] {
  lappend unit_ends([unit_of [get_full_name $cell]]) $cell
}
set units [lsort [array names unit_size]]
set unit_file [open $unit_dir/size.txt w]
foreach unit $units {
  lassign $unit_size($unit) cells flops macros area
  puts $unit_file [format "%s %d %d %d %.1f" $unit $cells $flops $macros $area]
}
close $unit_file
if {[llength $units] > 1} {
  foreach from [lsort [array names unit_ends]] {
    foreach to [lsort [array names unit_ends]] {
      report_checks -path_delay max -from $unit_ends($from) -to $unit_ends($to) \
        -group_path_count 1 -format json > $unit_dir/$from.$to.json
    }
  }
}

set summary [open $report_dir/bdn_summary.txt w]
puts $summary "design $::env(DESIGN_NAME)"
puts $summary "cells $cell_count"
puts $summary "flops $flop_count"
puts $summary "macros $macro_count"
puts $summary "cell_area [format %.1f $cell_area]"
puts $summary "macro_area [format %.1f $macro_area]"
puts $summary "unrepaired_slack [format %.1f [expr {$unrepaired_slack * 1e12}]]"
puts $summary "complete 1"
close $summary
