set design $::env(SPT_DESIGN)
set corner $::env(SPT_CORNER)
set model_dir $::env(SPT_MODEL_DIR)
set tolerance $::env(SPT_MODEL_TOLERANCE)

# the model tables are written to 10 fs
set rounding 0.01
source [file dirname [info script]]/sta_libs.tcl
read_platform $corner

read_liberty -corner $corner -max $model_dir/${design}_${corner}_max.lib
read_liberty -corner $corner -min $model_dir/${design}_${corner}_min.lib
read_verilog $model_dir/${design}_wrapper.v
link_design ${design}_wrapper
read_sdc $::env(SPT_SDC)
set sta_recovery_removal_checks_enabled 1

# a model slack above the flat slack is optimistic, and one below it by more than the
# tolerance is needlessly pessimistic
set failed 0
foreach {check property column} {setup slack_max 1 hold slack_min 2} {
  set ports 0
  set failures 0
  set optimistic 0.0
  set pessimistic 0.0
  set table [open $model_dir/${design}_${corner}_ports.txt]
  while {[gets $table line] >= 0} {
    set name [lindex $line 0]
    set flat [lindex $line $column]
    set port [get_ports -quiet $name]
    set model missing
    if {$port ne ""} {
      set model [string toupper [get_property $port $property]]
    }
    incr ports
    if {$flat eq "INF" && $model eq "INF"} {
      continue
    }
    if {$flat eq "INF" || $model eq "INF" || $model eq "missing"
        || $model - $flat > $rounding || $flat - $model > $tolerance} {
      if {$failures < 20} {
        puts "model $check slack at $name is $model ps, flat netlist $flat ps"
      }
      incr failures
      continue
    }
    set optimistic [expr {max($optimistic, $model - $flat)}]
    set pessimistic [expr {max($pessimistic, $flat - $model)}]
  }
  close $table

  puts [format "model check %s %s %s: %d ports, at most %.3f ps optimistic and %.3f ps pessimistic, tolerance %s ps" \
    $design $corner $check $ports $optimistic $pessimistic $tolerance]
  if {$ports == 0 || $failures > 0} {
    puts "model check $check FAIL: $failures ports differ from the flat netlist"
    set failed 1
  }
}
if {$failed} {
  exit 1
}
puts "model check PASS"
