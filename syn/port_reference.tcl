# Port delays of a laid-out piece from the clock at one of its own flops

# Run by the flow after clock tree synthesis (POST_CTS_TCL). The budgets
# assume an ideal clock, while after CTS each piece's flops sit behind its
# own clock tree. We count the port delays from the register clock pin whose
# latency is nearest the piece's mean, because the block's clock tree must
# bring that pin of every piece the same clock. The timing repair that the
# flow skips after CTS (SKIP_CTS_REPAIR_TIMING) runs here under the new
# delays, so that it does not fix paths to the ideal clock.

set syn_dir [file dirname [file normalize [info script]]]

# Reference pin
set clock_pins [all_registers -clock_pins]
if {[llength $clock_pins] == 0} {
  error "port reference: $::env(DESIGN_NAME) has no register clock pin"
}
set latency_sum 0.0
foreach pin $clock_pins {
  set latency_sum [expr {$latency_sum + [get_property $pin arrival_max_rise]}]
}
set latency_mean [expr {$latency_sum / [llength $clock_pins]}]
set reference {}
set reference_gap INF
foreach pin $clock_pins {
  set gap [expr {abs([get_property $pin arrival_max_rise] - $latency_mean)}]
  if {$gap < $reference_gap} {
    set reference $pin
    set reference_gap $gap
  }
}
puts [format "port reference: %s at %.1f ps, mean %.1f ps over %d register clock pins" \
  [get_full_name $reference] [get_property $reference arrival_max_rise] $latency_mean \
  [llength $clock_pins]]

# Port delays again, from the reference
#
# OpenSTA keeps a port delay per port and clock, and unset removes it only
# when given -clock. A delay read without -reference_pin drops the pin of its
# port, as a budget file written without $port_reference would, so we check
# the result.
unset_input_delay -clock clk [all_inputs]
unset_output_delay -clock clk [all_outputs]
set ::bdn_port_reference [get_full_name $reference]
set ::env(SDC_FILE) [file join $syn_dir constraint.sdc]
read_sdc $::env(SDC_FILE)
set_propagated_clock [all_clocks]

# Every port delay from the reference
set sdc_check [file join $::env(OBJECTS_DIR) port_reference.sdc]
write_sdc -no_timestamp $sdc_check
set sdc_text [read [set sdc_file [open $sdc_check r]]]
close $sdc_file
set port_delays [regexp -all -line -- {^set_(input|output)_delay } $sdc_text]
set referenced [regexp -all -line -- {^set_(input|output)_delay .*-reference_pin } $sdc_text]
if {$port_delays == 0 || $referenced != $port_delays} {
  error "port reference: $referenced of $port_delays port delays count from\
    $::bdn_port_reference, see $sdc_check"
}

# Timing repair of the CTS step
estimate_parasitics -placement
repair_timing_helper
if {[catch {detailed_placement} message]} {
  error "port reference: detailed placement failed after repair: $message"
}
check_placement -verbose

# CTS report again, because the flow wrote it before this script ran
report_metrics 4 "cts final"
