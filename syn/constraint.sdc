# One clock for the whole engine, 575 MHz.
set clk_period 1739
create_clock -name clk -period $clk_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

# PORT DELAYS
# Partners launch and capture on the same clock. Every port but the clock
# gets a maximum delay of 30% of the period and a minimum of 20 ps for hold.
# Input delays are taken from a clock pin inside the block, because the
# partner flop sits on the same balanced clock tree. Taken from the clock
# port, hold repair buffered every input by the full tree latency.
set data_inputs [delete_from_list [all_inputs] [get_ports clk_i]]
set reference [lindex [all_registers -edge_triggered -clock_pins] 0]
set_input_delay -max [expr {$clk_period * 0.3}] -clock clk -reference_pin $reference $data_inputs
set_input_delay -min 20 -clock clk -reference_pin $reference $data_inputs
set_output_delay -max [expr {$clk_period * 0.3}] -clock clk [all_outputs]
set_output_delay -min 20 -clock clk [all_outputs]

# RESET
# At slx_top the reset enters the synchronizer only, whose first stage is
# asynchronous. A unit gets the synchronized reset through the top-level
# reset tree, so it is timed and never arrives sooner than a clock-to-q and
# four buffers (100 ps).
if {[current_design] == "slx_top"} {
  set_false_path -from [get_ports rst_ni]
} else {
  set_input_delay -min 100 -clock clk -reference_pin $reference [get_ports rst_ni]
}
