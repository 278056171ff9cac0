set design $::env(SPT_DESIGN)
set corner $::env(SPT_CORNER)
set model_dir $::env(SPT_MODEL_DIR)
set tolerance $::env(SPT_MODEL_TOLERANCE)
source [file dirname [info script]]/sta_libs.tcl
read_platform $corner

read_liberty -corner $corner $model_dir/${design}_$corner.lib
read_verilog $model_dir/${design}_wrapper.v
link_design ${design}_wrapper
read_sdc $::env(SPT_SDC)

# setup is used from the slow-corner model and hold from the fast-corner model
set check [dict get {WC setup BC hold} $corner]
set property [dict get {setup slack_max hold slack_min} $check]
set column [dict get {setup 1 hold 2} $check]

set ports 0
set failures 0
set largest 0.0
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
      || abs($model - $flat) > $tolerance} {
    if {$failures < 20} {
      puts "model $check slack at $name is $model ps, flat netlist $flat ps"
    }
    incr failures
    continue
  }
  set largest [expr {max($largest, abs($model - $flat))}]
}
close $table

puts [format "model check %s %s %s: %d ports, largest difference %.2f ps, tolerance %s ps" \
  $design $corner $check $ports $largest $tolerance]
if {$ports == 0 || $failures > 0} {
  puts "model check FAIL: $failures ports differ from the flat netlist"
  exit 1
}
puts "model check PASS"
