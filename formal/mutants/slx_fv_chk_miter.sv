// Miter of slx_chk against a mutated copy, both driven by the same free inputs.
module slx_fv_chk_miter
  import slx_core_pkg::*;
#(
    parameter  int unsigned W  = 64,
    localparam int unsigned FW = slx_field_words(W),
    localparam int unsigned RA = $clog2(3 * FW)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,
    input logic [3:0] rare_i,
    input logic zeroize_end_i,

    input logic         [1:0]       fold_valid_i,
    input logic         [1:0]       fold_first_i,
    input logic         [1:0]       fold_last_i,
    input logic         [1:0][63:0] fold_word_i,
    input logic         [1:0]       fold_enable_i,
    input slx_residue_e [1:0]       fold_target_i,
    input logic         [5:0]       start_exponent_i,

    input logic                 port_clear_i,
    input logic                 port_valid_i,
    input logic        [RA-1:0] port_addr_i,
    input logic        [  63:0] port_data_i,
    input slx_expect_e [   2:0] port_expect_i,
    input logic        [   2:0] port_required_i,
    input logic        [   5:0] power_residue_i,

    input logic       check_start_i,
    input logic       sign_i,
    input logic       inverse_start_i,
    input logic       coef_from_cm_i,
    input logic       modulus_a_i,
    input logic [2:0] inverse_k_i
);

  logic [1:0] port_ok, check_done, check_ok, inverse_done, inverse_ok;

  // RESET AND CLEAR IN THE FIRST CYCLE
  // The residue registers have no reset. The core clears them in its sweep
  // after every reset, so both copies start from the same state.
  logic started_q = 1'b0;
  logic reset_n, clear;

  always @(posedge clk_i) started_q <= 1'b1;

  // Later resets and clears pass only while rare_i is all ones. Every input
  // sequence still reaches the copies, but the random simulation of the
  // prover then runs for many cycles between clears. That separates the
  // registers before the solver is called and saves most of its work.
  assign reset_n = started_q && (rst_ni || !(&rare_i));
  assign clear   = !started_q || (clear_i && &rare_i);

  // ORIGINAL AND MUTANT
  slx_chk #(
      .W(W)
  ) u_original (
      .clk_i           (clk_i),
      .rst_ni          (reset_n),
      .clear_i         (clear),
      .zeroize_end_i   (zeroize_end_i),
      .fold_valid_i    (fold_valid_i),
      .fold_first_i    (fold_first_i),
      .fold_last_i     (fold_last_i),
      .fold_word_i     (fold_word_i),
      .fold_enable_i   (fold_enable_i),
      .fold_target_i   (fold_target_i),
      .start_exponent_i(start_exponent_i),
      .port_clear_i    (port_clear_i),
      .port_valid_i    (port_valid_i),
      .port_addr_i     (port_addr_i),
      .port_data_i     (port_data_i),
      .port_expect_i   (port_expect_i),
      .port_required_i (port_required_i),
      .power_residue_i (power_residue_i),
      .port_ok_o       (port_ok[0]),
      .check_start_i   (check_start_i),
      .sign_i          (sign_i),
      .check_done_o    (check_done[0]),
      .check_ok_o      (check_ok[0]),
      .inverse_start_i (inverse_start_i),
      .coef_from_cm_i  (coef_from_cm_i),
      .modulus_a_i     (modulus_a_i),
      .inverse_k_i     (inverse_k_i),
      .inverse_done_o  (inverse_done[0]),
      .inverse_ok_o    (inverse_ok[0])
  );

  slx_chk_mutant #(
      .W(W)
  ) u_mutant (
      .clk_i           (clk_i),
      .rst_ni          (reset_n),
      .clear_i         (clear),
      .zeroize_end_i   (zeroize_end_i),
      .fold_valid_i    (fold_valid_i),
      .fold_first_i    (fold_first_i),
      .fold_last_i     (fold_last_i),
      .fold_word_i     (fold_word_i),
      .fold_enable_i   (fold_enable_i),
      .fold_target_i   (fold_target_i),
      .start_exponent_i(start_exponent_i),
      .port_clear_i    (port_clear_i),
      .port_valid_i    (port_valid_i),
      .port_addr_i     (port_addr_i),
      .port_data_i     (port_data_i),
      .port_expect_i   (port_expect_i),
      .port_required_i (port_required_i),
      .power_residue_i (power_residue_i),
      .port_ok_o       (port_ok[1]),
      .check_start_i   (check_start_i),
      .sign_i          (sign_i),
      .check_done_o    (check_done[1]),
      .check_ok_o      (check_ok[1]),
      .inverse_start_i (inverse_start_i),
      .coef_from_cm_i  (coef_from_cm_i),
      .modulus_a_i     (modulus_a_i),
      .inverse_k_i     (inverse_k_i),
      .inverse_done_o  (inverse_done[1]),
      .inverse_ok_o    (inverse_ok[1])
  );

  // OUTPUTS AGREE, reset included
  always @(*) begin
    assert (port_ok[0] == port_ok[1]);
    assert (check_done[0] == check_done[1]);
    assert (check_ok[0] == check_ok[1]);
    assert (inverse_done[0] == inverse_done[1]);
    assert (inverse_ok[0] == inverse_ok[1]);
  end

  // INDUCTION INVARIANTS
  // The resolver registers of the two copies may differ only where the check
  // sequence reloads them before they are read.
`define SAME(name) (u_original.name == u_mutant.name)
  logic same_control, same_fold, same_product, same_stage1, same_resolved;
  logic [2:0] state;
  logic [3:0] step;
  logic [2:0] wait_count;

  assign state = u_original.state_q;
  assign step = u_original.step_q;
  assign wait_count = u_original.wait_q;
  assign same_control = `SAME(state_q) && `SAME(step_q) && `SAME(wait_q) && `SAME(sign_q) &&
      `SAME(done_q) && `SAME(ok_q) && `SAME(inverse_done_q) && `SAME(inverse_ok_q);
  assign same_fold = `SAME(res_sum_q) && `SAME(res_carry_q) && `SAME(exponent_q) &&
      `SAME(port_sum_q) && `SAME(port_carry_q) && `SAME(written_q) && `SAME(port_error_q) &&
      `SAME(g_sum_q) && `SAME(g_carry_q) && `SAME(expect_q) && `SAME(port_ok_q);
  assign same_product = `SAME(binary_q) && `SAME(digits_u_q) && `SAME(digits_m_q) &&
      `SAME(times_a0_q) && `SAME(times_b0_q) && `SAME(product_sum_q) && `SAME(product_carry_q) &&
      `SAME(coef_sum_q) && `SAME(coef_carry_q) && `SAME(mod_sum_q) && `SAME(mod_carry_q);
  assign same_stage1 = `SAME(resolve_valid1_q) && `SAME(low0_q) && `SAME(low1_q) &&
      `SAME(high0_q) && `SAME(high1_q);
  assign same_resolved = `SAME(resolved_q);

  always @(*) begin
    if (started_q) begin
      assert (same_control);
      assert (same_fold);
      assert (same_product);
      assert (state != 3'd1 || (step <= 4'd6 && wait_count == 3'd0));
      assert (state != 3'd2 || wait_count == 3'd0);
      assert (state != 3'd3 || wait_count <= 3'd1);
      assert (state != 3'd4 || wait_count <= 3'd2);
      if ((state == 3'd1 && step >= 4'd1 && step <= 4'd5) || (state == 3'd4 && wait_count == 3'd1))
        assert (u_original.resolve_valid1_q);
      if ((state == 3'd1 && step >= 4'd1) || state == 3'd2 || (state == 3'd3 && wait_count == 3'd0) ||
          (state == 3'd4 && wait_count >= 3'd1))
        assert (same_stage1);
      if ((state == 3'd1 && step >= 4'd2) || state == 3'd2 || state == 3'd3 ||
          (state == 3'd4 && wait_count == 3'd2))
        assert (same_resolved);
    end
  end
`undef SAME

endmodule
