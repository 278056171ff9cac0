# The store registers its wide write ports straight from the input pins, so after clock tree
# synthesis about 4,000 flops miss hold against the input delay of the constraints by up to 106 ps.
# Their repair needs more buffers than the resizer's default cap of 20 % of the instances.
rename repair_timing_helper repair_timing_capped
proc repair_timing_helper { args } {
  repair_timing_capped {*}$args -max_buffer_percent 80
}
