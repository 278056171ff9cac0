# setup timing of a synthesized netlist at the slow corner, before placement
set platform $::env(FLOW_HOME)/platforms/asap7
set results $::env(SPT_RESULTS)
foreach lib [concat [glob $platform/lib/NLDM/*RVT_SS*] [glob $platform/lib/NLDM/fake*.lib]] {
  read_liberty $lib
}
read_verilog $results/1_2_yosys.v
link_design $::env(SPT_DESIGN)
read_sdc $results/1_synth.sdc
report_wns
report_tns
report_checks -path_delay max -group_path_count 5 -format end
report_checks -path_delay max -digits 1
