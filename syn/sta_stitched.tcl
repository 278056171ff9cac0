set design $::env(SPT_DESIGN)
set units $::env(SPT_UNITS)
source [file dirname [info script]]/sta_libs.tcl
read_platform {WC BC}

# timing models of the black-box units, one for setup and one for hold at each corner
foreach {corner delay model} $::env(SPT_MODELS) {
  read_liberty -corner $corner -$delay $model
}

foreach netlist $::env(SPT_NETLISTS) {
  read_verilog $netlist
}
link_design $design
read_sdc $::env(SPT_SDC)

# Each unit's reset copy drives several thousand pins from one flop until the layout flow buffers
# the unit's tree, which puts hundreds of nanoseconds on the paths that it gates. These trees are made
# ideal here (no delay and no slew through their buffers and inverters), as the clock is, and the
# net from the synchronizer to the copies is timed as it stands.
set sta_recovery_removal_checks_enabled 1
proc ideal_tree {driver} {
  foreach corner {WC BC} {
    set_assigned_transition -scene $corner 0 $driver
  }
  set net [get_nets -of_objects $driver]
  foreach load [get_pins -quiet -of_objects $net -filter "direction == input"] {
    set cell [get_cells -of_objects $load]
    if {[regexp {^(BUF|INV)x} [get_property $cell ref_name]]} {
      set output [get_pins -of_objects $cell -filter "direction == output"]
      foreach corner {WC BC} {
        set_assigned_delay -scene $corner -cell -from $load -to $output 0
      }
      ideal_tree $output
    }
  }
}

foreach pattern $::env(SPT_RESET_FLOPS) {
  set flops [get_cells -quiet -hierarchical $pattern]
  if {[llength $flops] == 0} {
    puts "no reset copy flop matches $pattern"
    exit 1
  }
  foreach flop $flops {
    ideal_tree [get_pins -of_objects $flop -filter "direction == output"]
  }
}

set checks {setup WC max hold WC min setup BC max hold BC min}

# path objects die with the next search, so each slack is read at once
proc unit_slack {cells delay corner} {
  set worst ""
  foreach path [find_timing_paths -to $cells -path_delay $delay -scenes $corner -group_path_count 1] {
    set slack [get_property $path slack]
    if {$worst eq "" || $slack < $worst} {
      set worst $slack
    }
  }
  if {$worst eq ""} {
    return "unconstrained"
  }
  return [format %.1f $worst]
}

# worst slack and endpoint of each check, which make sta parses
puts "design $design"
foreach {check corner delay} $checks {
  set worst ""
  foreach path [find_timing_paths -path_delay $delay -scenes $corner -group_path_count 1] {
    set slack [get_property $path slack]
    if {$worst eq "" || $slack < $worst} {
      set worst $slack
      set endpoint [get_full_name [get_property $path endpoint]]
    }
  }
  if {$worst eq ""} {
    puts "$check $corner worst slack none"
  } else {
    puts [format "%s %s worst slack %.1f ps at %s" $check $corner $worst $endpoint]
  }
  puts [format "%s %s total negative slack %.1f ps" $check $corner \
    [total_negative_slack -$delay -scene $corner]]
}

# worst recovery and removal slack of each corner, which make sta also parses
foreach {check corner delay} {recovery WC max removal WC min recovery BC max removal BC min} {
  set worst ""
  foreach path [find_timing_paths -path_delay $delay -scenes $corner -path_group asynchronous \
    -group_path_count 1] {
    set worst [get_property $path slack]
    set endpoint [get_full_name [get_property $path endpoint]]
  }
  if {$worst eq ""} {
    puts "$check $corner worst slack none"
  } else {
    puts [format "%s %s worst slack %.1f ps at %s" $check $corner $worst $endpoint]
  }
}
if {[llength [get_ports -quiet rst_n]] == 0} {
  puts "no reset port"
}

# cells, liberty area and worst endpoint slack of each unit
set areas [dict create]
proc unit_area {cells} {
  global areas
  set total 0.0
  foreach cell $cells {
    set ref [get_property $cell ref_name]
    if {![dict exists $areas $ref]} {
      dict set areas $ref [get_property [get_property $cell liberty_cell] area]
    }
    set total [expr {$total + [dict get $areas $ref]}]
  }
  return $total
}

set covered [dict create]
puts [format "%-12s %10s %12s %10s %10s %10s %10s" unit cells area_um2 setup_WC hold_WC setup_BC \
  hold_BC]
proc unit_row {unit cells} {
  global checks
  set row [format "%-12s %10d %12.1f" $unit [llength $cells] [unit_area $cells]]
  foreach {check corner delay} $checks {
    append row [format " %10s" [unit_slack $cells $delay $corner]]
  }
  puts $row
}
foreach {unit pattern} $units {
  set cells [get_cells -quiet -hierarchical $pattern]
  if {[llength $cells] == 0} {
    puts "unit $unit has no cells matching $pattern"
    exit 1
  }
  foreach cell $cells {
    dict set covered [get_full_name $cell] 1
  }
  unit_row $unit $cells
}

# registers and macros of no unit in the table (all_registers counts the macros)
set other {}
foreach cell [all_registers -cells] {
  if {![dict exists $covered [get_full_name $cell]]} {
    lappend other $cell
  }
}
if {[llength $other] > 0} {
  unit_row other $other
}

foreach {check corner delay} $checks {
  puts "$check $corner worst endpoints"
  report_checks -path_delay $delay -scenes $corner -group_path_count 20 -format end
}
foreach {check corner delay} $checks {
  puts "$check $corner worst path"
  report_checks -path_delay $delay -scenes $corner -fields {fanout cap slew} -digits 1
}

# worst setup and hold path into each unit, over both corners
foreach {unit pattern} $units {
  set cells [get_cells -quiet -hierarchical $pattern]
  puts "unit $unit worst setup path"
  report_checks -to $cells -path_delay max -fields {fanout cap slew} -digits 1
  puts "unit $unit worst hold path"
  report_checks -to $cells -path_delay min -fields {fanout cap slew} -digits 1
}
