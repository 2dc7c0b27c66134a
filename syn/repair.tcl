# Sourced before clock tree synthesis and global routing.
# Hold repair may add buffers up to 60% of the instances instead of 20%,
# because most unit inputs go straight into FIFO storage, and each of these
# paths needs hold buffers against the 20 ps minimum input delay.
#
# Hold at the register-file macros is repaired against 30 ps more clock
# uncertainty than the SDC gives (50 ps), because in slx_cpl the routed leaf
# net to the macro clock pins added 25 ps of clock delay that the global-route
# estimate did not show. A pin uncertainty replaces the clock's own, so it is
# set to the sum, and it is removed after each repair so that the written
# constraints and the signoff figures keep the SDC as it is.
set ::slx_macro_clock_pins {*/wclk */rclk}
set ::slx_macro_hold_uncertainty 80

if {[info procs slx_repair_timing] == ""} {
  rename repair_timing slx_repair_timing
  proc repair_timing {args} {
    set macro_clocks [get_pins -quiet $::slx_macro_clock_pins]
    if {[llength $macro_clocks] > 0} {
      set_clock_uncertainty -hold $::slx_macro_hold_uncertainty $macro_clocks
    }
    slx_repair_timing -max_buffer_percent 60 {*}$args
    if {[llength $macro_clocks] > 0} {
      unset_clock_uncertainty -hold $macro_clocks
    }
  }
}
