# Every input of the store is registered or written into a macro straight from its pin, and the
# clock tree is longer than the minimum input delay at the fast corner. After clock tree synthesis
# about 2,700 endpoints miss hold, and their repair needs more buffers than the resizer's default
# cap of 20 % of the instances.
rename repair_timing_helper repair_timing_capped
proc repair_timing_helper { args } {
  repair_timing_capped {*}$args -max_buffer_percent 80
}
