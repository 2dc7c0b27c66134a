// Residue checker of the Bezout identity, the inverse and the written result, modulo 2^61 - 1.
`include "slx_assert.svh"

module slx_chk
  import slx_core_pkg::*;
#(
    parameter  int unsigned W  = 64,
    localparam int unsigned FW = slx_field_words(W),
    localparam int unsigned RA = $clog2(3 * FW),
    localparam int unsigned WB = $clog2(FW)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,  // zeroes the residues
    input logic zeroize_end_i,  // last cycle of a zeroization, assertions only

    // words crossing the CPA
    input logic         [1:0]       fold_valid_i,
    input logic         [1:0]       fold_first_i,
    input logic         [1:0]       fold_last_i,
    input logic         [1:0][63:0] fold_word_i,
    input logic         [1:0]       fold_enable_i,
    input slx_residue_e [1:0]       fold_target_i,
    input logic         [5:0]       start_exponent_i, // weight of the first word, 2^e

    // words written to the result slot
    input  logic                 port_clear_i,     // a new result starts
    input  logic                 port_valid_i,
    input  logic        [RA-1:0] port_addr_i,
    input  logic        [  63:0] port_data_i,
    input  slx_expect_e [   2:0] port_expect_i,
    input  logic        [   2:0] port_required_i,  // fields that must be written in full
    input  logic        [   5:0] power_residue_i,  // common power mod 61
    output logic                 port_ok_o,

    // Bezout check, after the coefficients are folded
    input logic check_start_i,
    input logic sign_i,  // a + b was negative
    output logic check_done_o,
    output logic check_ok_o,

    // INV check, written inverse = c + k*M
    input  logic       inverse_start_i,
    input  logic       coef_from_cm_i,
    input  logic       modulus_a_i,
    input  logic [2:0] inverse_k_i,      // signed, -2..2
    output logic       inverse_done_o,
    output logic       inverse_ok_o
);

  localparam int unsigned R = ResBits;
  localparam logic [R-1:0] Ones = '1;

  function automatic logic [R-1:0] rotate(input logic [R-1:0] value, input logic [5:0] amount);
    return (value << amount) | (value >> (6'(R) - amount));
  endfunction

  // carry-save add mod 2^61 - 1, the top carry wraps to bit 0
  function automatic logic [1:0][R-1:0] csa(input logic [R-1:0] x, input logic [R-1:0] y,
                                            input logic [R-1:0] z);
    logic [R-1:0] majority;
    majority = (x & y) | (x & z) | (y & z);
    return {x ^ y ^ z, {majority[R-2:0], majority[R-1]}};
  endfunction

  function automatic logic [5:0] exponent_step(input logic [5:0] exponent);
    return (exponent >= 6'd58) ? exponent - 6'd58 : exponent + 6'd3;
  endfunction

  // FOLD
  logic [ResCount-1:0][R-1:0] res_sum_q, res_carry_q;
  logic [5:0] exponent_q;
  logic [5:0] exponent;

  assign exponent = fold_first_i[0] ? start_exponent_i : exponent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      exponent_q <= '0;
    end else if (clear_i) begin
      exponent_q <= '0;
    end else if (fold_valid_i[0]) begin
      exponent_q <= exponent_step(exponent);
    end
  end

  for (genvar p = 0; p < 2; p++) begin : gen_port
    logic [R-1:0] low_row, high_row, sign_row, base_sum, base_carry;
    logic [1:0][R-1:0] step1, step2, step3;

    // weight 2^64 is a rotation by 3, and a negative word stream takes
    // -2^(64n) as a final row
    assign low_row = rotate(fold_word_i[p][R-1:0], exponent);
    assign high_row = rotate(R'(fold_word_i[p][63:R]), exponent);
    assign sign_row = (fold_last_i[p] && fold_word_i[p][63]) ? ~rotate(
        R'(1), exponent_step(exponent)
    ) : '0;
    assign base_sum = fold_first_i[p] ? '0 : res_sum_q[fold_target_i[p]];
    assign base_carry = fold_first_i[p] ? '0 : res_carry_q[fold_target_i[p]];
    assign step1 = csa(base_sum, base_carry, low_row);
    assign step2 = csa(step1[1], step1[0], high_row);
    assign step3 = csa(step2[1], step2[0], sign_row);
  end

  always_ff @(posedge clk_i) begin
    if (clear_i) begin
      res_sum_q   <= '0;
      res_carry_q <= '0;
    end else begin
      for (int p = 0; p < 2; p++) begin
        if (fold_valid_i[p] && fold_enable_i[p]) begin
          res_sum_q[fold_target_i[p]]   <= (p == 0) ? gen_port[0].step3[1] : gen_port[1].step3[1];
          res_carry_q[fold_target_i[p]] <= (p == 0) ? gen_port[0].step3[0] : gen_port[1].step3[0];
        end
      end
    end
  end

  // RESULT PORT FOLD
  // The written words are folded by their slot address, so the residues
  // follow the slot contents even when an address is upset. Word 0 of a
  // field restarts it, because a later pass may overwrite the whole field.
  logic [2:0][R-1:0] port_sum_q, port_carry_q;
  logic [2:0][FW-1:0] written_q;
  logic port_error_q;
  logic [1:0] port_field;
  logic [RA-1:0] port_word;
  logic [6:0] port_triple;
  logic [5:0] port_exponent;
  logic port_outside;
  logic [R-1:0] port_low, port_high, port_sign, port_base_sum, port_base_carry;
  logic [1:0][R-1:0] port_step1, port_step2, port_step3;

  always_comb begin
    port_outside = 32'(port_addr_i) >= 3 * FW;
    if (32'(port_addr_i) >= 2 * FW) begin
      port_field = 2'd2;
      port_word  = port_addr_i - RA'(2 * FW);
    end else if (32'(port_addr_i) >= FW) begin
      port_field = 2'd1;
      port_word  = port_addr_i - RA'(FW);
    end else begin
      port_field = 2'd0;
      port_word  = port_addr_i;
    end
  end

  assign port_triple = 7'(port_word) * 7'd3;
  assign port_exponent = (port_triple >= 7'd61) ? 6'(port_triple - 7'd61) : 6'(port_triple);
  assign port_low = rotate(port_data_i[R-1:0], port_exponent);
  assign port_high = rotate(R'(port_data_i[63:R]), port_exponent);
  assign port_sign = (32'(port_word) == FW - 1 && port_data_i[63]) ? ~rotate(
      R'(1), exponent_step(port_exponent)
  ) : '0;
  assign port_base_sum = (port_word == '0) ? '0 : port_sum_q[port_field];
  assign port_base_carry = (port_word == '0) ? '0 : port_carry_q[port_field];
  assign port_step1 = csa(port_base_sum, port_base_carry, port_low);
  assign port_step2 = csa(port_step1[1], port_step1[0], port_high);
  assign port_step3 = csa(port_step2[1], port_step2[0], port_sign);

  always_ff @(posedge clk_i) begin
    if (clear_i) begin
      port_sum_q   <= '0;
      port_carry_q <= '0;
      written_q    <= '0;
      port_error_q <= 1'b0;
    end else begin
      if (port_clear_i) begin
        written_q    <= '0;
        port_error_q <= 1'b0;
      end
      if (port_valid_i && port_outside) begin
        port_error_q <= 1'b1;
      end else if (port_valid_i) begin
        port_sum_q[port_field]   <= port_step3[1];
        port_carry_q[port_field] <= port_step3[0];
        if (port_word == '0) written_q[port_field] <= FW'(1);
        else written_q[port_field][WB'(port_word)] <= 1'b1;
      end
    end
  end

  // RESULT PORT COMPARE
  // Each field is compared with its expected residue by a carry-free zero
  // test: s + c is 0 mod p when s ^ c is all ones or both are 0 or both are
  // all ones. A negative residue is the complement.
  logic [R-1:0] g_sum_q, g_carry_q;
  slx_expect_e [2:0] expect_q;
  logic [2:0] field_match;
  logic port_ok_q;

  // The residue of g is registered after its rotation by the common power
  // and its sign, and the field expectations beside it, to keep these inputs
  // off the compare path. The power is fixed from dispatch, and the sum
  // residue, the sign and the expectations from the end of POST 1, at least
  // a pass before the compare is read, so the check takes no extra cycle.
  logic [R-1:0] g_sum_rotated, g_carry_rotated;

  assign g_sum_rotated   = rotate(res_sum_q[RES_SUM], power_residue_i);
  assign g_carry_rotated = rotate(res_carry_q[RES_SUM], power_residue_i);

  always_ff @(posedge clk_i) begin
    if (clear_i) begin
      g_sum_q   <= '0;
      g_carry_q <= '0;
    end else begin
      g_sum_q   <= sign_i ? g_sum_rotated : ~g_sum_rotated;
      g_carry_q <= sign_i ? g_carry_rotated : ~g_carry_rotated;
    end
  end

  for (genvar f = 0; f < 3; f++) begin : gen_field
    logic [R-1:0] expect_sum, expect_carry;
    logic [1:0][R-1:0] diff1, diff2;

    always_comb begin
      unique case (expect_q[f])
        EXPECT_G: begin
          expect_sum   = g_sum_q;
          expect_carry = g_carry_q;
        end
        EXPECT_CU: begin
          expect_sum   = ~res_sum_q[RES_CU];
          expect_carry = ~res_carry_q[RES_CU];
        end
        EXPECT_CM: begin
          expect_sum   = ~res_sum_q[RES_CM];
          expect_carry = ~res_carry_q[RES_CM];
        end
        default: begin
          expect_sum   = '0;
          expect_carry = '0;
        end
      endcase
    end

    assign diff1 = csa(port_sum_q[f], port_carry_q[f], expect_sum);
    assign diff2 = csa(diff1[1], diff1[0], expect_carry);
    assign field_match[f] = (expect_q[f] == EXPECT_NONE) ||
        ((diff2[1] ^ diff2[0]) == Ones) || (diff2[1] == '0 && diff2[0] == '0) ||
        (diff2[1] == Ones && diff2[0] == Ones);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_q  <= {EXPECT_NONE, EXPECT_NONE, EXPECT_NONE};
      port_ok_q <= 1'b0;
    end else begin
      expect_q <= port_expect_i;
      port_ok_q <= &field_match && !port_error_q &&
          (!port_required_i[0] || &written_q[0]) && (!port_required_i[1] || &written_q[1]) &&
          (!port_required_i[2] || &written_q[2]);
    end
  end

  assign port_ok_o = port_ok_q;

  // RESOLVE, two 31-bit stages with an end-around carry
  logic resolve_valid, resolve_valid1_q;
  logic [R-1:0] resolve_sum, resolve_carry, resolved_q;
  logic [31:0] low0_q, low1_q;
  logic [30:0] high0_q, high1_q;
  logic end_carry, low_carry;
  logic [31:0] low;

  assign end_carry = low0_q[31] ? high1_q[30] : high0_q[30];
  assign low = end_carry ? low1_q : low0_q;
  assign low_carry = low[31];

  always_ff @(posedge clk_i) begin
    if (clear_i) begin
      low0_q <= '0;
      low1_q <= '0;
      high0_q <= '0;
      high1_q <= '0;
      resolved_q <= '0;
    end else begin
      if (resolve_valid) begin
        low0_q  <= {1'b0, resolve_sum[30:0]} + {1'b0, resolve_carry[30:0]};
        low1_q  <= {1'b0, resolve_sum[30:0]} + {1'b0, resolve_carry[30:0]} + 32'd1;
        high0_q <= {1'b0, resolve_sum[60:31]} + {1'b0, resolve_carry[60:31]};
        high1_q <= {1'b0, resolve_sum[60:31]} + {1'b0, resolve_carry[60:31]} + 31'd1;
      end
      if (resolve_valid1_q) begin
        resolved_q <= {low_carry ? high1_q[29:0] : high0_q[29:0], low[30:0]};
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resolve_valid1_q <= 1'b0;
    end else begin
      resolve_valid1_q <= resolve_valid && !clear_i;
    end
  end

  // CHECK SEQUENCE
  typedef enum logic [2:0] {
    CHK_IDLE,
    CHK_RESOLVE,
    CHK_PRODUCT,
    CHK_FINAL,
    CHK_INVERSE
  } chk_state_e;

  chk_state_e state_q;
  logic [3:0] step_q;  // operand or digit index
  logic [2:0] wait_q;
  logic sign_q, done_q, ok_q, inverse_done_q, inverse_ok_q;
  logic [3:0][R-1:0] binary_q;  // a0 b0 cu cm
  logic [R-1:0] product_sum_q, product_carry_q;
  logic [1:0][R-1:0] inverse_pair;

  // operands issued to the resolver in order
  function automatic slx_residue_e resolve_order(input logic [3:0] index);
    case (index)
      4'd0: return RES_A0;
      4'd1: return RES_B0;
      4'd2: return RES_CU;
      4'd3: return RES_CM;
      default: return RES_SUM;
    endcase
  endfunction

  // Product digits: four bits of cu and of cm per cycle. The multiplicands
  // rotate by four each cycle, which is multiplication by 2^4 mod p.
  logic [R-1:0] digits_u_q, digits_m_q, times_a0_q, times_b0_q;
  logic [1:0][R-1:0] level1_0, level1_1, level1_2, level2_0, level2_1, level3, level4, level5;
  logic [7:0][R-1:0] rows;

  always_comb begin
    for (int t = 0; t < 4; t++) begin
      rows[t]   = digits_u_q[t] ? rotate(times_a0_q, 6'(t)) : '0;
      rows[4+t] = digits_m_q[t] ? rotate(times_b0_q, 6'(t)) : '0;
    end
  end

  assign level1_0 = csa(rows[0], rows[1], rows[2]);
  assign level1_1 = csa(rows[3], rows[4], rows[5]);
  assign level1_2 = csa(rows[6], rows[7], product_sum_q);
  assign level2_0 = csa(level1_0[1], level1_0[0], level1_1[1]);
  assign level2_1 = csa(level1_1[0], level1_2[1], level1_2[0]);
  assign level3   = csa(level2_0[1], level2_0[0], level2_1[1]);
  assign level4   = csa(level3[1], level3[0], level2_1[0]);
  assign level5   = csa(level4[1], level4[0], product_carry_q);

  // inverse - c - k*M
  logic [R-1:0] inverse_sum, inverse_carry, coef_sum, coef_carry, mod_sum, mod_carry;
  logic [R-1:0] coef_sum_d, coef_carry_d, mod_sum_d, mod_carry_d;
  logic [R-1:0] coef_sum_q, coef_carry_q, mod_sum_q, mod_carry_q;
  logic [1:0][R-1:0] inverse_level1, inverse_level2, inverse_level3, inverse_level4;
  logic [5:0] k_shift;
  logic k_negative, k_zero;

  assign inverse_sum = port_sum_q[0];
  assign inverse_carry = port_carry_q[0];

  assign coef_sum_d = coef_from_cm_i ? res_sum_q[RES_CM] : res_sum_q[RES_CU];
  assign coef_carry_d = coef_from_cm_i ? res_carry_q[RES_CM] : res_carry_q[RES_CU];
  assign k_negative = inverse_k_i[2];
  assign k_zero = inverse_k_i == 3'd0;
  assign k_shift = (inverse_k_i == 3'd2 || inverse_k_i == 3'b110) ? 6'd1 : 6'd0;
  // -k*M is M rotated by log2|k|, inverted when k is positive
  assign mod_sum_d = k_zero ? '0 : (k_negative ? rotate(
      modulus_a_i ? res_sum_q[RES_A0] : res_sum_q[RES_B0], k_shift
  ) : ~rotate(
      modulus_a_i ? res_sum_q[RES_A0] : res_sum_q[RES_B0], k_shift
  ));
  assign mod_carry_d = k_zero ? '0 : (k_negative ? rotate(
      modulus_a_i ? res_carry_q[RES_A0] : res_carry_q[RES_B0], k_shift
  ) : ~rotate(
      modulus_a_i ? res_carry_q[RES_A0] : res_carry_q[RES_B0], k_shift
  ));

  // The coefficient and modulus terms are registered to keep their selects off
  // the resolver path. Their inputs settle before the inverse check starts.
  always_ff @(posedge clk_i) begin
    if (clear_i) begin
      coef_sum_q   <= '0;
      coef_carry_q <= '0;
      mod_sum_q    <= '0;
      mod_carry_q  <= '0;
    end else begin
      coef_sum_q   <= coef_sum_d;
      coef_carry_q <= coef_carry_d;
      mod_sum_q    <= mod_sum_d;
      mod_carry_q  <= mod_carry_d;
    end
  end

  assign coef_sum = coef_sum_q;
  assign coef_carry = coef_carry_q;
  assign mod_sum = mod_sum_q;
  assign mod_carry = mod_carry_q;

  assign inverse_level1 = csa(inverse_sum, inverse_carry, ~coef_sum);
  assign inverse_level2 = csa(inverse_level1[1], inverse_level1[0], ~coef_carry);
  assign inverse_level3 = csa(inverse_level2[1], inverse_level2[0], mod_sum);
  assign inverse_level4 = csa(inverse_level3[1], inverse_level3[0], mod_carry);
  assign inverse_pair = inverse_level4;

  // resolver input
  always_comb begin
    resolve_valid = 1'b0;
    resolve_sum   = '0;
    resolve_carry = '0;
    unique case (state_q)
      CHK_RESOLVE: begin
        resolve_valid = step_q < 4'd5;
        resolve_sum   = res_sum_q[resolve_order(step_q)];
        resolve_carry = res_carry_q[resolve_order(step_q)];
      end
      CHK_PRODUCT: begin
        resolve_valid = step_q == 4'd15;
        resolve_sum   = level5[1];
        resolve_carry = level5[0];
      end
      CHK_INVERSE: begin
        resolve_valid = wait_q == 3'd0;
        resolve_sum   = inverse_pair[1];
        resolve_carry = inverse_pair[0];
      end
      default: ;
    endcase
  end

  logic resolved_zero;  // either encoding of zero mod 2^61 - 1

  assign resolved_zero = (resolved_q == '0) || (resolved_q == Ones);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= CHK_IDLE;
      step_q <= '0;
      wait_q <= '0;
      sign_q <= 1'b0;
      done_q <= 1'b0;
      ok_q <= 1'b0;
      inverse_done_q <= 1'b0;
      inverse_ok_q <= 1'b0;
    end else if (clear_i) begin
      state_q <= CHK_IDLE;
      step_q <= '0;
      wait_q <= '0;
      sign_q <= 1'b0;
      done_q <= 1'b0;
      ok_q <= 1'b0;
      inverse_done_q <= 1'b0;
      inverse_ok_q <= 1'b0;
    end else begin
      done_q <= 1'b0;
      inverse_done_q <= 1'b0;
      unique case (state_q)
        CHK_IDLE: begin
          step_q <= '0;
          wait_q <= '0;
          if (check_start_i) begin
            sign_q  <= sign_i;
            state_q <= CHK_RESOLVE;
          end else if (inverse_start_i) begin
            state_q <= CHK_INVERSE;
          end
        end
        CHK_RESOLVE: begin
          if (step_q == 4'd6) begin
            step_q  <= '0;
            state_q <= CHK_PRODUCT;
          end else begin
            step_q <= step_q + 1'b1;
          end
        end
        CHK_PRODUCT: begin
          step_q <= step_q + 1'b1;
          if (step_q == 4'd15) state_q <= CHK_FINAL;
        end
        CHK_FINAL: begin
          wait_q <= wait_q + 1'b1;
          if (wait_q == 3'd1) begin
            done_q <= 1'b1;
            ok_q <= resolved_zero;
            state_q <= CHK_IDLE;
          end
        end
        CHK_INVERSE: begin
          wait_q <= wait_q + 1'b1;
          if (wait_q == 3'd2) begin
            inverse_done_q <= 1'b1;
            inverse_ok_q <= resolved_zero;
            state_q <= CHK_IDLE;
          end
        end
        default: state_q <= CHK_IDLE;
      endcase
    end
  end

  // operands of the product, captured from the resolver
  always_ff @(posedge clk_i) begin
    if (clear_i) begin
      binary_q <= '0;
      digits_u_q <= '0;
      digits_m_q <= '0;
      times_a0_q <= '0;
      times_b0_q <= '0;
      product_sum_q <= '0;
      product_carry_q <= '0;
    end else begin
      // resolver results arrive two cycles after issue
      if (state_q == CHK_RESOLVE && step_q >= 4'd2 && step_q <= 4'd5) begin
        binary_q[2'(step_q-4'd2)] <= resolved_q;
      end
      if (state_q == CHK_RESOLVE && step_q == 4'd6) begin
        digits_u_q <= binary_q[2];
        digits_m_q <= binary_q[3];
        times_a0_q <= binary_q[0];
        times_b0_q <= binary_q[1];
        // start from -g', where g' = |a + b|
        product_sum_q <= sign_q ? resolved_q : ~resolved_q;
        product_carry_q <= '0;
      end
      if (state_q == CHK_PRODUCT) begin
        digits_u_q <= digits_u_q >> 4;
        digits_m_q <= digits_m_q >> 4;
        times_a0_q <= rotate(times_a0_q, 6'd4);
        times_b0_q <= rotate(times_b0_q, 6'd4);
        product_sum_q <= level5[1];
        product_carry_q <= level5[0];
      end
    end
  end

  assign check_done_o = done_q;
  assign check_ok_o = ok_q;
  assign inverse_done_o = inverse_done_q;
  assign inverse_ok_o = inverse_ok_q;

  // ASSERTIONS
  logic state_cleared;

  assign state_cleared = res_sum_q == '0 && res_carry_q == '0 && port_sum_q == '0 &&
      port_carry_q == '0 && written_q == '0 && binary_q == '0 && digits_u_q == '0 &&
      digits_m_q == '0 && times_a0_q == '0 && times_b0_q == '0 && product_sum_q == '0 &&
      product_carry_q == '0 && resolved_q == '0 && low0_q == '0 && low1_q == '0 && high0_q == '0 &&
      high1_q == '0 && exponent_q == '0 && !sign_q && state_q == CHK_IDLE && coef_sum_q == '0 &&
      coef_carry_q == '0 && mod_sum_q == '0 && mod_carry_q == '0 && g_sum_q == '0 &&
      g_carry_q == '0;

  `SLX_ASSERT(Zeroized, zeroize_end_i |=> state_cleared, clk_i, rst_ni)
  `SLX_ASSERT(PortsInStep, fold_valid_i[0] == fold_valid_i[1], clk_i, rst_ni)
  `SLX_ASSERT(StartWhenIdle, !(check_start_i || inverse_start_i) || state_q == CHK_IDLE, clk_i,
              rst_ni)

endmodule
