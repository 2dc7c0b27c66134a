// Proof harness: the division of m and n in an update rule is exact.
module slx_fv_algebra (
    input logic        [2:0] a0_i,     // every value modulo 8
    input logic        [2:0] b0_i,
    input logic        [2:0] u_i,
    input logic        [2:0] m_i,
    input logic        [2:0] y_i,
    input logic        [2:0] n_i,
    input logic        [1:0] shift_i,  // 1..3, or 0 for a sum or difference
    input logic              minus_i,  // difference rather than sum
    input logic signed [3:0] k_i
);

  // RULE
  // A shift divides a, u + k*b0 and m - k*a0 by 2^s. A sum or difference
  // divides a +- b, u +- y + k*b0 and m +- n - k*a0 by 4. Only the low three
  // bits of each value take part, so the lemma holds at every width.
  logic [2:0] a, b, k, value, bezout_b0, bezout_a0, mask;

  assign a = u_i * a0_i + m_i * b0_i;
  assign b = y_i * a0_i + n_i * b0_i;
  assign k = 3'(k_i);

  always_comb begin
    mask = (shift_i == 2'd0) ? 3'b011 : 3'((4'd1 << shift_i) - 4'd1);
    if (shift_i != 2'd0) begin
      value = a;
      bezout_b0 = u_i + k * b0_i;
      bezout_a0 = m_i - k * a0_i;
    end else if (!minus_i) begin
      value = a + b;
      bezout_b0 = u_i + y_i + k * b0_i;
      bezout_a0 = m_i + n_i - k * a0_i;
    end else begin
      value = a - b;
      bezout_b0 = u_i - y_i + k * b0_i;
      bezout_a0 = m_i - n_i - k * a0_i;
    end
  end

  // ASSUMPTIONS
  // The identities u*a0 + m*b0 = a and y*a0 + n*b0 = b hold before the step,
  // b0 is odd, and the control has picked k so that a (or a +- b) and
  // u + k*b0 (or u +- y + k*b0) divide exactly.
  always_comb begin
    assume (b0_i[0]);
    case (shift_i)
      2'd1: assume (k_i >= 0 && k_i <= 1);
      2'd2: assume (k_i >= -1 && k_i <= 2);
      2'd3: assume (k_i >= -3 && k_i <= 4);
      default: assume (k_i >= -1 && k_i <= 2);
    endcase
    assume ((value & mask) == '0 && (bezout_b0 & mask) == '0);
  end

  // PROPERTIES
  always_comb ExactMN : assert ((bezout_a0 & mask) == '0);

endmodule
