// Miter of slx_ctl against a mutated copy, both driven by the same free inputs.
module slx_fv_ctl_miter
  import slx_pkg::*;
  import slx_core_pkg::*;
#(
    parameter  int unsigned W  = 8,
    localparam int unsigned NS = slx_slices(W),
    localparam int unsigned D  = slx_delta_bits(W)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic zeroize_end_i,

    input slx_cmd_e                 cmd_i,
    input logic     [WidthBits-1:0] bitlen_a_i,
    input logic     [WidthBits-1:0] bitlen_b_i,

    input logic [5:0] a_sum_low_i,
    input logic [5:0] a_carry_low_i,
    input logic [5:0] b_sum_low_i,
    input logic [5:0] b_carry_low_i,
    input logic [5:0] u_sum_low_i,
    input logic [5:0] u_carry_low_i,
    input logic [5:0] y_sum_low_i,
    input logic [5:0] y_carry_low_i,
    input logic [2:0] a0_low_i,
    input logic [5:0] b0_low_i,
    input logic       zero_a_i,
    input logic       zero_b_i
);

  logic [1:0][NS-1:0][AbLines-1:0] sel_a, sel_b;
  logic [1:0][NS-1:0][BzLines-1:0] sel_u, sel_y;
  logic [1:0][D-1:0] delta;
  logic [1:0] zero_run;
  logic [1:0] upset;

  // RESET IN THE FIRST CYCLE
  // The job constants have no reset. Both copies load them from the same
  // inputs while the first reset is held.
  logic started_q = 1'b0;

  always @(posedge clk_i) started_q <= 1'b1;

  always @(*) if (!started_q) assume (!rst_ni);

  // ORIGINAL AND MUTANT
  slx_ctl #(
      .W(W)
  ) u_original (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .zeroize_end_i(zeroize_end_i),
      .cmd_i        (cmd_i),
      .bitlen_a_i   (bitlen_a_i),
      .bitlen_b_i   (bitlen_b_i),
      .a_sum_low_i  (a_sum_low_i),
      .a_carry_low_i(a_carry_low_i),
      .b_sum_low_i  (b_sum_low_i),
      .b_carry_low_i(b_carry_low_i),
      .u_sum_low_i  (u_sum_low_i),
      .u_carry_low_i(u_carry_low_i),
      .y_sum_low_i  (y_sum_low_i),
      .y_carry_low_i(y_carry_low_i),
      .a0_low_i     (a0_low_i),
      .b0_low_i     (b0_low_i),
      .zero_a_i     (zero_a_i),
      .zero_b_i     (zero_b_i),
      .sel_a_o      (sel_a[0]),
      .sel_b_o      (sel_b[0]),
      .sel_u_o      (sel_u[0]),
      .sel_y_o      (sel_y[0]),
      .delta_o      (delta[0]),
      .zero_run_o   (zero_run[0]),
      .upset_o      (upset[0])
  );

  slx_ctl_mutant #(
      .W(W)
  ) u_mutant (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .zeroize_end_i(zeroize_end_i),
      .cmd_i        (cmd_i),
      .bitlen_a_i   (bitlen_a_i),
      .bitlen_b_i   (bitlen_b_i),
      .a_sum_low_i  (a_sum_low_i),
      .a_carry_low_i(a_carry_low_i),
      .b_sum_low_i  (b_sum_low_i),
      .b_carry_low_i(b_carry_low_i),
      .u_sum_low_i  (u_sum_low_i),
      .u_carry_low_i(u_carry_low_i),
      .y_sum_low_i  (y_sum_low_i),
      .y_carry_low_i(y_carry_low_i),
      .a0_low_i     (a0_low_i),
      .b0_low_i     (b0_low_i),
      .zero_a_i     (zero_a_i),
      .zero_b_i     (zero_b_i),
      .sel_a_o      (sel_a[1]),
      .sel_b_o      (sel_b[1]),
      .sel_u_o      (sel_u[1]),
      .sel_y_o      (sel_y[1]),
      .delta_o      (delta[1]),
      .zero_run_o   (zero_run[1]),
      .upset_o      (upset[1])
  );

  // OUTPUTS AGREE, reset included
  always @(*) begin
    assert (sel_a[0] == sel_a[1]);
    assert (sel_b[0] == sel_b[1]);
    assert (sel_u[0] == sel_u[1]);
    assert (sel_y[0] == sel_y[1]);
    assert (delta[0] == delta[1]);
    assert (zero_run[0] == zero_run[1]);
    assert (upset[0] == upset[1]);
  end

  // INDUCTION INVARIANTS
  // Every register but the zero-seen flag is shared. A set zero-seen flag
  // implies a hold in flight with the lagged zero flag set, so the zero flag
  // alone already forces the hold.
`define SAME(name) (u_original.name == u_mutant.name)
  always @(*) begin
    if (started_q) begin
      assert (`SAME(op_q) && `SAME(delta_q) && `SAME(kb0_q) && `SAME(neg_vb0_q));
      assert (`SAME(applied_q) && `SAME(zero_before_q) && `SAME(zero_lagged_q));
      assert (`SAME(delta_parity_q) && `SAME(upset_q));
      assert (`SAME(sel_a_q) && `SAME(sel_b_q) && `SAME(sel_u_q) && `SAME(sel_y_q));
      assert (!u_original.zero_seen_q ||
              (u_original.op_q == OpCount'(1) && u_original.zero_lagged_q));
      assert (!u_mutant.zero_seen_q || (u_mutant.op_q == OpCount'(1) && u_mutant.zero_lagged_q));
    end
  end
`undef SAME

endmodule
