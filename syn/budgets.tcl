# Port budgets of the layout pieces from the whole block's hierarchical
# netlist at the slow corner, and a check of every cut between pieces

foreach lib $::env(BUDGET_LIBS) {
  read_liberty $lib
}
read_verilog $::env(BUDGET_NETLIST)
link_design $::env(DESIGN_NAME)
read_sdc $::env(SDC_FILE)
set sta_recovery_removal_checks_enabled 1

set pieces $::env(BUDGET_PIECES)
set clock_pin clk
set reset_pin rst_n

# Module of an instance, without the suffix that names its elaboration
proc module_of {instance} {
  regexp {^\\?([^$]+)} [get_name [$instance cell]] -> module
  return $module
}

proc piece_instances {parent pieces} {
  set found {}
  set children [$parent child_iterator]
  while {[$children has_next]} {
    set child [$children next]
    if {[$child is_leaf]} {
      continue
    }
    if {[module_of $child] in $pieces} {
      lappend found $child
    }
    lappend found {*}[piece_instances $child $pieces]
  }
  $children finish
  return $found
}

# Leaf loads on the far side of a port pin: inside the instance for an
# input, outside it (block outputs included) for an output
proc far_loads {pin prefix direction} {
  set loads {}
  set feedthrough 0
  set connected [$pin connected_pin_iterator]
  while {[$connected has_next]} {
    set other [$connected next]
    set inside [string equal -length [string length $prefix] $prefix [get_full_name $other]]
    if {[$other is_hierarchical] && [$other instance] eq [$pin instance]
        && [get_property $other direction] ne $direction} {
      set feedthrough 1
    }
    if {![$other is_load]} {
      continue
    }
    if {[$other is_top_level_port]} {
      if {$direction eq "output"} {
        lappend loads $other
      }
    } elseif {[$other is_leaf] && ($inside == ($direction eq "input"))} {
      lappend loads $other
    }
  }
  $connected finish
  return [list $loads $feedthrough]
}

set instances [piece_instances [sta::top_instance] $pieces]
if {[llength $instances] == 0} {
  error "budgets: no instance of any piece in $::env(BUDGET_NETLIST)"
}

# Reset release
#
# The synchronizer's output net reaches every reset pin of the block with no
# buffer, and its driver's delay into that load means nothing. We give the
# driver the load of one piece port instead, so that the release is timed
# as if the top-level distribution took no time.
foreach instance $instances {
  set pin [$instance find_pin $reset_pin]
  if {$pin eq "NULL" || $pin eq ""} {
    continue
  }
  set reset_net [[$pin net] highest_connected_net]
  set_load -subtract_pin_load $::port_load $reset_net
  break
}

sta::find_requireds

if {[info exists reset_net]} {
  set connected [$pin connected_pin_iterator]
  while {[$connected has_next]} {
    set other [$connected next]
    if {[$other is_driver]} {
      puts [format "budgets: reset driver %s rise %.1f ps slew %.1f ps" [get_full_name $other] \
        [get_property $other arrival_max_rise] [get_property $other slew_max]]
    }
  }
  $connected finish
}

# Port times
set table [open $::env(BUDGET_TABLE) w]
foreach instance $instances {
  set module [module_of $instance]
  set name [get_full_name $instance]
  set prefix "$name/"
  set pins [$instance pin_iterator]
  while {[$pins has_next]} {
    set pin [$pins next]
    set port [$pin port_name]
    if {$port eq $clock_pin} {
      continue
    }
    set direction [get_property $pin direction]
    lassign [far_loads $pin $prefix $direction] loads feedthrough
    set times {}
    foreach edge {rise fall} {
      set arrival -INF
      set required INF
      foreach load $loads {
        set load_arrival [get_property $load arrival_max_$edge]
        set load_slack [get_property $load slack_max_$edge]
        if {$load_arrival > $arrival} {
          set arrival $load_arrival
        }
        if {$load_slack < 1e20 && $load_arrival > -1e20} {
          set load_required [expr {$load_arrival + $load_slack}]
          if {$load_required < $required} {
            set required $load_required
          }
        }
      }
      lappend times $arrival $required
    }
    lassign $times arrival_rise required_rise arrival_fall required_fall
    puts $table [list $module $name $port $direction [llength $loads] $feedthrough \
      $arrival_rise $arrival_fall $required_rise $required_fall]
  }
  $pins finish
}
close $table

# Budgets
set splits_file $::env(BUDGET_SPLITS)
puts [exec python3 [file join [file dirname [info script]] budgets.py] $::env(BUDGET_TABLE) \
  $::env(BUDGET_DIR) $splits_file $::clk_period $::env(BUDGET_HEADER) $pieces 2>@1]

array set split_delay {}
set splits [open $splits_file r]
while {[gets $splits line] >= 0} {
  lassign $line module port direction edge value
  set split_delay($module,$port,$edge) $value
}
close $splits

# Cuts
#
# Every piece output starts a path at its split and every piece input ends
# one at its split. The arcs through the loads inside a piece of both are
# broken, so that no path runs on through a piece. A path between two
# pieces, or between a piece and a block port, then has slack only if the
# two budgets and the logic between them fit in the cycle.
proc leaf_pins {pin prefix inside kind} {
  set found {}
  set connected [$pin connected_pin_iterator]
  while {[$connected has_next]} {
    set other [$connected next]
    if {![$other is_leaf] || ![$other is_$kind]} {
      continue
    }
    if {[string equal -length [string length $prefix] $prefix [get_full_name $other]] == $inside} {
      lappend found $other
    }
  }
  $connected finish
  return $found
}

proc check_cuts {label instances report} {
  global split_delay clock_pin
  set starts {}
  set ends {}
  set broken {}
  foreach instance $instances {
    set module [module_of $instance]
    set prefix "[get_full_name $instance]/"
    set pins [$instance pin_iterator]
    while {[$pins has_next]} {
      set pin [$pins next]
      set port [$pin port_name]
      if {$port eq $clock_pin || ![info exists split_delay($module,$port,rise)]} {
        continue
      }
      if {[get_property $pin direction] eq "output"} {
        foreach driver [leaf_pins $pin $prefix 1 driver] {
          foreach edge {rise fall} {
            set_input_delay -$edge -max [expr {$::clk_period - $split_delay($module,$port,$edge)}] \
              -clock clk $driver
          }
          lappend starts $driver
        }
        set inside [leaf_pins $pin $prefix 1 load]
      } else {
        set inside [leaf_pins $pin $prefix 1 load]
        foreach load $inside {
          foreach edge {rise fall} {
            set_output_delay -$edge -max [expr {$::clk_period - $split_delay($module,$port,$edge)}] \
              -clock clk $load
          }
          lappend ends $load
        }
      }
      foreach load $inside {
        set_disable_timing -from [$load port_name] [$load instance]
        lappend broken $load
      }
    }
    $pins finish
  }
  set block_inputs [lsearch -inline -all -not -exact [all_inputs -no_clocks] [get_ports $::reset_port_name]]
  # Paths from block inputs to block outputs cross no piece and are left out.
  set worst INF
  set failing 0
  file delete $report
  foreach {from to} [list [concat $starts $block_inputs] $ends $starts [all_outputs]] {
    if {[llength $from] == 0 || [llength $to] == 0} {
      continue
    }

    # Path ends last only until the next search, so each is read at once.
    set ends_found [find_timing_paths -from $from -to $to -path_delay max -group_path_count 1]
    if {[llength $ends_found] > 0} {
      set worst [expr {min($worst, [[lindex $ends_found 0] slack] * 1e12)}]
    }
    incr failing [llength [find_timing_paths -from $from -to $to -path_delay max \
      -slack_max -0.001 -group_path_count 1000000 -endpoint_path_count 1]]
    report_checks -from $from -to $to -path_delay max -group_path_count 10 \
      -endpoint_path_count 1 -digits 1 >> $report
  }
  puts [format "budgets: cuts of the %s: %d starts, %d ends, worst slack %.1f ps, %d ends failing" \
    $label [llength $starts] [llength $ends] $worst $failing]

  foreach start $starts {
    unset_input_delay -clock clk $start
  }
  foreach end $ends {
    unset_output_delay -clock clk $end
  }
  foreach load $broken {
    unset_disable_timing -from [$load port_name] [$load instance]
  }
}

set layout_instances {}
set unit_instances {}
foreach instance $instances {
  if {[module_of $instance] in $::env(BUDGET_LAYOUT_PIECES)} {
    lappend layout_instances $instance
  }
}
foreach instance $instances {
  if {[module_of $instance] ni $::env(BUDGET_UNITS)} {
    continue
  }
  set nested 0
  foreach other $instances {
    set prefix "[get_full_name $other]/"
    if {[module_of $other] in $::env(BUDGET_UNITS)
        && [string equal -length [string length $prefix] $prefix [get_full_name $instance]]} {
      set nested 1
    }
  }
  if {!$nested} {
    lappend unit_instances $instance
  }
}
set report_dir [file dirname $::env(BUDGET_TABLE)]
check_cuts "layout pieces" $layout_instances $report_dir/cuts_pieces.txt
check_cuts "units" $unit_instances $report_dir/cuts_units.txt
