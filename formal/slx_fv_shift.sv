// Proof harness for the carry-save shift of a and b in slx_red.
`include "slx_assert.svh"

module slx_fv_shift
  import slx_core_pkg::*;
#(
    parameter int unsigned W = 8
) (
    input logic       clk_i,
    input logic [1:0] shift_i  // 1..3, held for the whole trace
);

  localparam int unsigned NA = W + 2;
  localparam int unsigned NS = slx_slices(W);

  // STIMULUS
  logic first_q = 1'b1;
  logic checked_q = 1'b0;
  logic [AbLines-1:0] shift_line;
  logic [NS-1:0][AbLines-1:0] sel_ab;
  logic [NS-1:0][BzLines-1:0] sel_bz;
  logic [11:0][63:0] read_word;

  assign shift_line = AbLines'(1) << (AbShift1 + shift_i - 1);
  assign sel_ab = {NS{shift_line}};
  assign sel_bz = {NS{BzLines'(1) << BzHold}};

  slx_red #(
      .W(W)
  ) u_red (
      .clk_i          (clk_i),
      .rst_ni         (1'b1),
      .zeroize_end_i  (1'b0),
      .sel_a_i        (sel_ab),
      .sel_b_i        (sel_ab),
      .sel_u_i        (sel_bz),
      .sel_y_i        (sel_bz),
      .const_cmd_i    (CONST_HOLD),
      .const_word_a_i ('0),
      .const_word_b_i ('0),
      .triple_cmd_i   (CONST_HOLD),
      .triple_word_a_i('0),
      .triple_word_b_i('0),
      .const_low_a_o  (),
      .const_low_b_o  (),
      .a_sum_low_o    (),
      .a_carry_low_o  (),
      .b_sum_low_o    (),
      .b_carry_low_o  (),
      .u_sum_low_o    (),
      .u_carry_low_o  (),
      .y_sum_low_o    (),
      .y_carry_low_o  (),
      .zero_a_o       (),
      .zero_b_o       (),
      .read_word_o    (read_word)
  );

  // VALUES OF THE A AND B PAIRS
  logic [1:0][NA-1:0] sum, carry;
  logic signed [1:0][NA-1:0] value;
  logic signed [1:0][NA-1:0] expected_q;
  logic [1:0] in_range, divisible, normal;

  for (genvar v = 0; v < 2; v++) begin : gen_value
    assign sum[v] = read_word[2*v][NA-1:0];
    assign carry[v] = read_word[2*v+1][NA-1:0];
    assign value[v] = sum[v] + carry[v];
    assign normal[v] = carry[v][NA-1:NA-2] == 2'b00;
    assign in_range[v] = $signed(value[v]) <= $signed(NA'(1) << W) &&
        $signed(value[v]) >= -$signed(NA'(1) << W);
    assign divisible[v] = (value[v] & ((NA'(1) << shift_i) - NA'(1))) == '0;
  end

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
    checked_q <= first_q;
    for (int v = 0; v < 2; v++) expected_q[v] <= $signed(value[v]) >>> shift_i;
  end

  // ASSUMPTIONS, on the arbitrary start state only
  always_comb begin
    assume (shift_i != 2'd0);
    if (first_q) assume (&normal && &in_range && &divisible);
  end

  // PROPERTIES
  always_comb begin
    if (checked_q) begin
      ShiftExactA : assert (value[0] == expected_q[0]);
      ShiftExactB : assert (value[1] == expected_q[1]);
      ShiftNormal : assert (&normal);
    end
  end

endmodule
