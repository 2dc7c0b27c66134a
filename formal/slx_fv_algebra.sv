// Proof harness: an exact update rule keeps both Bezout identities.
module slx_fv_algebra #(
    parameter int unsigned W = 8
) (
    input logic               clk_i,
    input logic [     W-1:0] a0_i,
    input logic [     W-1:0] b0_i,
    input logic [     W+1:0] u_i,     // two's complement, |u| <= b0
    input logic [     W+1:0] m_i,     // |m| <= a0
    input logic [     W+1:0] y_i,
    input logic [     W+1:0] n_i,
    input logic [       1:0] shift_i, // 1..3, or 0 for a sum or difference
    input logic              minus_i, // difference rather than sum
    input logic signed [3:0] k_i
);

  localparam int unsigned X = 2 * W + 8;

  typedef logic signed [X-1:0] value_t;

  function automatic value_t magnitude(input value_t value);
    return (value < 0) ? -value : value;
  endfunction

  value_t a0, b0, u, m, y, n, a, b, k;

  assign a0 = X'(a0_i);
  assign b0 = X'(b0_i);
  assign u = X'($signed(u_i));
  assign m = X'($signed(m_i));
  assign y = X'($signed(y_i));
  assign n = X'($signed(n_i));
  assign k = X'(k_i);
  assign a = u * a0 + m * b0;
  assign b = y * a0 + n * b0;

  // RULE
  // A shift takes a, u + k*b0 and m - k*a0 by s bits. A sum or difference
  // takes a +- b, u +- y + k*b0 and m +- n - k*a0 by 2 bits.
  int s;
  value_t value, bezout_b0, bezout_a0, mask;

  always_comb begin
    s = (shift_i == 2'd0) ? 2 : int'(shift_i);
    mask = (X'(1) << s) - X'(1);
    if (shift_i != 2'd0) begin
      value = a;
      bezout_b0 = u + k * b0;
      bezout_a0 = m - k * a0;
    end else if (!minus_i) begin
      value = a + b;
      bezout_b0 = u + y + k * b0;
      bezout_a0 = m + n - k * a0;
    end else begin
      value = a - b;
      bezout_b0 = u - y + k * b0;
      bezout_a0 = m - n - k * a0;
    end
  end

  // ASSUMPTIONS
  // The control picks k from the low bits of u (or u +- y) alone, and a (or
  // a +- b) divides exactly. The bounds are those between iterations.
  always_comb begin
    assume (a0 != 0 && b0_i[0]);
    assume (magnitude(u) <= b0 && magnitude(y) <= b0);
    assume (magnitude(m) <= a0 && magnitude(n) <= a0);
    case (shift_i)
      2'd1: assume (k >= 0 && k <= 1);
      2'd2: assume (k >= -1 && k <= 2);
      2'd3: assume (k >= -3 && k <= 4);
      default: assume (k >= -1 && k <= 2);
    endcase
    assume ((value & mask) == 0 && (bezout_b0 & mask) == 0);
  end

  // PROPERTIES
  always_comb begin
    ExactA0 : assert ((bezout_a0 & mask) == 0);
    Identity : assert ((bezout_b0 >>> s) * a0 + (bezout_a0 >>> s) * b0 == (value >>> s));
  end

endmodule
