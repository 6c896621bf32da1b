# Bandon-FBC timing constraints, one 400 MHz clock (ASAP7 times in ps)

set clk_period 2500
set clk_port_name clk
set reset_port_name rst_n

# Port budgets
#
# Every unit port faces another unit's flop or the SoC interconnect, so we
# give the outside a fifth of the cycle on each side. The minimum delays are
# the hold margin we ask of our neighbours and they must stay positive.
set input_delay_max [expr {$clk_period * 0.2}]
set input_delay_min 50
set output_delay_max [expr {$clk_period * 0.2}]
set output_delay_min 20

create_clock -name clk -period $clk_period [get_ports $clk_port_name]

set reset_ports [get_ports -quiet $reset_port_name]
set data_inputs [lsearch -inline -all -not -exact [all_inputs -no_clocks] $reset_ports]

set_input_delay -max $input_delay_max -clock clk $data_inputs
set_input_delay -min $input_delay_min -clock clk $data_inputs
set_output_delay -max $output_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]

# Reset
#
# At the top the reset pin only feeds the reset synchronizer, so it is
# asynchronous by design and its release is timed from the synchronizer
# output. A unit built alone sees that synchronized reset on this pin, and
# its recovery is timed in the top-level run.
if {[llength $reset_ports] > 0} {
  set_input_delay -max $input_delay_max -clock clk $reset_ports
  set_input_delay -min $input_delay_min -clock clk $reset_ports
  set_false_path -from $reset_ports
}
