# Sign-off figures of one laid-out unit at the slow and fast corners

source $::env(SCRIPTS_DIR)/load.tcl
set stage [expr {[info exists ::env(BDN_PNR_STAGE)] ? $::env(BDN_PNR_STAGE) : "6_final"}]
load_design $stage.odb $stage.sdc
set_propagated_clock [all_clocks]
set sta_recovery_removal_checks_enabled 1

set report_dir $::env(REPORTS_DIR)
set spef $::env(RESULTS_DIR)/$stage.spef
if {[file exists $spef]} {
  read_spef $spef
  set parasitics spef
} else {
  # Earlier stages are timed from placement, for a look during a run
  estimate_parasitics -placement
  set parasitics placement
}

# Size
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set cell_count 0
set macro_count 0
set cell_area 0.0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
  if {[$master isBlock]} {
    incr macro_count
    set macro_area [expr {$macro_area + $area}]
    continue
  }
  if {[$master isFiller] || [$master isEndCap] || [string match TAPCELL* [$master getName]]} {
    continue
  }
  incr cell_count
  set cell_area [expr {$cell_area + $area}]
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / ($dbu * $dbu)}]

# Routed nets
#
# A signal net with two or more pins must carry wires. Power nets are left
# to the PDN checks of the flow.
set net_count 0
set routed_count 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr net_count
  if {[$net getWire] ne "NULL"} {
    incr routed_count
  }
}

# Slack per corner
foreach scene {WC BC} {
  foreach delay {max min} {
    report_checks -scenes $scene -path_delay $delay -group_path_count 1 -format json \
      > $report_dir/bdn_pnr_${scene}_${delay}.json
    report_checks -scenes $scene -path_delay $delay -group_path_count 3 \
      -endpoint_path_count 1 -unique_paths_to_endpoint -fields {fanout slew cap} -digits 1 \
      > $report_dir/bdn_pnr_${scene}_${delay}.txt
  }
}
report_check_types -max_slew -max_capacitance -max_fanout -violators \
  > $report_dir/bdn_pnr_drv.txt

# Reset release
#
# The recovery and removal checks of the reset flops form the asynchronous
# path group, which the worst paths above already take in. These files show
# that a unit with a reset input has them at all.
set reset_port [llength [get_ports -quiet rst_n]]
foreach scene {WC BC} {
  foreach delay {max min} {
    report_checks -scenes $scene -path_delay $delay -path_group asynchronous \
      -group_path_count 1 -format json > $report_dir/bdn_pnr_${scene}_${delay}_reset.json
  }
}

# Port reference
#
# Every port delay of a piece must count from the register clock pin that
# syn/port_reference.tcl chose after CTS.
set sdc_text [read [set sdc_file [open $::env(RESULTS_DIR)/$stage.sdc r]]]
close $sdc_file
set port_delays [regexp -all -line -- {^set_(input|output)_delay } $sdc_text]
set referenced [regexp -all -line -- {^set_(input|output)_delay .*-reference_pin } $sdc_text]
set reference_pins [lsort -unique \
  [regexp -all -inline -- {-reference_pin \[get_pins \{[^\}]+\}\]} $sdc_text]]
set port_reference none
set port_latency none
if {$port_delays > 0 && $referenced == $port_delays && [llength $reference_pins] == 1 &&
    [regexp -- {\{([^\}]+)\}} [lindex $reference_pins 0] -> pin]} {
  set port_reference $pin
  set port_latency [format %.1f [get_property [get_pins $pin] arrival_max_rise]]
}

set summary [open $report_dir/bdn_pnr.txt w]
puts $summary "design $::env(DESIGN_NAME)"
puts $summary "stage $stage"
puts $summary "parasitics $parasitics"
puts $summary "cells $cell_count"
puts $summary "macros $macro_count"
puts $summary "cell_area [format %.1f $cell_area]"
puts $summary "macro_area [format %.1f $macro_area]"
puts $summary "core_area [format %.1f $core_area]"
puts $summary "nets $net_count"
puts $summary "routed_nets $routed_count"
puts $summary "reset_port $reset_port"
puts $summary "port_reference $port_reference"
puts $summary "port_latency $port_latency"
puts $summary "complete 1"
close $summary
