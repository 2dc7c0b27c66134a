# One clock for the whole engine, 575 MHz.
set clk_period 1739
create_clock -name clk -period $clk_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

# PORT DELAYS
# Partners launch and capture on the same clock. Every port but the clock
# gets a maximum delay of 30% of the period and a minimum of 20 ps for hold.
set data_inputs [delete_from_list [all_inputs] [get_ports clk_i]]
set_input_delay -max [expr {$clk_period * 0.3}] -clock clk $data_inputs
set_input_delay -min 20 -clock clk $data_inputs
set_output_delay -max [expr {$clk_period * 0.3}] -clock clk [all_outputs]
set_output_delay -min 20 -clock clk [all_outputs]

# RESET
# At slx_top the reset enters the synchronizer only, whose first stage is
# asynchronous. A unit gets the synchronized reset, so its reset is timed.
if {[current_design] == "slx_top"} {
  set_false_path -from [get_ports rst_ni]
}
