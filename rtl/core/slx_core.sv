// Reduction core: sequencer, carry-save state, control, CPA and checker.
`include "slx_assert.svh"

module slx_core
  import slx_pkg::*;
  import slx_core_pkg::*;
#(
    parameter int unsigned W = 1024,
    parameter int unsigned NUM_CTX = 8,
    localparam int unsigned NX = NUM_CTX,
    localparam int unsigned FW = slx_field_words(W),
    localparam int unsigned RA = $clog2(3 * FW)
) (
    input logic clk_i,
    input logic rst_ni,

    output logic          clear_done_o,
    output logic          busy_o,
    output logic          secret_o,
    input  logic [NX-1:0] abort_i,

    // stage side
    input  logic               job_valid_i,
    input  slx_staged_t        job_i,
    output logic               job_take_o,
    output logic               word_start_o,
    input  logic               word_valid_i,
    input  logic        [63:0] word_a_i,
    input  logic        [63:0] word_b_i,
    input  logic               word_last_i,
    output logic               release_o,

    // result slot side
    input  logic                 res_slot_ready_i,
    output logic                 res_wr_valid_o,
    output logic        [RA-1:0] res_wr_addr_o,
    output logic        [  63:0] res_wr_data_o,
    output logic                 res_done_valid_o,
    output slx_result_t          res_done_o,
    input  logic                 res_done_ready_i,

    // debug window
    input  slx_dbg_req_t dbg_req_i,
    output slx_dbg_rsp_t dbg_rsp_o
);

  localparam int unsigned NS = slx_slices(W);
  localparam int unsigned D = slx_delta_bits(W);

  // SEQUENCER
  slx_cmd_e cmd;
  logic [WidthBits-1:0] bitlen_a, bitlen_b;
  logic zero_a, zero_b;
  slx_const_cmd_e const_cmd, triple_cmd;
  logic [63:0] const_word_a, const_word_b, triple_word_a, triple_word_b;
  logic [63:0] const_low_a, const_low_b;

  logic cpa_clear, cpa_fill, cpa_full, cpa_start, cpa_negate, cpa_zero_data, cpa_write;
  logic cpa_push, cpa_push_lane_b, cpa_buffer_zero, cpa_minus_a, cpa_double_b, cpa_modulus_a;
  logic cpa_in_valid, cpa_in_first, cpa_in_last, cpa_in_zero;
  logic cpa_done, cpa_sign_a, cpa_sign_b, cpa_unit;
  slx_pass_e cpa_pass;
  logic [5:0] cpa_bit_shift;
  logic [1:0] cpa_field;
  logic [63:0] cpa_load_a, cpa_load_b;

  logic chk_clear, chk_check_start, chk_sign, chk_check_done, chk_check_ok;
  logic chk_inverse_start, chk_coef_from_cm, chk_inverse_done, chk_inverse_ok;
  logic chk_port_clear, chk_port_ok;
  slx_expect_e [2:0] chk_port_expect;
  logic [2:0] chk_port_required;
  logic [5:0] chk_power_residue;
  logic [1:0] chk_fold_enable;
  slx_residue_e [1:0] chk_fold_target;
  logic [5:0] chk_start_exponent;
  logic [2:0] chk_inverse_k;

  logic [1:0] fold_valid, fold_first, fold_last;
  logic [1:0][63:0] fold_word;
  logic zeroize_end;

  logic zero_run, ctl_upset, dbg_halted;
  logic [  IterBits-1:0] dbg_count;
  logic [DbgJobBits-1:0] dbg_job;

  slx_seq #(
      .W      (W),
      .NUM_CTX(NUM_CTX)
  ) u_seq (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .clear_done_o        (clear_done_o),
      .busy_o              (busy_o),
      .secret_o            (secret_o),
      .zeroize_end_o       (zeroize_end),
      .abort_i             (abort_i),
      .job_valid_i         (job_valid_i),
      .job_i               (job_i),
      .job_take_o          (job_take_o),
      .word_start_o        (word_start_o),
      .word_valid_i        (word_valid_i),
      .word_a_i            (word_a_i),
      .word_b_i            (word_b_i),
      .word_last_i         (word_last_i),
      .release_o           (release_o),
      .res_slot_ready_i    (res_slot_ready_i),
      .res_done_valid_o    (res_done_valid_o),
      .res_done_o          (res_done_o),
      .res_done_ready_i    (res_done_ready_i),
      .cmd_o               (cmd),
      .bitlen_a_o          (bitlen_a),
      .bitlen_b_o          (bitlen_b),
      .zero_a_i            (zero_a),
      .zero_b_i            (zero_b),
      .const_cmd_o         (const_cmd),
      .const_word_a_o      (const_word_a),
      .const_word_b_o      (const_word_b),
      .cpa_clear_o         (cpa_clear),
      .cpa_fill_o          (cpa_fill),
      .cpa_full_i          (cpa_full),
      .cpa_start_o         (cpa_start),
      .cpa_pass_o          (cpa_pass),
      .cpa_negate_o        (cpa_negate),
      .cpa_bit_shift_o     (cpa_bit_shift),
      .cpa_zero_data_o     (cpa_zero_data),
      .cpa_field_o         (cpa_field),
      .cpa_write_o         (cpa_write),
      .cpa_push_o          (cpa_push),
      .cpa_push_lane_b_o   (cpa_push_lane_b),
      .cpa_buffer_zero_o   (cpa_buffer_zero),
      .cpa_minus_a_o       (cpa_minus_a),
      .cpa_double_b_o      (cpa_double_b),
      .cpa_modulus_a_o     (cpa_modulus_a),
      .cpa_in_valid_o      (cpa_in_valid),
      .cpa_in_first_o      (cpa_in_first),
      .cpa_in_last_o       (cpa_in_last),
      .cpa_in_zero_o       (cpa_in_zero),
      .cpa_load_a_o        (cpa_load_a),
      .cpa_load_b_o        (cpa_load_b),
      .cpa_done_i          (cpa_done),
      .cpa_sign_a_i        (cpa_sign_a),
      .cpa_sign_b_i        (cpa_sign_b),
      .cpa_unit_i          (cpa_unit),
      .chk_clear_o         (chk_clear),
      .chk_fold_enable_o   (chk_fold_enable),
      .chk_fold_target_o   (chk_fold_target),
      .chk_start_exponent_o(chk_start_exponent),
      .chk_check_start_o   (chk_check_start),
      .chk_sign_o          (chk_sign),
      .chk_check_done_i    (chk_check_done),
      .chk_check_ok_i      (chk_check_ok),
      .chk_port_clear_o    (chk_port_clear),
      .chk_port_expect_o   (chk_port_expect),
      .chk_port_required_o (chk_port_required),
      .chk_power_residue_o (chk_power_residue),
      .chk_port_ok_i       (chk_port_ok),
      .chk_inverse_start_o (chk_inverse_start),
      .chk_coef_from_cm_o  (chk_coef_from_cm),
      .chk_inverse_k_o     (chk_inverse_k),
      .chk_inverse_done_i  (chk_inverse_done),
      .chk_inverse_ok_i    (chk_inverse_ok),
      .zero_run_i          (zero_run),
      .ctl_upset_i         (ctl_upset),
      .dbg_halt_i          (dbg_req_i.halt),
      .dbg_step_i          (dbg_req_i.step),
      .dbg_step_taken_o    (dbg_rsp_o.step_taken),
      .dbg_halted_o        (dbg_halted),
      .dbg_state_o         (dbg_rsp_o.state),
      .dbg_count_o         (dbg_count),
      .dbg_job_o           (dbg_job)
  );

  // CONTROL
  logic [NS-1:0][AbLines-1:0] sel_a, sel_b;
  logic [NS-1:0][BzLines-1:0] sel_u, sel_y;
  logic [5:0] a_sum_low, a_carry_low, b_sum_low, b_carry_low;
  logic [5:0] u_sum_low, u_carry_low, y_sum_low, y_carry_low;
  logic signed [D-1:0] delta;

  slx_ctl #(
      .W(W)
  ) u_ctl (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .zeroize_end_i(zeroize_end),
      .cmd_i        (cmd),
      .bitlen_a_i   (bitlen_a),
      .bitlen_b_i   (bitlen_b),
      .a_sum_low_i  (a_sum_low),
      .a_carry_low_i(a_carry_low),
      .b_sum_low_i  (b_sum_low),
      .b_carry_low_i(b_carry_low),
      .u_sum_low_i  (u_sum_low),
      .u_carry_low_i(u_carry_low),
      .y_sum_low_i  (y_sum_low),
      .y_carry_low_i(y_carry_low),
      .a0_low_i     (const_low_a[2:0]),
      .b0_low_i     (const_low_b[5:0]),
      .zero_a_i     (zero_a),
      .zero_b_i     (zero_b),
      .sel_a_o      (sel_a),
      .sel_b_o      (sel_b),
      .sel_u_o      (sel_u),
      .sel_y_o      (sel_y),
      .delta_o      (delta),
      .zero_run_o   (zero_run),
      .upset_o      (ctl_upset)
  );

  // STATE
  logic [11:0][63:0] read_word;
  logic [1:0][W+1:0] view_ab_sum, view_ab_carry;
  logic [3:0][W+3:0] view_bz_sum, view_bz_carry;

  slx_red #(
      .W(W)
  ) u_red (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .zeroize_end_i  (zeroize_end),
      .sel_a_i        (sel_a),
      .sel_b_i        (sel_b),
      .sel_u_i        (sel_u),
      .sel_y_i        (sel_y),
      .const_cmd_i    (const_cmd),
      .const_word_a_i (const_word_a),
      .const_word_b_i (const_word_b),
      .triple_cmd_i   (triple_cmd),
      .triple_word_a_i(triple_word_a),
      .triple_word_b_i(triple_word_b),
      .const_low_a_o  (const_low_a),
      .const_low_b_o  (const_low_b),
      .a_sum_low_o    (a_sum_low),
      .a_carry_low_o  (a_carry_low),
      .b_sum_low_o    (b_sum_low),
      .b_carry_low_o  (b_carry_low),
      .u_sum_low_o    (u_sum_low),
      .u_carry_low_o  (u_carry_low),
      .y_sum_low_o    (y_sum_low),
      .y_carry_low_o  (y_carry_low),
      .zero_a_o       (zero_a),
      .zero_b_o       (zero_b),
      .read_word_o    (read_word),
      .view_ab_sum_o  (view_ab_sum),
      .view_ab_carry_o(view_ab_carry),
      .view_bz_sum_o  (view_bz_sum),
      .view_bz_carry_o(view_bz_carry)
  );

  // DEBUG READOUT
  slx_dbg #(
      .W(W)
  ) u_dbg (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .halted_i  (dbg_halted),
      .select_i  (dbg_req_i.select),
      .register_i(dbg_req_i.code),
      .word_i    (dbg_req_i.word),
      .ab_sum_i  (view_ab_sum),
      .ab_carry_i(view_ab_carry),
      .bz_sum_i  (view_bz_sum),
      .bz_carry_i(view_bz_carry),
      .delta_i   (delta),
      .count_i   (dbg_count),
      .job_i     (dbg_job),
      .ready_o   (dbg_rsp_o.ready),
      .data_o    (dbg_rsp_o.data)
  );

  assign dbg_rsp_o.halted = dbg_halted;

  // CPA
  slx_cpa #(
      .W(W)
  ) u_cpa (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (cpa_clear),
      .zeroize_end_i  (zeroize_end),
      .buffer_fill_i  (cpa_fill),
      .buffer_full_o  (cpa_full),
      .start_i        (cpa_start),
      .pass_i         (cpa_pass),
      .negate_i       (cpa_negate),
      .bit_shift_i    (cpa_bit_shift),
      .zero_data_i    (cpa_zero_data),
      .field_i        (cpa_field),
      .write_i        (cpa_write),
      .push_i         (cpa_push),
      .push_lane_b_i  (cpa_push_lane_b),
      .buffer_zero_i  (cpa_buffer_zero),
      .minus_a_i      (cpa_minus_a),
      .double_b_i     (cpa_double_b),
      .modulus_a_i    (cpa_modulus_a),
      .in_valid_i     (cpa_in_valid),
      .in_first_i     (cpa_in_first),
      .in_last_i      (cpa_in_last),
      .in_zero_i      (cpa_in_zero),
      .load_word_a_i  (cpa_load_a),
      .load_word_b_i  (cpa_load_b),
      .read_word_i    (read_word),
      .const_low_a_i  (const_low_a),
      .const_low_b_i  (const_low_b),
      .triple_cmd_o   (triple_cmd),
      .triple_word_a_o(triple_word_a),
      .triple_word_b_o(triple_word_b),
      .res_wr_valid_o (res_wr_valid_o),
      .res_wr_addr_o  (res_wr_addr_o),
      .res_wr_data_o  (res_wr_data_o),
      .done_o         (cpa_done),
      .sign_a_o       (cpa_sign_a),
      .sign_b_o       (cpa_sign_b),
      .unit_o         (cpa_unit),
      .fold_valid_o   (fold_valid),
      .fold_first_o   (fold_first),
      .fold_last_o    (fold_last),
      .fold_word_o    (fold_word)
  );

  // CHECKER
  slx_chk #(
      .W(W)
  ) u_chk (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clear_i         (chk_clear),
      .zeroize_end_i   (zeroize_end),
      .fold_valid_i    (fold_valid),
      .fold_first_i    (fold_first),
      .fold_last_i     (fold_last),
      .fold_word_i     (fold_word),
      .fold_enable_i   (chk_fold_enable),
      .fold_target_i   (chk_fold_target),
      .start_exponent_i(chk_start_exponent),
      .port_clear_i    (chk_port_clear),
      .port_valid_i    (res_wr_valid_o),
      .port_addr_i     (res_wr_addr_o),
      .port_data_i     (res_wr_data_o),
      .port_expect_i   (chk_port_expect),
      .port_required_i (chk_port_required),
      .power_residue_i (chk_power_residue),
      .port_ok_o       (chk_port_ok),
      .check_start_i   (chk_check_start),
      .sign_i          (chk_sign),
      .check_done_o    (chk_check_done),
      .check_ok_o      (chk_check_ok),
      .inverse_start_i (chk_inverse_start),
      .coef_from_cm_i  (chk_coef_from_cm),
      .modulus_a_i     (cpa_modulus_a),
      .inverse_k_i     (chk_inverse_k),
      .inverse_done_o  (chk_inverse_done),
      .inverse_ok_o    (chk_inverse_ok)
  );

  // ASSERTIONS
  `SLX_ASSERT_HANDSHAKE(ResultHandshake, res_done_valid_o, res_done_ready_i, res_done_o, clk_i,
                        rst_ni)
  `SLX_ASSERT_KNOWN(BusyKnown, busy_o, clk_i, rst_ni)
  `SLX_ASSERT_KNOWN(WriteValidKnown, res_wr_valid_o, clk_i, rst_ni)
  `SLX_ASSERT(TakeNeedsValid, !job_take_o || job_valid_i, clk_i, rst_ni)

  // ZEROIZATION
  // Each unit lists its own cleared registers. The summary takes those lists
  // and the sequencer's iteration counters through the hierarchy, so it is
  // left out wherever the concurrent assertions are, synthesis included.
`ifndef SLX_CONCURRENT_OFF
  logic units_cleared;

  assign units_cleared = u_red.state_cleared && u_ctl.state_cleared && u_cpa.state_cleared &&
      u_cpa.u_lane_a.state_cleared && u_cpa.u_lane_b.state_cleared && u_chk.state_cleared &&
      u_seq.count1_q == '0 && u_seq.count2_q == '0 && u_seq.iter1_q == '0 &&
      u_seq.iter2_q == '0 && !u_seq.zero1_q && !u_seq.zero2_q;

  `SLX_ASSERT(Zeroized, zeroize_end |=> units_cleared, clk_i, rst_ni)
`endif

endmodule
