// Simulation monitor of the Bezout identities and bounds in exact arithmetic.
`include "slx_assert.svh"

module slx_bound_check #(
    parameter  int unsigned W  = 8,
    localparam int unsigned NA = W + 2,
    localparam int unsigned NB = W + 4
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 active_i,
    input logic [W-1:0]         a0_i,
    input logic [W-1:0]         b0_i,
    input logic [  1:0][NA-1:0] ab_sum_i,
    input logic [  1:0][NA-1:0] ab_carry_i,
    input logic [  3:0][NB-1:0] bz_sum_i,
    input logic [  3:0][NB-1:0] bz_carry_i
);

  localparam int unsigned X = 2 * W + 16;

  logic signed [X-1:0] a, b, u, y, m, n, a0, b0;
  logic identity_a, identity_b, bounded;

  assign a0 = X'(a0_i);
  assign b0 = X'(b0_i);
  assign a  = X'($signed(ab_sum_i[0])) + X'($signed(ab_carry_i[0]));
  assign b  = X'($signed(ab_sum_i[1])) + X'($signed(ab_carry_i[1]));
  assign u  = X'($signed(bz_sum_i[0])) + X'($signed(bz_carry_i[0]));
  assign y  = X'($signed(bz_sum_i[1])) + X'($signed(bz_carry_i[1]));
  assign m  = X'($signed(bz_sum_i[2])) + X'($signed(bz_carry_i[2]));
  assign n  = X'($signed(bz_sum_i[3])) + X'($signed(bz_carry_i[3]));

  function automatic logic signed [X-1:0] magnitude(input logic signed [X-1:0] value);
    return (value < 0) ? -value : value;
  endfunction

  assign identity_a = (u * a0 + m * b0) == a;
  assign identity_b = (y * a0 + n * b0) == b;
  assign bounded = magnitude(
      u
  ) <= b0 && magnitude(
      y
  ) <= b0 && magnitude(
      m
  ) <= a0 && magnitude(
      n
  ) <= a0 && magnitude(
      a
  ) <= (X'(1) << W) && magnitude(
      b
  ) <= (X'(1) << W);

  `SLX_ASSERT_IMM(IdentityA, !active_i || identity_a, clk_i, rst_ni)
  `SLX_ASSERT_IMM(IdentityB, !active_i || identity_b, clk_i, rst_ni)
  `SLX_ASSERT_IMM(Bounded, !active_i || bounded, clk_i, rst_ni)

endmodule
