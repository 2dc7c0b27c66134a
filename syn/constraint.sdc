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

# FLOP-DRIVEN INPUTS
# These unit ports are driven straight from a flop of a neighbouring unit in
# slx_top, so nothing reaches them sooner than that flop's clock-to-q. The
# figures are CLK to Q or QN in the ASAP7 RVT FF library at the smallest
# table point (5 ps slew, lowest load). Every other port keeps 20 ps.
set reset_flop_delay 36.5   ;# DFFASRHQNx1_ASAP7_75t_R
set data_flop_delay 46.2    ;# DFFHQx4_ASAP7_75t_R
set reset_flop_inputs [dict create \
  slx_red {sel_a_i sel_b_i sel_u_i sel_y_i} \
  slx_cpa {negate_i zero_data_i double_b_i} \
  slx_chk {port_addr_i power_residue_i sign_i inverse_k_i} \
  slx_ctl {zero_a_i zero_b_i} \
  slx_seq {word_valid_i word_last_i zero_a_i zero_b_i ctl_upset_i cpa_sign_a_i cpa_sign_b_i
    chk_check_done_i chk_check_ok_i chk_port_ok_i chk_inverse_done_i chk_inverse_ok_i
    dbg_halt_i dbg_step_i} \
  slx_dbg {job_i select_i register_i word_i delta_i count_i} \
  slx_cpl {cfg_i res_wr_addr_i res_done_i err_valid_i wr_done_valid_i coal_count_i
    coal_timeout_i} \
  slx_regs {debug_en_i irq_done_i irq_error_i count_done_i count_error_i count_fault_i
    count_rerun_i key_dropped_i} \
  slx_stage {rd_beat_valid_i disp_valid_i} \
  slx_ring {cfg_i abort_req_i bad_pointer_i rd_beat_valid_i cancel_valid_i notice_valid_i
    record_error_valid_i} \
  slx_dma {rd_req_valid_i wr_req_valid_i} \
  slx_key {key_timeout_i stage_req_slot_i stage_req_ctx_i}]
set data_flop_inputs [dict create \
  slx_red {triple_word_a_i triple_word_b_i} \
  slx_cpa {read_word_i const_low_a_i const_low_b_i} \
  slx_ctl {a_sum_low_i a_carry_low_i b_sum_low_i b_carry_low_i u_sum_low_i u_carry_low_i
    y_sum_low_i y_carry_low_i a0_low_i b0_low_i} \
  slx_seq {word_a_i word_b_i} \
  slx_dbg {ab_sum_i ab_carry_i bz_sum_i bz_carry_i} \
  slx_cpl {err_job_i wr_done_i} \
  slx_stage {rd_beat_i disp_job_i} \
  slx_ring {rd_beat_i notice_ctx_i record_error_ctx_i} \
  slx_dma {rd_req_i wr_req_i} \
  slx_key {stage_req_handle_i stage_req_words_i}]
set unit [current_design]
foreach {lists delay} [list $reset_flop_inputs $reset_flop_delay $data_flop_inputs $data_flop_delay] {
  if {[dict exists $lists $unit]} {
    set ports [get_ports [dict get $lists $unit]]
    set_input_delay -min $delay -clock clk -reference_pin $reference $ports
  }
}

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
