// One Bezout variable: candidate trees, late-select mux, shift correction and state.
`include "slx_assert.svh"

module slx_red_bezout
  import slx_core_pkg::*;
#(
    parameter int unsigned W = 64,
    parameter bit Minus = 1'b0,  // m and n take v - k*a0, u and y take v + k*b0
    parameter bit Primary = 1'b1,  // u and m own the shared sum trees
    parameter bit InitOne = 1'b1,  // u and n start at 1
    localparam int unsigned N = W + 4,
    localparam int unsigned NS = slx_slices(W)
) (
    input logic clk_i,
    input logic rst_ni, // assertions only

    input logic [NS-1:0][BzLines-1:0] sel_i,

    input logic [N-1:0] partner_sum_i,
    input logic [N-1:0] partner_carry_i,
    input logic [W-1:0] mul1_i,  // b0 for u and y, a0 for m and n
    input logic [W+1:0] mul3_i,

    // shared sum candidates, driven by the primary and used by the other side
    output logic [3:0][N-1:0] shared_sum_o,
    output logic [3:0][N-1:0] shared_carry_o,
    output logic [3:0]        shared_drop_o,
    input  logic [3:0][N-1:0] shared_sum_i,
    input  logic [3:0][N-1:0] shared_carry_i,
    input  logic [3:0]        shared_drop_i,

    output logic [N-1:0] sum_q_o,
    output logic [N-1:0] carry_q_o
);

  // Trees run 3 bits wider than the state, so the bits that a shift by 3
  // moves into the state are exact even when the wider sum wraps.
  localparam int unsigned T = N + 3;

  logic [N-1:0] sum_q, carry_q;
  logic [T-1:0] own_sum, own_carry;
  logic [T-2:0] partner_sum, partner_carry;  // sum and difference trees only

  assign own_sum = T'($signed(sum_q));
  assign own_carry = T'($signed(carry_q));
  assign partner_sum = (T - 1)'($signed(partner_sum_i));
  assign partner_carry = (T - 1)'($signed(partner_carry_i));

  // CONSTANT MULTIPLES
  logic [4:0][T-1:0] multiple;  // index |k|, 0 unused

  assign multiple[0] = '0;
  assign multiple[1] = T'(mul1_i);
  assign multiple[2] = T'(mul1_i) << 1;
  assign multiple[3] = T'(mul3_i);
  assign multiple[4] = T'(mul1_i) << 2;

  // term and slot for a signed multiple -4..4; a negative one is inverted and
  // its +1 goes into the free carry slot
  function automatic logic [T-1:0] term_of(input int kappa, input logic [4:0][T-1:0] mult);
    return (kappa < 0) ? ~mult[-kappa] : mult[kappa];
  endfunction

  // CANDIDATES
  logic [BzLines-1:0][N-1:0] cand_sum, cand_carry;
  logic [BzLines-1:0] cand_drop;

  assign cand_sum[BzHold] = sum_q;
  assign cand_carry[BzHold] = carry_q;
  assign cand_drop[BzHold] = 1'b0;

  assign cand_sum[BzClear] = '0;
  assign cand_carry[BzClear] = '0;
  assign cand_drop[BzClear] = 1'b0;

  assign cand_sum[BzInit] = N'(InitOne);
  assign cand_carry[BzInit] = '0;
  assign cand_drop[BzInit] = 1'b0;

  assign cand_sum[BzRead] = N'((N + 64)'($signed(sum_q)) >>> 64);
  assign cand_carry[BzRead] = N'((N + 64)'($signed(carry_q)) >>> 64);
  assign cand_drop[BzRead] = 1'b0;

  // Shift trees v + k*X (v - k*X for m and n), k = -3..4
  logic [7:0][T-1:0] shift_tree_sum, shift_tree_carry;

  for (genvar ki = 0; ki < 8; ki++) begin : gen_shift_tree
    localparam int K = ki - 3;
    localparam int Kappa = Minus ? -K : K;
    if (K == 0) begin : gen_plain
      assign shift_tree_sum[ki]   = own_sum;
      assign shift_tree_carry[ki] = own_carry;
    end else begin : gen_tree
      logic unused_top;
      slx_csa #(
          .Width(T)
      ) u_csa (
          .x_i        (own_sum),
          .y_i        (own_carry),
          .z_i        (term_of(Kappa, multiple)),
          .slot_i     (Kappa < 0),
          .sum_o      (shift_tree_sum[ki]),
          .carry_o    (shift_tree_carry[ki]),
          .carry_out_o(unused_top)
      );
    end
  end

  for (genvar s = 1; s <= 3; s++) begin : gen_shift
    for (genvar ki = 0; ki < 8; ki++) begin : gen_k
      localparam int K = ki - 3;
      localparam int Low = (s == 1) ? 0 : (s == 2) ? -1 : -3;
      localparam int High = (s == 1) ? 1 : (s == 2) ? 2 : 4;
      if (K >= Low && K <= High) begin : gen_cand
        localparam int unsigned Line = bz_shift_line(s, K);
        assign cand_sum[Line]   = shift_tree_sum[ki][N+s-1:s];
        assign cand_carry[Line] = shift_tree_carry[ki][N+s-1:s];
        assign cand_drop[Line]  = |{shift_tree_sum[ki][s-1:0], shift_tree_carry[ki][s-1:0]};
      end
    end
  end

  // Quarter trees (v + p + k*X)/4 and (v - p + k*X)/4, k = -1..2. The sum
  // trees are owned by the primary and shared with the other side, whose own
  // difference trees give the negated primary candidate, (v - p - k*X)/4.
  logic [7:0][N-1:0] quarter_sum, quarter_carry;
  logic [7:0] quarter_drop;

  for (genvar qi = 0; qi < 8; qi++) begin : gen_quarter_tree
    localparam bit Diff = qi >= 4;
    localparam int K = qi % 4 - 1;
    localparam int Kappa = (Minus ^ (Diff && !Primary)) ? -K : K;
    if (Diff || Primary) begin : gen_tree
      logic [T-2:0] partner_sum_term, partner_carry_term;
      logic [T-2:0] level1_sum, level1_carry, level2_sum, level2_carry;
      logic [T-2:0] level3_sum, level3_carry;
      logic [  2:0] unused_top;
      /* verilator lint_off UNUSEDSIGNAL */
      logic [T-1:0] term;  // the top bit is not needed by a shift by 2
      /* verilator lint_on UNUSEDSIGNAL */

      assign partner_sum_term = Diff ? ~partner_sum : partner_sum;
      assign partner_carry_term = Diff ? ~partner_carry : partner_carry;
      assign term = term_of(Kappa, multiple);

      slx_csa #(
          .Width(T - 1)
      ) u_level1 (
          .x_i        (own_sum[T-2:0]),
          .y_i        (own_carry[T-2:0]),
          .z_i        (partner_sum_term),
          .slot_i     (Diff),
          .sum_o      (level1_sum),
          .carry_o    (level1_carry),
          .carry_out_o(unused_top[0])
      );

      slx_csa #(
          .Width(T - 1)
      ) u_level2 (
          .x_i        (level1_sum),
          .y_i        (level1_carry),
          .z_i        (partner_carry_term),
          .slot_i     (Diff),
          .sum_o      (level2_sum),
          .carry_o    (level2_carry),
          .carry_out_o(unused_top[1])
      );

      slx_csa #(
          .Width(T - 1)
      ) u_level3 (
          .x_i        (level2_sum),
          .y_i        (level2_carry),
          .z_i        (term[T-2:0]),
          .slot_i     (Kappa < 0),
          .sum_o      (level3_sum),
          .carry_o    (level3_carry),
          .carry_out_o(unused_top[2])
      );

      assign quarter_sum[qi]   = level3_sum[N+1:2];
      assign quarter_carry[qi] = level3_carry[N+1:2];
      assign quarter_drop[qi]  = |{level3_sum[1:0], level3_carry[1:0]};
    end else begin : gen_shared
      assign quarter_sum[qi]   = '0;
      assign quarter_carry[qi] = '0;
      assign quarter_drop[qi]  = 1'b0;
    end
  end

  assign shared_sum_o   = quarter_sum[3:0];
  assign shared_carry_o = quarter_carry[3:0];
  assign shared_drop_o  = quarter_drop[3:0];

  for (genvar ki = 0; ki < 4; ki++) begin : gen_quarter_cand
    assign cand_sum[BzSum+ki]    = Primary ? quarter_sum[ki] : shared_sum_i[ki];
    assign cand_carry[BzSum+ki]  = Primary ? quarter_carry[ki] : shared_carry_i[ki];
    assign cand_drop[BzSum+ki]   = Primary ? quarter_drop[ki] : shared_drop_i[ki];
    assign cand_sum[BzDiff+ki]   = quarter_sum[4+ki];
    assign cand_carry[BzDiff+ki] = quarter_carry[4+ki];
    assign cand_drop[BzDiff+ki]  = quarter_drop[4+ki];
  end

  // LATE SELECT
  logic [N-1:0] select_sum, select_carry;
  logic select_drop;

  // Each line is masked by its select bit of the owning slice, then the
  // lines are ORed, so the loops stay short for any W.
  always_comb begin
    // The mask is built a whole slice at a time, and the bits above the
    // vector are dropped.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [64*NS-1:0] mask;
    /* verilator lint_on UNUSEDSIGNAL */
    select_sum   = '0;
    select_carry = '0;
    for (int l = 0; l < BzLines; l++) begin
      for (int sl = 0; sl < NS; sl++) mask[sl*64+:64] = {64{sel_i[sl][l]}};
      select_sum   = select_sum | (cand_sum[l] & mask[N-1:0]);
      select_carry = select_carry | (cand_carry[l] & mask[N-1:0]);
    end
  end
  assign select_drop = |(sel_i[0] & cand_drop);

  // SHIFT CORRECTION AND NORMALIZATION
  // A half-adder row frees bit 0 of the carry vector for the dropped carry.
  // The top two bits of both vectors are then folded into the sum vector,
  // which is exact because every value stays within +-2^(N-2).
  logic [N-1:0] half_sum, half_carry, sum_d, carry_d;
  logic [1:0] top;

  assign half_sum = select_sum ^ select_carry;
  assign half_carry = {select_sum[N-2:0] & select_carry[N-2:0], select_drop};
  assign top = half_sum[N-1:N-2] + half_carry[N-1:N-2];
  assign sum_d = {top, half_sum[N-3:0]};
  assign carry_d = {2'b00, half_carry[N-3:0]};

  always_ff @(posedge clk_i) begin
    sum_q   <= sum_d;
    carry_q <= carry_d;
  end

  assign sum_q_o   = sum_q;
  assign carry_q_o = carry_q;

  // ASSERTIONS
  for (genvar sl = 0; sl < NS; sl++) begin : gen_onehot
    `SLX_ASSERT(SelectOneHot, $onehot(sel_i[sl]), clk_i, rst_ni)
    `SLX_ASSERT(SelectCopiesAgree, sel_i[sl] == sel_i[0], clk_i, rst_ni)
  end

endmodule
