// One 64-bit word-serial carry-propagate lane with a five-input compressor.
`include "slx_assert.svh"

module slx_cpa_lane (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,  // zeroes the datapath registers
    input logic zeroize_end_i,  // last cycle of a zeroization, assertions only

    input logic             valid_i,
    input logic             first_i,    // presets replace the carries of the previous word
    input logic             last_i,
    input logic [4:0][63:0] operand_i,
    input logic [3:0]       preset_i,   // carry slots of the three levels and of the adder

    output logic        valid_o,
    output logic        first_o,
    output logic        last_o,
    output logic [63:0] word_o
);

  // COMPRESSOR
  // Carries leaving bit 63 of each level enter bit 0 of that level's carry
  // vector on the next word.
  logic [2:0] saved_q, slot, top;
  logic [63:0] level1_sum, level1_carry, level2_sum, level2_carry;
  logic [63:0] level3_sum, level3_carry;

  assign slot = first_i ? preset_i[2:0] : saved_q;

  slx_csa #(
      .Width(64)
  ) u_level1 (
      .x_i        (operand_i[0]),
      .y_i        (operand_i[1]),
      .z_i        (operand_i[2]),
      .slot_i     (slot[0]),
      .sum_o      (level1_sum),
      .carry_o    (level1_carry),
      .carry_out_o(top[0])
  );

  slx_csa #(
      .Width(64)
  ) u_level2 (
      .x_i        (level1_sum),
      .y_i        (level1_carry),
      .z_i        (operand_i[3]),
      .slot_i     (slot[1]),
      .sum_o      (level2_sum),
      .carry_o    (level2_carry),
      .carry_out_o(top[1])
  );

  slx_csa #(
      .Width(64)
  ) u_level3 (
      .x_i        (level2_sum),
      .y_i        (level2_carry),
      .z_i        (operand_i[4]),
      .slot_i     (slot[2]),
      .sum_o      (level3_sum),
      .carry_o    (level3_carry),
      .carry_out_o(top[2])
  );

  // COMPRESSOR OUTPUT
  // The compressor and a 32-bit add do not fit one cycle together.
  logic [63:0] pair_sum_q, pair_carry_q;
  logic valid0_q, first0_q, last0_q, cin0_q;

  always_ff @(posedge clk_i) begin
    if (clear_i) begin
      saved_q <= '0;
      pair_sum_q <= '0;
      pair_carry_q <= '0;
      cin0_q <= 1'b0;
    end else if (valid_i) begin
      saved_q <= top;
      pair_sum_q <= level3_sum;
      pair_carry_q <= level3_carry;
      cin0_q <= preset_i[3];
    end
  end

  // HALF ADDS, both carry-ins of both halves
  logic [32:0] low0_q, low1_q, high0_q, high1_q;
  logic valid1_q, first1_q, last1_q, cin1_q;

  always_ff @(posedge clk_i) begin
    if (clear_i) begin
      low0_q  <= '0;
      low1_q  <= '0;
      high0_q <= '0;
      high1_q <= '0;
      cin1_q  <= 1'b0;
    end else if (valid0_q) begin
      low0_q  <= {1'b0, pair_sum_q[31:0]} + {1'b0, pair_carry_q[31:0]};
      low1_q  <= {1'b0, pair_sum_q[31:0]} + {1'b0, pair_carry_q[31:0]} + 33'd1;
      high0_q <= {1'b0, pair_sum_q[63:32]} + {1'b0, pair_carry_q[63:32]};
      high1_q <= {1'b0, pair_sum_q[63:32]} + {1'b0, pair_carry_q[63:32]} + 33'd1;
      cin1_q  <= cin0_q;
    end
  end

  // CARRY SELECT
  logic carry_q, cin, low_carry;
  logic [63:0] word_q;
  logic valid2_q, first2_q, last2_q;

  assign cin = first1_q ? cin1_q : carry_q;
  assign low_carry = cin ? low1_q[32] : low0_q[32];

  always_ff @(posedge clk_i) begin
    if (clear_i) begin
      carry_q <= 1'b0;
      word_q  <= '0;
    end else if (valid1_q) begin
      word_q  <= {low_carry ? high1_q[31:0] : high0_q[31:0], cin ? low1_q[31:0] : low0_q[31:0]};
      carry_q <= low_carry ? high1_q[32] : high0_q[32];
    end
  end

  // VALID PIPELINE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid0_q <= 1'b0;
      first0_q <= 1'b0;
      last0_q  <= 1'b0;
      valid1_q <= 1'b0;
      first1_q <= 1'b0;
      last1_q  <= 1'b0;
      valid2_q <= 1'b0;
      first2_q <= 1'b0;
      last2_q  <= 1'b0;
    end else begin
      valid0_q <= valid_i && !clear_i;
      first0_q <= first_i;
      last0_q  <= last_i;
      valid1_q <= valid0_q && !clear_i;
      first1_q <= first0_q;
      last1_q  <= last0_q;
      valid2_q <= valid1_q && !clear_i;
      first2_q <= first1_q;
      last2_q  <= last1_q;
    end
  end

  assign valid_o = valid2_q;
  assign first_o = first2_q;
  assign last_o  = last2_q;
  assign word_o  = word_q;

  // ASSERTIONS
  logic state_cleared;

  assign state_cleared = saved_q == '0 && pair_sum_q == '0 && pair_carry_q == '0 && !cin0_q &&
      low0_q == '0 && low1_q == '0 && high0_q == '0 && high1_q == '0 && !cin1_q && !carry_q &&
      word_q == '0;

  `SLX_ASSERT(Zeroized, zeroize_end_i |=> state_cleared, clk_i, rst_ni)
  `SLX_ASSERT(FirstHasValid, !first_i || valid_i, clk_i, rst_ni)
  `SLX_ASSERT(LastHasValid, !last_i || valid_i, clk_i, rst_ni)

endmodule
