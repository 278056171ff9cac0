set platform $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set design $::env(SPT_DESIGN)
set units $::env(SPT_UNITS)

# setup at the slow corner, hold at the fast corner
define_corners WC BC
foreach corner {WC BC} process {SS FF} {
  foreach group {AO_RVT_%s_nldm_211120.lib.gz INVBUF_RVT_%s_nldm_220122.lib.gz
    OA_RVT_%s_nldm_211120.lib.gz SIMPLE_RVT_%s_nldm_211120.lib.gz SEQ_RVT_%s_nldm_220123.lib} {
    read_liberty -corner $corner $platform/asap7sc7p5t_[format $group $process]
  }
  foreach lib [lsort [glob $platform/fakeregfile_*.lib $platform/fakeram7_*.lib]] {
    read_liberty -corner $corner $lib
  }
}

foreach netlist $::env(SPT_NETLISTS) {
  read_verilog $netlist
}
link_design $design
read_sdc $::env(SPT_SDC)

# the reset tree is unbuffered before placement, so only data pins are timed
set sta_recovery_removal_checks_enabled 0

# path objects die with the next search, so each slack is read at once
proc unit_slack {cells delay corner} {
  set worst ""
  foreach path [find_timing_paths -to $cells -path_delay $delay -corner $corner -group_path_count 1] {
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

puts "design $design"
puts "setup WC worst slack [format %.1f [worst_slack -max -corner WC]] ps"
puts "setup WC total negative slack [format %.1f [total_negative_slack -max -corner WC]] ps"
puts "hold BC worst slack [format %.1f [worst_slack -min -corner BC]] ps"
puts "hold BC total negative slack [format %.1f [total_negative_slack -min -corner BC]] ps"

# worst slack of the endpoints inside each unit
puts [format "%-12s %10s %10s %10s" unit cells setup_WC hold_BC]
foreach {unit pattern} $units {
  set cells [get_cells -quiet -hierarchical $pattern]
  if {[llength $cells] == 0} {
    puts "unit $unit has no cells matching $pattern"
    exit 1
  }
  set setup [unit_slack $cells max WC]
  set hold [unit_slack $cells min BC]
  puts [format "%-12s %10d %10s %10s" $unit [llength $cells] $setup $hold]
}

report_checks -path_delay max -corner WC -group_path_count 20 -format end
report_checks -path_delay min -corner BC -group_path_count 20 -format end
report_checks -path_delay max -corner WC -fields {fanout cap slew} -digits 1
report_checks -path_delay min -corner BC -fields {fanout cap slew} -digits 1
