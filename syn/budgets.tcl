# Port budgets of the layout pieces from the whole block's hierarchical
# netlist at the slow corner, and the checks that they hold

foreach lib $::env(BUDGET_LIBS) {
  read_liberty $lib
}
read_verilog $::env(BUDGET_NETLIST)
set sta_recovery_removal_checks_enabled 1

# One piece alone
#
# A piece's module is linked from the block's netlist (BUDGET_NETLIST holds
# only that module and those below it) and timed under the generated budget
# and the piece branch of syn/constraint.sdc. Every path inside the piece,
# port to port included, must meet its budget.
if {[info exists ::env(BUDGET_CELL)]} {
  link_design [string map {[ \\[ ] \\]} $::env(BUDGET_CELL)]
  read_sdc $::env(SDC_FILE)

  # In the block's netlist every net is still unbuffered and its driver pays
  # for the whole fanout, so the budgets charge an input net's load to the
  # piece that drives it. Here each input net gets the load of one port, as
  # if layout had put a buffer at the port. The tree behind that buffer is
  # what the allowance is for.
  foreach port [all_inputs -no_clocks] {
    set net [get_nets -quiet [get_name $port]]
    if {[llength $net] == 1} {
      set_load -subtract_pin_load $::port_load $net
    }
  }
  set label "$::env(DESIGN_NAME) $::env(BUDGET_INSTANCE)"
  set paths [find_timing_paths -path_delay max -group_path_count 1 -sort_by_slack]
  if {[llength $paths] == 0} {
    puts "budgets: check of $label found no timed path, 0 ends failing"
    exit 0
  }
  set worst [expr {[[lindex $paths 0] slack] * 1e12}]
  set failing [llength [find_timing_paths -path_delay max -slack_max -0.001 \
    -group_path_count 1000000 -endpoint_path_count 1]]
  set report $::env(BUDGET_REPORT)
  report_checks -path_delay max -group_path_count 5 -endpoint_path_count 1 -sort_by_slack \
    -digits 1 -fields {fanout cap slew} > $report
  set text [read [set file [open $report r]]]
  close $file
  regexp {Startpoint: (\S+)} $text -> start
  regexp {Endpoint: (\S+)} $text -> end
  puts [format "budgets: check of %s worst slack %.1f ps from %s to %s, %d ends failing" \
    $label $worst $start $end $failing]
  exit 0
}

link_design $::env(DESIGN_NAME)
read_sdc $::env(SDC_FILE)

set pieces $::env(BUDGET_PIECES)
set clock_pin clk
set reset_pin rst_n
set period $::clk_period
set most_allowance [expr {$period / 10.0}]

# A wire delay far above any real path, so that arrival and required time
# count the cuts along the worst path in whole multiples of it
set cut_weight 1e6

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

# Cut sets
#
# The layout pieces form one set of cuts and the outermost units another.
# Each set is timed on its own, and a module that is in both takes the
# tighter budget of the two.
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

# Piece instance that holds a leaf pin, or nothing at the top
proc region_of {pin} {
  global region_cache piece_names
  if {[$pin is_top_level_port]} {
    return ""
  }
  set parent [[$pin instance] parent]
  set key [get_full_name $parent]
  if {![info exists region_cache($key)]} {
    set region ""
    set walk $parent
    while {$walk ne "NULL" && $walk ne ""} {
      set name [get_full_name $walk]
      if {[info exists piece_names($name)]} {
        set region $name
        break
      }
      set walk [$walk parent]
    }
    set region_cache($key) $region
  }
  return $region_cache($key)
}

# A cut is the net at a piece port, named by its driver. Its crossing arcs
# run from the driver to every load in another piece or at the top.
proc collect_cuts {instances} {
  global region_cache piece_names clock_pin cut_driver cut_loads cut_fanout cut_all_loads
  global cut_ports
  array unset region_cache
  array unset piece_names
  array unset cut_driver
  array unset cut_loads
  array unset cut_fanout
  array unset cut_all_loads
  set cut_ports {}
  foreach instance $instances {
    set piece_names([get_full_name $instance]) 1
  }
  foreach instance $instances {
    set module [module_of $instance]
    set name [get_full_name $instance]
    set pins [$instance pin_iterator]
    while {[$pins has_next]} {
      set pin [$pins next]
      set port [$pin port_name]
      if {$port eq $clock_pin} {
        continue
      }
      set driver ""
      set loads {}
      set connected [$pin connected_pin_iterator]
      while {[$connected has_next]} {
        set other [$connected next]
        if {!([$other is_leaf] || [$other is_top_level_port])} {
          continue
        }
        if {[$other is_driver] && $driver eq ""} {
          set driver $other
        } elseif {[$other is_load]} {
          lappend loads $other
        }
      }
      $connected finish
      set key ""
      if {$driver ne ""} {
        set key [get_full_name $driver]
        if {![info exists cut_driver($key)]} {
          set home [region_of $driver]
          set crossing {}
          foreach load $loads {
            if {[region_of $load] ne $home} {
              lappend crossing $load
            }
          }
          set cut_driver($key) $driver
          set cut_loads($key) $crossing
          set cut_fanout($key) [llength $loads]
          set cut_all_loads($key) $loads
        }
      }
      lappend cut_ports [list $module $name $port [get_property $pin direction] $key]
    }
    $pins finish
  }
}

# Setting one wire delay searches every arc of its driver, so a net with a
# large fanout (the synchronized reset above all) would take hours. Such a
# net keeps no allowance and is budgeted like the others otherwise.
set most_loads 1000

proc set_cut_delays {delays} {
  global cut_driver cut_loads cut_fanout most_loads
  foreach {key delay} $delays {
    if {[llength $cut_loads($key)] > 0 && $cut_fanout($key) <= $most_loads} {
      set_assigned_delay -net -max -from $cut_driver($key) -to $cut_loads($key) $delay
    }
  }
}

# Latest arrival and earliest required time at a driver, rise then fall.
# A block input reads its slack from its loads, because the port itself
# reports a required time of zero when nothing inside needs it.
proc driver_times {driver key} {
  global cut_all_loads
  set times {}
  foreach edge {rise fall} {
    set arrival [get_property $driver arrival_max_$edge]
    if {[$driver is_top_level_port]} {
      set slack INF
      foreach load $cut_all_loads($key) {
        set slack [expr {min($slack, [get_property $load slack_max_$edge])}]
      }
    } else {
      set slack [get_property $driver slack_max_$edge]
    }
    if {$arrival < -1e20 || $slack > 1e20} {
      lappend times $arrival INF
    } else {
      lappend times $arrival [expr {$arrival + $slack}]
    }
  }
  return $times
}

proc finite {value} {
  return [expr {$value > -1e20 && $value < 1e20}]
}

# Allowances of one set of cuts
#
# A cut gets up to a tenth of the period on each side for the buffers and
# wires that layout adds at its port. It is taken from the slack of the
# worst path through the cut, shared among the most cuts any path through
# it crosses, so that no path loses more than its slack.
proc budget_cuts {cut_set label instances table} {
  global cut_driver cut_loads cut_fanout cut_ports cut_weight most_allowance most_loads
  collect_cuts $instances
  set keys [array names cut_driver]
  set arcs 0
  set wide {}
  foreach key $keys {
    incr arcs [llength $cut_loads($key)]
    set before($key) [driver_times $cut_driver($key) $key]
    if {$cut_fanout($key) > $most_loads} {
      lappend wide $key
    }
  }

  set delays {}
  foreach key $keys {
    lappend delays $key $cut_weight
  }
  set_cut_delays $delays
  sta::find_requireds
  set most_cuts 0
  foreach key $keys {
    lassign [driver_times $cut_driver($key) $key] arrival_rise required_rise arrival_fall required_fall
    set ahead 0
    set behind 0
    foreach arrival [list $arrival_rise $arrival_fall] required [list $required_rise $required_fall] {
      if {[finite $arrival]} {
        set ahead [expr {max($ahead, round($arrival / $cut_weight))}]
      }
      if {[finite $required]} {
        set behind [expr {max($behind, round(-$required / $cut_weight))}]
      }
    }
    set cuts [expr {max(1, $ahead + $behind)}]
    set most_cuts [expr {max($most_cuts, $cuts)}]

    lassign $before($key) arrival_rise required_rise arrival_fall required_fall
    set slack INF
    foreach arrival [list $arrival_rise $arrival_fall] required [list $required_rise $required_fall] {
      if {[finite $arrival] && [finite $required]} {
        set slack [expr {min($slack, $required - $arrival)}]
      }
    }
    if {$slack eq "INF" || $key in $wide} {
      set allowance 0.0
    } else {
      set allowance [expr {floor(10 * min($most_allowance, max(0.0, $slack) / (2 * $cuts))) / 10}]
    }
    set cut_count($key) $cuts
    set cut_allowance($key) $allowance
  }

  set delays {}
  foreach key $keys {
    lappend delays $key [expr {2 * $cut_allowance($key)}]
  }
  set_cut_delays $delays
  sta::find_requireds
  foreach key $keys {
    set after($key) [driver_times $cut_driver($key) $key]
  }

  set delays {}
  foreach key $keys {
    lappend delays $key 0
  }
  set_cut_delays $delays

  foreach entry $cut_ports {
    lassign $entry module name port direction key
    if {$key eq ""} {
      set untimed [lrepeat 4 -INF INF]
      puts $table [list $cut_set $module $name $port $direction 0 0 {*}$untimed]
      continue
    }
    puts $table [list $cut_set $module $name $port $direction $cut_allowance($key) \
      $cut_count($key) {*}$before($key) {*}$after($key)]
  }
  puts [format "budgets: cuts of the %s: %d nets, %d arcs, at most %d cuts on a path" \
    $label [llength $keys] $arcs $most_cuts]
  foreach key [lsort $wide] {
    puts [format "budgets: cuts of the %s:   no allowance on %s, %d loads" \
      $label $key $cut_fanout($key)]
  }
}

set table [open $::env(BUDGET_TABLE) w]
budget_cuts pieces "layout pieces" $layout_instances $table
budget_cuts units "units" $unit_instances $table
close $table
sta::find_requireds

# Budgets
set splits_file $::env(BUDGET_SPLITS)
puts [exec python3 [file join [file dirname [info script]] budgets.py] $::env(BUDGET_TABLE) \
  $::env(BUDGET_DIR) $splits_file $period $::env(BUDGET_HEADER) $pieces 2>@1]

array set split_delay {}
set splits [open $splits_file r]
while {[gets $splits line] >= 0} {
  lassign $line module port direction edge value
  set split_delay($module,$port,$edge) $value
}
close $splits

# Cuts
#
# Every piece output starts a path at its budget and every piece input ends
# one at its budget. The arcs through the loads inside a piece of both are
# broken, so that no path runs on through a piece. What is left between a
# start and an end, or between either and a flop or port at the top, is
# the logic of the units' own level, and it must fit between the budgets.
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
  global split_delay clock_pin period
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
            set_input_delay -$edge -max [expr {$period - $split_delay($module,$port,$edge)}] \
              -clock clk $driver
          }
          lappend starts $driver
        }
        set inside [leaf_pins $pin $prefix 1 load]
      } else {
        set inside [leaf_pins $pin $prefix 1 load]
        foreach load $inside {
          foreach edge {rise fall} {
            set_output_delay -$edge -max [expr {$period - $split_delay($module,$port,$edge)}] \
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

  # Paths into piece inputs from anywhere, then paths out of piece outputs
  # to anything. Paths from block inputs to block outputs cross no piece.
  set worst INF
  array set failing_ends {}
  file delete $report
  foreach {option points} [list -to $ends -from $starts] {
    if {[llength $points] == 0} {
      continue
    }

    # Path ends last only until the next search, so each is read at once.
    foreach path [find_timing_paths $option $points -path_delay max -group_path_count 1] {
      set worst [expr {min($worst, [$path slack] * 1e12)}]
    }
    foreach path [find_timing_paths $option $points -path_delay max -slack_max -0.001 \
                    -group_path_count 1000000 -endpoint_path_count 1] {
      set failing_ends([get_full_name [$path pin]]) 1
    }
    report_checks $option $points -path_delay max -group_path_count 10 \
      -endpoint_path_count 1 -digits 1 >> $report
  }
  puts [format "budgets: cuts of the %s: %d starts, %d ends, worst slack %.1f ps, %d ends failing" \
    $label [llength $starts] [llength $ends] $worst [array size failing_ends]]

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

set report_dir [file dirname $::env(BUDGET_TABLE)]
check_cuts "layout pieces" $layout_instances $report_dir/cuts_pieces.txt
check_cuts "units" $unit_instances $report_dir/cuts_units.txt

# Piece modules for the checks of each piece alone
set cells [open $::env(BUDGET_CELLS) w]
foreach instance [lsort -unique [concat $layout_instances $unit_instances]] {
  set cell [string map {\\[ [ \\] ]} [get_name [$instance cell]]]
  puts $cells [list [module_of $instance] $cell [get_full_name $instance]]
}
close $cells
