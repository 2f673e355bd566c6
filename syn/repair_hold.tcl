# Timing repair without a buffer cap

# Let repair insert as many buffers as hold needs
# The flow stops a repair once its buffers pass a fifth of the instances. A unit whose
# inputs go straight into many flops needs more hold buffers than that, because the SDC
# lets an input change 50 ps after the clock edge while the unit's own clock tree reaches
# those flops some 100 to 300 ps later.
if { [llength [info procs repair_timing_helper_capped]] == 0 } {
  rename repair_timing_helper repair_timing_helper_capped
  proc repair_timing_helper { args } {
    repair_timing_helper_capped {*}$args -max_buffer_percent 100
  }
}
