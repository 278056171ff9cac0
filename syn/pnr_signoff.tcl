set signoff_file [open $::env(REPORTS_DIR)/6_signoff.rpt w]
set sta_recovery_removal_checks_enabled 1

# worst slack per corner
foreach {corner delay} {WC max BC min WC min BC max} {
  set path_ends [find_timing_paths -path_delay $delay -scenes $corner -group_path_count 1 \
    -sort_by_slack]
  if { [llength $path_ends] == 0 } {
    puts $signoff_file "slack $corner $delay none"
  } else {
    set slack [[lindex $path_ends 0] slack]
    puts $signoff_file [format "slack %s %s %.2f" $corner $delay [sta::time_sta_ui $slack]]
  }
}

# worst recovery and removal slack per corner, from the buffered reset tree
foreach {check corner delay} {recovery WC max recovery BC max removal WC min removal BC min} {
  set path_ends [find_timing_paths -path_delay $delay -scenes $corner -path_group asynchronous \
    -group_path_count 1 -sort_by_slack]
  if { [llength $path_ends] == 0 } {
    puts $signoff_file "$check $corner none"
  } else {
    set slack [[lindex $path_ends 0] slack]
    puts $signoff_file [format "%s %s %.2f" $check $corner [sta::time_sta_ui $slack]]
  }
}

puts $signoff_file "reset_ports [llength [get_ports -quiet rst_n]]"

# cells, macros and their area
set block [ord::get_db_block]
set units [expr { double([$block getDbUnitsPerMicron]) }]
set cells 0
set cell_area 0.0
set macros 0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr { [$master getWidth] * [$master getHeight] / $units / $units }]
  switch -glob -- [$master getType] {
    BLOCK* {
      incr macros
      set macro_area [expr { $macro_area + $area }]
    }
    CORE_SPACER - CORE_WELLTAP - ENDCAP* {}
    CORE* {
      incr cells
      set cell_area [expr { $cell_area + $area }]
    }
  }
}
puts $signoff_file "cells $cells"
puts $signoff_file [format "cell_area %.1f" $cell_area]
puts $signoff_file "macros $macros"
puts $signoff_file [format "macro_area %.1f" $macro_area]

# signal nets with two or more pins and no wire
set unrouted 0
foreach net [$block getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $pins >= 2 && [$net getWire] eq "NULL" } {
    incr unrouted
  }
}
puts $signoff_file "unrouted $unrouted"

close $signoff_file
