// Proof harness for the carry-free zero detect of a and b in slx_red.
`include "slx_assert.svh"

module slx_fv_zero
  import slx_core_pkg::*;
#(
    parameter int unsigned W = 8
) (
    input logic                     clk_i,
    input logic [1:0][AbLines-1:0]  sel_i  // a and b selects in the first step
);

  localparam int unsigned NA = W + 2;
  localparam int unsigned NS = slx_slices(W);

  // STIMULUS
  logic first_q = 1'b1;
  logic checked_q = 1'b0;
  logic [NS-1:0][BzLines-1:0] sel_bz;
  logic [11:0][63:0] read_word;
  logic [1:0] zero_flag;

  assign sel_bz = {NS{BzLines'(1) << BzHold}};

  slx_red #(
      .W(W)
  ) u_red (
      .clk_i          (clk_i),
      .rst_ni         (1'b1),
      .zeroize_end_i  (1'b0),
      .sel_a_i        ({NS{sel_i[0]}}),
      .sel_b_i        ({NS{sel_i[1]}}),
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
      .zero_a_o       (zero_flag[0]),
      .zero_b_o       (zero_flag[1]),
      .read_word_o    (read_word)
  );

  // PAIR VALUES OF THE FIRST STEP
  logic [1:0][NA-1:0] sum, carry, value;
  logic [1:0] in_range, flagged;
  logic [1:0] zero_mod_q, zero_value_q, in_range_q, flagged_q;

  for (genvar v = 0; v < 2; v++) begin : gen_value
    assign sum[v] = read_word[2*v][NA-1:0];
    assign carry[v] = read_word[2*v+1][NA-1:0];
    assign value[v] = sum[v] + carry[v];
    assign in_range[v] = carry[v][NA-1:NA-2] == 2'b00 &&
        $signed(value[v]) <= $signed(NA'(1) << W) && $signed(value[v]) >= -$signed(NA'(1) << W);
    assign flagged[v] = !(sel_i[v][AbClear] || sel_i[v][AbLoad] || sel_i[v][AbRead]);
  end

  // Exact sum in twice the width, so the modular and the plain zero differ.
  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
    checked_q <= first_q;
    for (int v = 0; v < 2; v++) begin
      zero_mod_q[v] <= value[v] == '0;
      zero_value_q[v] <= ($signed({{NA{sum[v][NA-1]}}, sum[v]}) +
          $signed({{NA{carry[v][NA-1]}}, carry[v]})) == '0;
      in_range_q[v] <= in_range[v];
      flagged_q[v] <= flagged[v];
    end
  end

  // ASSUMPTIONS
  always_comb begin
    for (int v = 0; v < 2; v++) assume (sel_i[v] != 0 && (sel_i[v] & (sel_i[v] - 1)) == 0);
  end

  // PROPERTIES
  always_comb begin
    if (checked_q) begin
      ZeroModular : assert (zero_flag == (zero_mod_q & flagged_q));
      ZeroInRange : assert (!(&in_range_q) || zero_flag == (zero_value_q & flagged_q));
    end
  end

endmodule
