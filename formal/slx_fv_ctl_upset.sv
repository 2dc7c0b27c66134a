// Proof harness: slx_ctl raises no upset flag on any input sequence.
module slx_fv_ctl_upset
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

  logic upset;

  // RESET IN THE FIRST CYCLE
  logic started_q = 1'b0;

  always @(posedge clk_i) started_q <= 1'b1;

  always @(*) if (!started_q) assume (!rst_ni);

  slx_ctl #(
      .W(W)
  ) u_ctl (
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
      .sel_a_o      (),
      .sel_b_o      (),
      .sel_u_o      (),
      .sel_y_o      (),
      .delta_o      (),
      .zero_run_o   (),
      .upset_o      (upset)
  );

  // PROPERTY AND INDUCTION INVARIANTS
  always @(*) begin
    if (started_q) begin
      NoUpset : assert (!upset);
      OpOneHot : assert ($countones(u_ctl.op_q) == 1);
      DeltaParity : assert (^u_ctl.delta_q == u_ctl.delta_parity_q);
    end
  end

endmodule
