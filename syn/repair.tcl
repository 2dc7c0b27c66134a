# Sourced before clock tree synthesis and global routing.
# Hold repair may add buffers up to 60% of the instances instead of 20%,
# because most unit inputs go straight into FIFO storage, and each of these
# paths needs hold buffers against the 20 ps minimum input delay.
if {[info procs slx_repair_timing] == ""} {
  rename repair_timing slx_repair_timing
  proc repair_timing {args} {
    slx_repair_timing -max_buffer_percent 60 {*}$args
  }
}
