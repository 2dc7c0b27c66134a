# One clock for the whole engine, 575 MHz.
current_design slx_top

set clk_period 1739
create_clock -name clk -period $clk_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

# PORT DELAYS
# Partners launch and capture on the same clock, so every port gets a maximum
# delay of 30% of the period and a minimum of 20 ps for hold.
set io_ports_in [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
set_input_delay -max [expr $clk_period * 0.3] -clock clk $io_ports_in
set_input_delay -min 20 -clock clk $io_ports_in
set_output_delay -max [expr $clk_period * 0.3] -clock clk [all_outputs]
set_output_delay -min 20 -clock clk [all_outputs]

# The reset enters the synchronizer only, whose first stage is asynchronous.
set_false_path -from [get_ports rst_ni]
