set platform $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set corner_process {WC SS BC FF}

# the platform's RVT cells and macros at each corner in $corners
proc read_platform {corners} {
  global platform corner_process
  define_corners {*}$corners
  foreach corner $corners {
    set process [dict get $corner_process $corner]
    foreach group {AO_RVT_%s_nldm_211120.lib.gz INVBUF_RVT_%s_nldm_220122.lib.gz
      OA_RVT_%s_nldm_211120.lib.gz SIMPLE_RVT_%s_nldm_211120.lib.gz SEQ_RVT_%s_nldm_220123.lib} {
      read_liberty -corner $corner $platform/asap7sc7p5t_[format $group $process]
    }
    foreach lib [lsort [glob $platform/fakeregfile_*.lib $platform/fakeram7_*.lib]] {
      read_liberty -corner $corner $lib
    }
  }
}
