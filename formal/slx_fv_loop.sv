// Proof harness: slx_red driven by slx_ctl through one job, without the sequencer.
`include "slx_assert.svh"

module slx_fv_loop
  import slx_pkg::*;
  import slx_core_pkg::*;
#(
    parameter int unsigned W = 16
) (
    input logic clk_i,
    input logic rst_ni
);

  localparam int unsigned NS = slx_slices(W);
  localparam int unsigned D = slx_delta_bits(W);

  // OPERANDS, free and constant over the trace
  logic [W-1:0] a0_q, b0_q;

  always_ff @(posedge clk_i) begin
    a0_q <= a0_q;
    b0_q <= b0_q;
  end

  function automatic logic [WidthBits-1:0] bit_length(input logic [W-1:0] value);
    bit_length = '0;
    for (int i = 0; i < W; i++) if (value[i]) bit_length = WidthBits'(i + 1);
  endfunction

  // SEQUENCE: constant load, INIT, then ITER
  typedef enum logic [1:0] {
    PH_LOAD = 2'd0,
    PH_INIT = 2'd1,
    PH_ITER = 2'd2
  } phase_e;

  phase_e phase_q;
  slx_cmd_e cmd;
  slx_const_cmd_e const_cmd;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) phase_q <= PH_LOAD;
    else if (phase_q != PH_ITER) phase_q <= phase_e'(phase_q + 2'd1);
  end

  assign const_cmd = (phase_q == PH_LOAD) ? CONST_SHIFT : CONST_HOLD;
  assign cmd = (phase_q == PH_INIT) ? CMD_INIT : (phase_q == PH_ITER) ? CMD_ITER : CMD_HOLD;

  // DUT
  logic [NS-1:0][AbLines-1:0] sel_a, sel_b;
  logic [NS-1:0][BzLines-1:0] sel_u, sel_y;
  logic [63:0] const_low_a, const_low_b;
  logic [5:0] a_sum_low, a_carry_low, b_sum_low, b_carry_low;
  logic [5:0] u_sum_low, u_carry_low, y_sum_low, y_carry_low;
  logic zero_a, zero_b;
  logic signed [D-1:0] unused_delta;

  slx_red #(
      .W(W)
  ) u_red (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .sel_a_i        (sel_a),
      .sel_b_i        (sel_b),
      .sel_u_i        (sel_u),
      .sel_y_i        (sel_y),
      .const_cmd_i    (const_cmd),
      .const_word_a_i (64'(a0_q)),
      .const_word_b_i (64'(b0_q)),
      .triple_cmd_i   (const_cmd),
      .triple_word_a_i(64'(a0_q) * 64'd3),
      .triple_word_b_i(64'(b0_q) * 64'd3),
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
      .read_word_o    ()
  );

  slx_ctl #(
      .W(W)
  ) u_ctl (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cmd_i        (cmd),
      .bitlen_a_i   (bit_length(a0_q)),
      .bitlen_b_i   (bit_length(b0_q)),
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
      .delta_o      (unused_delta)
  );

  // ASSUMPTIONS
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  always_comb begin
    if (first_q) assume (!rst_ni);
    else assume (rst_ni);
    assume (a0_q != '0 && b0_q[0]);
`ifdef SLX_FV_CASE
    // a long proof is split into eight cases by the low bits of the operands
    assume ({a0_q[1:0], b0_q[1]} == 3'(`SLX_FV_CASE));
`endif
  end

  // PROPERTIES
  // The constant registers hold the job's operands once the load is done,
  // which ties the free state of an induction step to the operands.
  always_comb begin
    if (rst_ni && phase_q != PH_LOAD) begin
      ConstantsLoaded : assert (u_red.a0_q == 64'(a0_q) && u_red.b0_q == 64'(b0_q) &&
                                u_red.a3_q == 64'(a0_q) * 64'd3 &&
                                u_red.b3_q == 64'(b0_q) * 64'd3);
    end
  end

endmodule
