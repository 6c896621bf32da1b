# Bandon-FBC timing constraints, one 400 MHz clock (ASAP7 times in ps)

set clk_period 2500
set clk_port_name clk
set reset_port_name rst_n
set top_design bdn_fbc
set port_drive_cell BUFx2_ASAP7_75t_R
set port_load 4.0
set hold_split 0

create_clock -name clk -period $clk_period [get_ports $clk_port_name]

set reset_ports [get_ports -quiet $reset_port_name]
set data_inputs [lsearch -inline -all -not -exact [all_inputs -no_clocks] $reset_ports]
set inputs [concat $data_inputs $reset_ports]

if {$::env(DESIGN_NAME) eq $top_design} {

  # Block ports
  #
  # The block faces the SoC interconnect, which gets a fifth of the cycle on
  # each side. The minimum delays are the hold margin we ask of the SoC. The
  # reset pin only feeds the reset synchronizer, so it is asynchronous by
  # design. The synchronizer's release is timed in the layout of every piece
  # against that piece's reset budget, and its net across the block is laid
  # out by no run, so only those budgets cover it.
  set_input_delay -max [expr {$clk_period * 0.2}] -clock clk $inputs
  set_input_delay -min 50 -clock clk $inputs
  set_output_delay -max [expr {$clk_period * 0.2}] -clock clk [all_outputs]
  set_output_delay -min 20 -clock clk [all_outputs]
  set_false_path -from $reset_ports

} else {

  # Piece ports
  #
  # A unit or piece built alone faces other pieces, and its reset pin
  # carries the synchronizer's output, timed like any input. The generated
  # budget file gives every port its share of the cycle, so that a path cut
  # between two pieces fits in one cycle, and takes out of the timing a port
  # that no timed path of the block crosses. A port it does not name gets
  # half. An input may change from the clock edge on, so an output need
  # only hold until the edge. The hold margin of the flow's repair is then
  # what each side keeps against skew between pieces.
  #
  # Once the layout has a clock tree, syn/port_reference.tcl reads this file
  # again with bdn_port_reference naming one register clock pin of the piece,
  # and the port delays then count from the clock at that pin.
  set port_reference {}
  if {[info exists ::bdn_port_reference]} {
    set port_reference [list -reference_pin [get_pins $::bdn_port_reference]]
  }
  set_driving_cell -lib_cell $port_drive_cell -pin Y $inputs
  set_load $port_load [all_outputs]
  set_input_delay -max [expr {$clk_period / 2}] -clock clk {*}$port_reference $inputs
  set_input_delay -min $hold_split -clock clk {*}$port_reference $inputs
  set_output_delay -max [expr {$clk_period / 2}] -clock clk {*}$port_reference [all_outputs]
  set_output_delay -min [expr {-$hold_split}] -clock clk {*}$port_reference [all_outputs]

  # make budgets checks the files it has just written in BUDGET_DIR
  set budget_dir [file join [file dirname $::env(SDC_FILE)] budgets]
  if {[info exists ::env(BUDGET_DIR)]} {
    set budget_dir $::env(BUDGET_DIR)
  }
  set budget_file [file join $budget_dir $::env(DESIGN_NAME).sdc]
  if {[file exists $budget_file]} {
    source $budget_file
  }
}
