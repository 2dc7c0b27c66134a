// Reduction state of one core: a, b and the Bezout variables in carry-save form.
`include "slx_assert.svh"

module slx_red
  import slx_core_pkg::*;
#(
    parameter int unsigned W = 64,
    localparam int unsigned NS = slx_slices(W),
    localparam int unsigned NA = W + 2,  // a and b pairs
    localparam int unsigned NB = W + 4,  // u, y, m and n pairs
    localparam int unsigned CW = 64 * slx_const_words(W)
) (
    input logic clk_i,
    input logic rst_ni,  // assertions only, the datapath is never reset
    input logic zeroize_end_i,  // last cycle of a zeroization, assertions only

    input logic [NS-1:0][AbLines-1:0] sel_a_i,
    input logic [NS-1:0][AbLines-1:0] sel_b_i,
    input logic [NS-1:0][BzLines-1:0] sel_u_i,  // u and m
    input logic [NS-1:0][BzLines-1:0] sel_y_i,  // y and n

    // constant registers
    input  slx_const_cmd_e        const_cmd_i,      // a0 and b0
    input  logic           [63:0] const_word_a_i,
    input  logic           [63:0] const_word_b_i,
    input  slx_const_cmd_e        triple_cmd_i,     // 3*a0 and 3*b0
    input  logic           [63:0] triple_word_a_i,
    input  logic           [63:0] triple_word_b_i,
    output logic           [63:0] const_low_a_o,    // bottom words of a0 and b0
    output logic           [63:0] const_low_b_o,

    // exact-bit slices for slx_ctl
    output logic [5:0] a_sum_low_o,
    output logic [5:0] a_carry_low_o,
    output logic [5:0] b_sum_low_o,
    output logic [5:0] b_carry_low_o,
    output logic [5:0] u_sum_low_o,
    output logic [5:0] u_carry_low_o,
    output logic [5:0] y_sum_low_o,
    output logic [5:0] y_carry_low_o,

    output logic zero_a_o,  // registered, from the previous cycle's state
    output logic zero_b_o,

    // word readout, bottom words of every vector
    output logic [11:0][63:0] read_word_o,  // as ac bs bc us uc ys yc ms mc ns nc

    // debug view of the whole state
    output logic [1:0][NA-1:0] view_ab_sum_o,
    output logic [1:0][NA-1:0] view_ab_carry_o,
    output logic [3:0][NB-1:0] view_bz_sum_o,    // u y m n
    output logic [3:0][NB-1:0] view_bz_carry_o
);

  localparam int unsigned TA = NA + 3;

  // CONSTANT REGISTERS
  logic [CW-1:0] a0_q, b0_q, a3_q, b3_q;

  // The low word of the join is the one shifted out.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [CW-1:0] shift_in(input logic [CW-1:0] value, input logic [63:0] word);
    logic [CW+63:0] joined;
    joined = {word, value};
    return joined[CW+63:64];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk_i) begin
    unique case (const_cmd_i)
      CONST_CLEAR: begin
        a0_q <= '0;
        b0_q <= '0;
      end
      CONST_SHIFT: begin
        a0_q <= shift_in(a0_q, const_word_a_i);
        b0_q <= shift_in(b0_q, const_word_b_i);
      end
      default: ;
    endcase
    unique case (triple_cmd_i)
      CONST_CLEAR: begin
        a3_q <= '0;
        b3_q <= '0;
      end
      CONST_SHIFT: begin
        a3_q <= shift_in(a3_q, triple_word_a_i);
        b3_q <= shift_in(b3_q, triple_word_b_i);
      end
      default: ;
    endcase
  end

  assign const_low_a_o = a0_q[63:0];
  assign const_low_b_o = b0_q[63:0];

  // A AND B
  logic [1:0][NA-1:0] ab_sum_q, ab_carry_q;
  logic [1:0][TA-1:0] ab_sum, ab_carry;

  for (genvar v = 0; v < 2; v++) begin : gen_ab_ext
    assign ab_sum[v]   = TA'($signed(ab_sum_q[v]));
    assign ab_carry[v] = TA'($signed(ab_carry_q[v]));
  end

  // (a + b)/4 shared by both, (a - b)/4 for a and (b - a)/4 for b
  logic [NA-1:0] pair_sum_sum, pair_sum_carry;
  logic pair_sum_drop;
  logic [1:0][NA-1:0] pair_diff_sum, pair_diff_carry;
  logic [1:0] pair_diff_drop;

  for (genvar v = 0; v < 3; v++) begin : gen_pair_tree
    // v = 0: a + b, v = 1: a - b, v = 2: b - a
    localparam int unsigned Own = (v == 2) ? 1 : 0;
    localparam bit Negate = (v != 0);
    logic [TA-2:0] level1_sum, level1_carry, level2_sum, level2_carry;
    logic [1:0] unused_top;

    slx_csa #(
        .Width(TA - 1)
    ) u_level1 (
        .x_i        (ab_sum[Own][TA-2:0]),
        .y_i        (ab_carry[Own][TA-2:0]),
        .z_i        (Negate ? ~ab_sum[1-Own][TA-2:0] : ab_sum[1-Own][TA-2:0]),
        .slot_i     (Negate),
        .sum_o      (level1_sum),
        .carry_o    (level1_carry),
        .carry_out_o(unused_top[0])
    );

    slx_csa #(
        .Width(TA - 1)
    ) u_level2 (
        .x_i        (level1_sum),
        .y_i        (level1_carry),
        .z_i        (Negate ? ~ab_carry[1-Own][TA-2:0] : ab_carry[1-Own][TA-2:0]),
        .slot_i     (Negate),
        .sum_o      (level2_sum),
        .carry_o    (level2_carry),
        .carry_out_o(unused_top[1])
    );

    // a shift by 2 keeps bits NA+1..2 of the tree
    if (v == 0) begin : gen_sum
      assign pair_sum_sum   = level2_sum[NA+1:2];
      assign pair_sum_carry = level2_carry[NA+1:2];
      assign pair_sum_drop  = |{level2_sum[1:0], level2_carry[1:0]};
    end else begin : gen_diff
      assign pair_diff_sum[v-1]   = level2_sum[NA+1:2];
      assign pair_diff_carry[v-1] = level2_carry[NA+1:2];
      assign pair_diff_drop[v-1]  = |{level2_sum[1:0], level2_carry[1:0]};
    end
  end

  logic [1:0] zero_q;

  for (genvar v = 0; v < 2; v++) begin : gen_ab
    logic [NS-1:0][AbLines-1:0] sel;
    logic [AbLines-1:0][NA-1:0] cand_sum, cand_carry;
    logic [AbLines-1:0] cand_drop;
    logic [NA-1:0] select_sum, select_carry, half_sum, half_carry;
    logic select_drop;
    logic [1:0] top;
    logic zero_now;

    assign sel = (v == 0) ? sel_a_i : sel_b_i;

    assign cand_sum[AbHold] = ab_sum_q[v];
    assign cand_carry[AbHold] = ab_carry_q[v];
    assign cand_drop[AbHold] = 1'b0;

    for (genvar s = 1; s <= 3; s++) begin : gen_shift
      assign cand_sum[AbShift1+s-1]   = ab_sum[v][NA+s-1:s];
      assign cand_carry[AbShift1+s-1] = ab_carry[v][NA+s-1:s];
      assign cand_drop[AbShift1+s-1]  = |{ab_sum_q[v][s-1:0], ab_carry_q[v][s-1:0]};
    end

    assign cand_sum[AbSum] = pair_sum_sum;
    assign cand_carry[AbSum] = pair_sum_carry;
    assign cand_drop[AbSum] = pair_sum_drop;

    assign cand_sum[AbDiff] = pair_diff_sum[v];
    assign cand_carry[AbDiff] = pair_diff_carry[v];
    assign cand_drop[AbDiff] = pair_diff_drop[v];

    assign cand_sum[AbClear] = '0;
    assign cand_carry[AbClear] = '0;
    assign cand_drop[AbClear] = 1'b0;

    assign cand_sum[AbLoad] = (v == 0) ? a0_q[NA-1:0] : b0_q[NA-1:0];
    assign cand_carry[AbLoad] = '0;
    assign cand_drop[AbLoad] = 1'b0;

    assign cand_sum[AbRead] = NA'((NA + 64)'($signed(ab_sum_q[v])) >>> 64);
    assign cand_carry[AbRead] = NA'((NA + 64)'($signed(ab_carry_q[v])) >>> 64);
    assign cand_drop[AbRead] = 1'b0;

    // late select
    always_comb begin
      // The mask is built a whole slice at a time, and the bits above the
      // vector are dropped.
      /* verilator lint_off UNUSEDSIGNAL */
      logic [64*NS-1:0] mask;
      /* verilator lint_on UNUSEDSIGNAL */
      select_sum   = '0;
      select_carry = '0;
      for (int l = 0; l < AbLines; l++) begin
        for (int sl = 0; sl < NS; sl++) mask[sl*64+:64] = {64{sel[sl][l]}};
        select_sum   = select_sum | (cand_sum[l] & mask[NA-1:0]);
        select_carry = select_carry | (cand_carry[l] & mask[NA-1:0]);
      end
    end
    assign select_drop = |(sel[0] & cand_drop);

    // shift correction and normalization, as for the Bezout variables
    assign half_sum = select_sum ^ select_carry;
    assign half_carry = {select_sum[NA-2:0] & select_carry[NA-2:0], select_drop};
    assign top = half_sum[NA-1:NA-2] + half_carry[NA-1:NA-2];

    always_ff @(posedge clk_i) begin
      ab_sum_q[v]   <= {top, half_sum[NA-3:0]};
      ab_carry_q[v] <= {2'b00, half_carry[NA-3:0]};
    end

    // Carry-free zero detect: s + c = 0 exactly when s ^ c equals (s | c) << 1.
    // The flag is cleared for a cycle after any non-iteration select.
    assign zero_now = (ab_sum_q[v] ^ ab_carry_q[v]) ==
        {ab_sum_q[v][NA-2:0] | ab_carry_q[v][NA-2:0], 1'b0};

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        zero_q[v] <= 1'b0;
      end else begin
        zero_q[v] <= zero_now && !(sel[0][AbClear] || sel[0][AbLoad] || sel[0][AbRead]);
      end
    end

    for (genvar sl = 0; sl < NS; sl++) begin : gen_onehot
      `SLX_ASSERT(SelectOneHot, $onehot(sel[sl]), clk_i, rst_ni)
      `SLX_ASSERT(SelectCopiesAgree, sel[sl] == sel[0], clk_i, rst_ni)
    end
  end

  assign zero_a_o = zero_q[0];
  assign zero_b_o = zero_q[1];

  // BEZOUT VARIABLES
  logic [3:0][NB-1:0] bz_sum_q, bz_carry_q;  // u y m n
  logic [1:0][3:0][NB-1:0] shared_sum, shared_carry;  // from u and from m
  logic [1:0][3:0] shared_drop;

  for (genvar v = 0; v < 4; v++) begin : gen_bezout
    localparam bit Minus = (v >= 2);
    localparam bit Primary = (v == 0 || v == 2);
    localparam int unsigned Partner = v ^ 1;
    localparam int unsigned Pair = v / 2;
    // only the primary drives the shared sums
    /* verilator lint_off UNUSEDSIGNAL */
    logic [3:0][NB-1:0] own_shared_sum, own_shared_carry;
    logic [3:0] own_shared_drop;
    /* verilator lint_on UNUSEDSIGNAL */

    slx_red_bezout #(
        .W      (W),
        .Minus  (Minus),
        .Primary(Primary),
        .InitOne(v == 0 || v == 3)
    ) u_var (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .sel_i          (Primary ? sel_u_i : sel_y_i),
        .partner_sum_i  (bz_sum_q[Partner]),
        .partner_carry_i(bz_carry_q[Partner]),
        .mul1_i         (Minus ? a0_q[W-1:0] : b0_q[W-1:0]),
        .mul3_i         (Minus ? a3_q[W+1:0] : b3_q[W+1:0]),
        .shared_sum_o   (own_shared_sum),
        .shared_carry_o (own_shared_carry),
        .shared_drop_o  (own_shared_drop),
        .shared_sum_i   (shared_sum[Pair]),
        .shared_carry_i (shared_carry[Pair]),
        .shared_drop_i  (shared_drop[Pair]),
        .sum_q_o        (bz_sum_q[v]),
        .carry_q_o      (bz_carry_q[v])
    );

    if (Primary) begin : gen_share
      assign shared_sum[Pair]   = own_shared_sum;
      assign shared_carry[Pair] = own_shared_carry;
      assign shared_drop[Pair]  = own_shared_drop;
    end
  end

  // OUTPUTS
  assign a_sum_low_o   = ab_sum_q[0][5:0];
  assign a_carry_low_o = ab_carry_q[0][5:0];
  assign b_sum_low_o   = ab_sum_q[1][5:0];
  assign b_carry_low_o = ab_carry_q[1][5:0];
  assign u_sum_low_o   = bz_sum_q[0][5:0];
  assign u_carry_low_o = bz_carry_q[0][5:0];
  assign y_sum_low_o   = bz_sum_q[1][5:0];
  assign y_carry_low_o = bz_carry_q[1][5:0];

  for (genvar v = 0; v < 2; v++) begin : gen_read_ab
    assign read_word_o[2*v]   = 64'($signed(ab_sum_q[v]));
    assign read_word_o[2*v+1] = 64'($signed(ab_carry_q[v]));
  end

  for (genvar v = 0; v < 4; v++) begin : gen_read_bz
    assign read_word_o[4+2*v]   = 64'($signed(bz_sum_q[v]));
    assign read_word_o[4+2*v+1] = 64'($signed(bz_carry_q[v]));
  end

  assign view_ab_sum_o   = ab_sum_q;
  assign view_ab_carry_o = ab_carry_q;
  assign view_bz_sum_o   = bz_sum_q;
  assign view_bz_carry_o = bz_carry_q;

  // ZEROIZATION
  logic state_cleared;

  assign state_cleared = a0_q == '0 && b0_q == '0 && a3_q == '0 && b3_q == '0 && ab_sum_q == '0 &&
      ab_carry_q == '0 && bz_sum_q == '0 && bz_carry_q == '0 && zero_q == '0;

  `SLX_ASSERT(Zeroized, zeroize_end_i |=> state_cleared, clk_i, rst_ni)

`ifdef SLX_BOUND_CHECK
  // BOUND CHECK, simulation at small W only
  // The state is an iteration state from a load until the next readout or clear.
  logic bound_active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bound_active_q <= 1'b0;
    end else if (sel_a_i[0][AbLoad]) begin
      bound_active_q <= 1'b1;
    end else if (sel_a_i[0][AbRead] || sel_a_i[0][AbClear] || sel_u_i[0][BzRead] ||
                 const_cmd_i != CONST_HOLD) begin
      bound_active_q <= 1'b0;
    end
  end

  slx_bound_check #(
      .W(W)
  ) u_bound_check (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .active_i  (bound_active_q),
      .a0_i      (a0_q[W-1:0]),
      .b0_i      (b0_q[W-1:0]),
      .ab_sum_i  (ab_sum_q),
      .ab_carry_i(ab_carry_q),
      .bz_sum_i  (bz_sum_q),
      .bz_carry_i(bz_carry_q)
  );
`endif

endmodule
