set design $::env(SPT_DESIGN)
set corner $::env(SPT_CORNER)
set model_dir $::env(SPT_MODEL_DIR)
source [file dirname [info script]]/sta_libs.tcl
read_platform $corner

foreach netlist $::env(SPT_NETLISTS) {
  read_verilog $netlist
}
link_design $design
read_sdc $::env(SPT_SDC)

# the reset port is constrained like a data input, so recovery and removal enter the model as its
# setup and hold
set sta_recovery_removal_checks_enabled 1

set model $model_dir/${design}_$corner
write_timing_model -scene $corner -library_name ${design}_$corner -cell_name $design $model.raw

# path objects die with the next search, so each delay is read at once
proc arrival {point} {
  return [get_property $point arrival]
}

proc clocked_delay {port edge delay} {
  foreach path [find_timing_paths -${edge}_to $port -path_delay $delay] {
    if {![get_property [get_property $path startpoint] is_port]} {
      return [arrival [lindex [get_property $path points] end]]
    }
  }
  return ""
}

proc through_delay {input port edge delay} {
  foreach path [find_timing_paths -from $input -${edge}_to $port -path_delay $delay] {
    set points [get_property $path points]
    return [expr {[arrival [lindex $points end]] - [arrival [lindex $points 0]]}]
  }
  return ""
}

# flat slack at every data port
set table [open $model_dir/${design}_${corner}_ports.txt w]
foreach port [concat [all_inputs -no_clocks] [all_outputs]] {
  set name [get_full_name $port]
  set slack "INF INF"

  # a port with nothing on its net reports its own delay as slack, but has no path
  set net [get_nets -quiet $name]
  if {$net ne "" && [llength [get_pins -quiet -of_objects $net]] > 0} {
    set slack "[get_property $port slack_max] [get_property $port slack_min]"
  }
  puts $table "$name $slack"
}
close $table

# The input delays are moved out of reach, so that the worst path to an output is a clocked one
# even where an input port also drives it. The offset stays small because arrivals are single
# precision.
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max -1e4 $data_inputs
set_input_delay -clock clk -min 1e4 $data_inputs

# longest less shortest delay of each output arc of the model
set spreads [dict create]
set unmeasured 0
set raw [open $model.raw]
set pin ""
while {[gets $raw line] >= 0} {
  if {[regexp {^\s*pin\("([^"]+)"\)} $line -> pin]} {
  } elseif {[regexp {^\s*related_pin\s*:\s*"([^"]+)"} $line -> related]} {
  } elseif {[regexp {^\s*timing_type\s*:\s*(\w+)} $line -> type]
            && $type in {rising_edge combinational}} {
    set port [get_ports $pin]
    foreach edge {rise fall} {
      if {$type eq "rising_edge"} {
        set longest [clocked_delay $port $edge max]
        set shortest [clocked_delay $port $edge min]
      } else {
        set longest [through_delay [get_ports $related] $port $edge max]
        set shortest [through_delay [get_ports $related] $port $edge min]
      }
      if {$longest ne "" && $shortest ne ""} {
        dict set spreads $pin $related $edge [expr {$longest - $shortest}]
      } else {
        puts "no $edge path for the arc from $related to $pin"
        incr unmeasured
      }
    }
  }
}
close $raw
if {$unmeasured > 0} {
  puts "model of $design at $corner: $unmeasured output arcs have no measured spread"
  exit 1
}

# The model gives each output only its longest clock-to-output delay, which is optimistic for
# hold. The hold model has its delay tables lowered by the spread so that they give the shortest
# delay instead, and the setup model keeps them.
set raw [open $model.raw]
set setup_model [open ${model}_max.lib w]
set hold_model [open ${model}_min.lib w]
set pin ""
set related ""
set edge ""
while {[gets $raw line] >= 0} {
  if {[regexp {^(\s*library\s*\()([^)]*)(\).*)$} $line -> head name tail]} {
    puts $setup_model "$head${name}_max$tail"
    puts $hold_model "$head${name}_min$tail"
    continue
  }
  puts $setup_model $line
  if {[regexp {^\s*pin\("([^"]+)"\)} $line -> pin]} {
    set edge ""
  } elseif {[regexp {^\s*related_pin\s*:\s*"([^"]+)"} $line -> related]} {
    set edge ""
  } elseif {[regexp {^\s*cell_(rise|fall)\(} $line -> edge]} {
  } elseif {[regexp {^\s*(rise|fall)_transition\(} $line]} {
    set edge ""
  }
  if {$edge ne "" && [dict exists $spreads $pin $related $edge]
      && [regexp {^(\s*values\(")([^"]*)("\);.*)$} $line -> head values tail]} {
    set spread [dict get $spreads $pin $related $edge]
    set lowered {}
    foreach value [split $values ,] {
      lappend lowered [format %.5f [expr {[string trim $value] - $spread}]]
    }
    set line "$head[join $lowered ,]$tail"
  }
  puts $hold_model $line
}
close $raw
close $setup_model
close $hold_model
file delete $model.raw

# a wrapper that links the model under the same port names
set widths [dict create]
set directions [dict create]
foreach port [get_ports *] {
  set name [get_full_name $port]
  set width 0
  if {[regexp {^(.*)\[(\d+)\]$} $name -> name bit]} {
    set width [expr {$bit + 1}]
  }
  if {![dict exists $widths $name] || [dict get $widths $name] < $width} {
    dict set widths $name $width
  }
  dict set directions $name [get_property $port direction]
}
set wrapper [open $model_dir/${design}_wrapper.v w]
puts $wrapper "module ${design}_wrapper ([join [dict keys $widths] {, }]);"
set connections {}
dict for {name width} $widths {
  set range [expr {$width > 0 ? "\[[expr {$width - 1}]:0\] " : ""}]
  puts $wrapper "  [dict get $directions $name] $range$name;"
  lappend connections ".$name\($name\)"
}
puts $wrapper "  $design u_model ([join $connections {, }]);"
puts $wrapper "endmodule"
close $wrapper
puts "models of $design at $corner written to ${model}_max.lib and ${model}_min.lib"
