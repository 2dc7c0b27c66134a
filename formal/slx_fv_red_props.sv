// Bezout identities, update rules, bounds and termination of the reduction state.
`include "slx_assert.svh"

// A proof enables only the groups it needs, by defining these as 1'b0 or 1'b1.
`ifndef SLX_FV_STEP
`define SLX_FV_STEP 1'b1
`endif
`ifndef SLX_FV_IDENTITY
`define SLX_FV_IDENTITY 1'b1
`endif
`ifndef SLX_FV_TERMINATION
`define SLX_FV_TERMINATION 1'b1
`endif
`ifndef SLX_FV_MN
`define SLX_FV_MN 1'b1
`endif

module slx_fv_red_props
  import slx_core_pkg::*;
#(
    parameter int unsigned W = 8,
    parameter bit CheckStep = `SLX_FV_STEP,
    parameter bit CheckIdentity = `SLX_FV_IDENTITY,
    parameter bit CheckTermination = `SLX_FV_TERMINATION,
    parameter bit CheckMN = `SLX_FV_MN,  // m and n in the update checks
    parameter int unsigned Bound = W + (W >> 1) + (W >> 2),  // N_ct(W)
    localparam int unsigned NA = W + 2,
    localparam int unsigned NB = W + 4
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic [AbLines-1:0]    sel_a_i,
    input logic [AbLines-1:0]    sel_b_i,
    input logic [BzLines-1:0]    sel_u_i,
    input logic [BzLines-1:0]    sel_y_i,
    input logic                  zero_a_i,
    input logic                  zero_b_i,
    input logic [   W-1:0]       a0_i,
    input logic [   W-1:0]       b0_i,
    input logic [   W+1:0]       a3_i,  // 3*a0 and 3*b0 from the CPA
    input logic [   W+1:0]       b3_i,
    input logic [1:0][NA-1:0]    ab_sum_i,
    input logic [1:0][NA-1:0]    ab_carry_i,
    input logic [3:0][NB-1:0]    bz_sum_i,
    input logic [3:0][NB-1:0]    bz_carry_i
);

  localparam int unsigned X = 2 * W + 8;  // every product and sum within the bounds
  localparam int unsigned CountBits = $clog2(Bound + 2) + 1;

  typedef logic signed [X-1:0] value_t;

  // EXACT VALUES
  value_t a, b, u, y, m, n, a0, b0;

  function automatic value_t value_of(input logic [NB-1:0] sum, input logic [NB-1:0] carry,
                                      input int unsigned bits);
    logic [NB-1:0] total;
    total = sum + carry;
    total = total << (NB - bits);
    return X'($signed(total) >>> (NB - bits));
  endfunction

  function automatic value_t magnitude(input value_t value);
    return (value < 0) ? -value : value;
  endfunction

  assign a = value_of(NB'(ab_sum_i[0]), NB'(ab_carry_i[0]), NA);
  assign b = value_of(NB'(ab_sum_i[1]), NB'(ab_carry_i[1]), NA);
  assign u = value_of(bz_sum_i[0], bz_carry_i[0], NB);
  assign y = value_of(bz_sum_i[1], bz_carry_i[1], NB);
  assign m = value_of(bz_sum_i[2], bz_carry_i[2], NB);
  assign n = value_of(bz_sum_i[3], bz_carry_i[3], NB);
  assign a0 = X'(a0_i);
  assign b0 = X'(b0_i);

  // SELECTS
  logic load, leave, hold, iteration;

  assign load = sel_a_i[AbLoad];
  assign leave = sel_a_i[AbRead] || sel_a_i[AbClear] || sel_u_i[BzRead] || sel_u_i[BzClear] ||
      sel_y_i[BzRead] || sel_y_i[BzClear];
  assign hold = sel_a_i[AbHold] && sel_b_i[AbHold];
  assign iteration = !(load || leave);

  // RUN WINDOW
  // The run starts the cycle after the load select and ends at a readout or
  // clear select. cycles_q counts the cycles of the run, holds included.
  logic active_q;
  logic [CountBits-1:0] cycles_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      cycles_q <= '0;
    end else if (load) begin
      active_q <= 1'b1;
      cycles_q <= '0;
    end else if (leave) begin
      active_q <= 1'b0;
    end else if (active_q && cycles_q != '1) begin
      cycles_q <= cycles_q + 1'b1;
    end
  end

  // UPDATE RULES
  // Shift lines 1..14 carry (s, k), sum lines 15..18 and difference lines
  // 19..22 carry k. The expected next state follows the algorithm note.
  function automatic int line_shift(input int line);
    return (line >= BzSum) ? 2 : (line >= BzShift3) ? 3 : (line >= BzShift2) ? 2 : 1;
  endfunction

  function automatic int line_k(input int line);
    if (line >= BzDiff) return line - BzDiff - 1;
    if (line >= BzSum) return line - BzSum - 1;
    if (line >= BzShift3) return line - BzShift3 - 3;
    if (line >= BzShift2) return line - BzShift2 - 1;
    return line - BzShift1;
  endfunction

  value_t next_a, next_b, next_u, next_y, next_m, next_n;
  logic exact, exact_au, exact_mn, consistent;

  always_comb begin
    next_a = a;
    next_b = b;
    next_u = u;
    next_y = y;
    next_m = m;
    next_n = n;
    exact_au = 1'b1;
    exact_mn = 1'b1;
    consistent = (sel_u_i[BzHold] || sel_y_i[BzHold]) && sel_u_i[BzHold] == sel_a_i[AbHold] &&
        sel_y_i[BzHold] == sel_b_i[AbHold] && sel_u_i[BzLines-1:BzClear] == '0 &&
        sel_y_i[BzLines-1:BzClear] == '0;
    for (int line = 1; line <= 22; line++) begin
      int s;
      value_t k, value, bezout_b0, bezout_a0, sum_b0, sum_a0;
      s = line_shift(line);
      k = X'(line_k(line));
      value = '0;
      bezout_b0 = '0;
      bezout_a0 = '0;
      sum_b0 = '0;
      sum_a0 = '0;
      if (line < BzSum) begin
        if (sel_u_i[line]) begin
          value = a;
          bezout_b0 = u + k * b0;
          bezout_a0 = m - k * a0;
          consistent = consistent && sel_a_i[AbShift1+s-1];
          next_a = value >>> s;
          next_u = bezout_b0 >>> s;
          next_m = bezout_a0 >>> s;
          exact_au = (value & X'((1 << s) - 1)) == '0 && (bezout_b0 & X'((1 << s) - 1)) == '0;
          exact_mn = (bezout_a0 & X'((1 << s) - 1)) == '0;
        end
        if (sel_y_i[line]) begin
          value = b;
          bezout_b0 = y + k * b0;
          bezout_a0 = n - k * a0;
          consistent = consistent && sel_b_i[AbShift1+s-1];
          next_b = value >>> s;
          next_y = bezout_b0 >>> s;
          next_n = bezout_a0 >>> s;
          exact_au = (value & X'((1 << s) - 1)) == '0 && (bezout_b0 & X'((1 << s) - 1)) == '0;
          exact_mn = (bezout_a0 & X'((1 << s) - 1)) == '0;
        end
      end else begin
        if (line < BzDiff) begin
          value = a + b;
          sum_b0 = u + y + k * b0;
          sum_a0 = m + n - k * a0;
        end else begin
          value = a - b;
          sum_b0 = u - y + k * b0;
          sum_a0 = m - n - k * a0;
        end
        if (sel_u_i[line]) begin
          consistent = consistent && sel_a_i[(line < BzDiff) ? AbSum : AbDiff];
          next_a = value >>> 2;
          next_u = sum_b0 >>> 2;
          next_m = sum_a0 >>> 2;
          exact_au = value[1:0] == '0 && sum_b0[1:0] == '0;
          exact_mn = sum_a0[1:0] == '0;
        end
        if (sel_y_i[line]) begin
          // b takes (a + b)/4, or the negated difference (b - a)/4
          consistent = consistent && sel_b_i[(line < BzDiff) ? AbSum : AbDiff];
          next_b = (line < BzDiff) ? value >>> 2 : -(value >>> 2);
          next_y = (line < BzDiff) ? sum_b0 >>> 2 : -(sum_b0 >>> 2);
          next_n = (line < BzDiff) ? sum_a0 >>> 2 : -(sum_a0 >>> 2);
          exact_au = value[1:0] == '0 && sum_b0[1:0] == '0;
          exact_mn = sum_a0[1:0] == '0;
        end
      end
    end
  end

  assign exact = exact_au && (!CheckMN || exact_mn);

  value_t expect_a_q, expect_b_q, expect_u_q, expect_y_q, expect_m_q, expect_n_q;
  logic expect_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) expect_valid_q <= 1'b0;
    else expect_valid_q <= active_q && iteration;
  end

  always_ff @(posedge clk_i) begin
    expect_a_q <= next_a;
    expect_b_q <= next_b;
    expect_u_q <= next_u;
    expect_y_q <= next_y;
    expect_m_q <= next_m;
    expect_n_q <= next_n;
  end

  // CHECKS
  logic start, stepped, identity_a, identity_b, bounded, normal, triples;
  logic terminated, zero_held;
  logic zero_seen_q;

  assign start = a == a0 && b == b0 && u == 1 && y == 0 && (!CheckMN || (m == 0 && n == 1));
  assign stepped = a == expect_a_q && b == expect_b_q && u == expect_u_q && y == expect_y_q &&
      (!CheckMN || (m == expect_m_q && n == expect_n_q));
  assign identity_a = u * a0 + m * b0 == a;
  assign identity_b = y * a0 + n * b0 == b;
  assign bounded = magnitude(u) <= b0 && magnitude(y) <= b0 &&
      (!CheckMN || (magnitude(m) <= a0 && magnitude(n) <= a0)) &&
      magnitude(a) <= (X'(1) << W) && magnitude(b) <= (X'(1) << W);
  assign normal = ab_carry_i[0][NA-1:NA-2] == '0 && ab_carry_i[1][NA-1:NA-2] == '0 &&
      bz_carry_i[0][NB-1:NB-2] == '0 && bz_carry_i[1][NB-1:NB-2] == '0 &&
      (!CheckMN || (bz_carry_i[2][NB-1:NB-2] == '0 && bz_carry_i[3][NB-1:NB-2] == '0));
  assign triples = a3_i == (W + 2)'(a0_i) * (W + 2)'(3) && b3_i == (W + 2)'(b0_i) * (W + 2)'(3);
  assign terminated = cycles_q < CountBits'(Bound) || a == 0 || b == 0;
  // a hold before the zero would stretch the run past the bound
  assign zero_held = !hold || zero_seen_q || a == 0 || b == 0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) zero_seen_q <= 1'b0;
    else if (load) zero_seen_q <= 1'b0;
    else if (active_q && (a == 0 || b == 0)) zero_seen_q <= 1'b1;
  end

  // PROPERTIES
  // Start and Step give both identities by induction over the run: each rule
  // adds k*b0*a0 - k*a0*b0 = 0 to u*a0 + m*b0 and divides both sides exactly.
  if (CheckStep) begin : gen_step
`ifdef FORMAL
    always_comb begin
      if (rst_ni && active_q) begin
        Start : assert (cycles_q != '0 || start);
        Step : assert (!expect_valid_q || stepped);
        StepExact : assert (!iteration || exact);
        StepConsistent : assert (!iteration || consistent);
        Bounded : assert (bounded);
        CarryNormal : assert (normal);
        Triples : assert (triples);
      end
    end
`endif
    `SLX_ASSERT(StartC, active_q && cycles_q == '0 |-> start, clk_i, rst_ni)
    `SLX_ASSERT(StepC, active_q && expect_valid_q |-> stepped, clk_i, rst_ni)
    `SLX_ASSERT(StepExactC, active_q && iteration |-> exact && consistent, clk_i, rst_ni)
    `SLX_ASSERT(BoundedC, active_q |-> bounded && normal && triples, clk_i, rst_ni)
  end

  if (CheckIdentity) begin : gen_identity
`ifdef FORMAL
    always_comb begin
      if (rst_ni && active_q) begin
        IdentityA : assert (identity_a);
        IdentityB : assert (identity_b);
      end
    end
`endif
    `SLX_ASSERT(IdentityAC, active_q |-> identity_a, clk_i, rst_ni)
    `SLX_ASSERT(IdentityBC, active_q |-> identity_b, clk_i, rst_ni)
  end

  if (CheckTermination) begin : gen_termination
`ifdef FORMAL
    always_comb begin
      if (rst_ni && active_q) begin
        Terminated : assert (terminated);
        NoHoldBeforeZero : assert (zero_held);
      end
    end
`endif
    `SLX_ASSERT(TerminatedC, active_q |-> terminated, clk_i, rst_ni)
    `SLX_ASSERT(NoHoldBeforeZeroC, active_q |-> zero_held, clk_i, rst_ni)
  end

  // LEMMAS, proved on slx_red alone and checked here in simulation
  logic [1:0][NA-1:0] pair_value;
  logic [1:0][AbLines-1:0] sel_ab;
  logic [1:0] zero_flag;

  assign pair_value[0] = ab_sum_i[0] + ab_carry_i[0];
  assign pair_value[1] = ab_sum_i[1] + ab_carry_i[1];
  assign sel_ab = {sel_b_i, sel_a_i};
  assign zero_flag = {zero_b_i, zero_a_i};

  for (genvar v = 0; v < 2; v++) begin : gen_lemma
    for (genvar s = 1; s <= 3; s++) begin : gen_shift
      `SLX_ASSERT(ShiftExactC, sel_ab[v][AbShift1+s-1] && pair_value[v][s-1:0] == '0 |=>
                  $signed(pair_value[v]) == ($signed($past(pair_value[v])) >>> s), clk_i, rst_ni)
    end
    `SLX_ASSERT(ZeroFlagC, !(sel_ab[v][AbClear] || sel_ab[v][AbLoad] || sel_ab[v][AbRead]) |=>
                zero_flag[v] == ($past(pair_value[v]) == '0), clk_i, rst_ni)
  end

`ifdef FORMAL
  always_comb if (rst_ni) RunReachesZero : cover (active_q && (a == 0 || b == 0));
`endif

endmodule
