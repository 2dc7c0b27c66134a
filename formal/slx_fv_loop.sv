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
      .zeroize_end_i  (1'b0),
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
      .zeroize_end_i(1'b0),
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

  // SELECTS OF AN OP
  // The selects that slx_ctl registers with each op under INIT and ITER.
  logic [AbLines-1:0] op_sel_a, op_sel_b;
  logic [BzLines-1:0] op_sel_u, op_sel_y;

  always_comb begin
    op_sel_a = '0;
    op_sel_b = '0;
    op_sel_u = '0;
    op_sel_y = '0;
    if (u_ctl.op_q[OpInit]) begin
      op_sel_a[AbLoad] = 1'b1;
      op_sel_b[AbLoad] = 1'b1;
      op_sel_u[BzInit] = 1'b1;
      op_sel_y[BzInit] = 1'b1;
    end else if (u_ctl.op_q[OpHold]) begin
      op_sel_a[AbHold] = 1'b1;
      op_sel_b[AbHold] = 1'b1;
      op_sel_u[BzHold] = 1'b1;
      op_sel_y[BzHold] = 1'b1;
    end
    for (int line = 1; line <= 22; line++) begin
      int ab_line;
      ab_line = (line >= BzDiff) ? AbDiff : (line >= BzSum) ? AbSum :
          (line >= BzShift3) ? AbShift1 + 2 : (line >= BzShift2) ? AbShift1 + 1 : AbShift1;
      if (u_ctl.op_q[OpSideA+line]) begin
        op_sel_a[ab_line] = 1'b1;
        op_sel_b[AbHold] = 1'b1;
        op_sel_u[line] = 1'b1;
        op_sel_y[BzHold] = 1'b1;
      end
      if (u_ctl.op_q[OpSideB+line]) begin
        op_sel_a[AbHold] = 1'b1;
        op_sel_b[ab_line] = 1'b1;
        op_sel_u[BzHold] = 1'b1;
        op_sel_y[line] = 1'b1;
      end
    end
  end

  logic tables;

  always_comb begin
    tables = 1'b1;
    for (int ki = 0; ki < 8; ki++) begin
      tables = tables && u_ctl.kb0_q[ki] == 6'(b0_q[5:0] * 6'(ki - 3)) &&
          u_ctl.neg_vb0_q[ki] == 3'(-(b0_q[2:0] * 3'(ki)));
    end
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

  // Run invariants, which make the Bezout run proof one-step inductive. The
  // selects are exactly the function of the op in flight that slx_ctl
  // computes, the tables follow b0, and the run window follows the phases.
  always_comb begin
    if (rst_ni) begin
      PhaseKnown : assert (phase_q != 2'd3);
      if (phase_q != PH_ITER) begin
        NoRunBeforeIter : assert (!u_red.u_fv_props.active_q);
      end
      if (phase_q == PH_LOAD) begin
        ClearAfterReset : assert (u_ctl.op_q[OpHold] &&
                                  u_red.sel_a_i[0] == AbLines'(1) << AbClear &&
                                  u_red.sel_u_i[0] == BzLines'(1) << BzClear);
      end
      if (phase_q == PH_INIT) begin
        HoldBeforeInit : assert (u_ctl.op_q[OpHold]);
      end
      if (phase_q == PH_ITER) begin
        TablesFollowB0 : assert (tables);
        LoadOpensRun : assert (u_red.u_fv_props.active_q != u_ctl.op_q[OpInit]);
      end
      if (phase_q != PH_LOAD) begin
        SelectsFollowOp : assert (u_red.sel_a_i[0] == op_sel_a && u_red.sel_b_i[0] == op_sel_b &&
                                  u_red.sel_u_i[0] == op_sel_u && u_red.sel_y_i[0] == op_sel_y);
      end
    end
  end

  // AFTER THE ZERO
  // Once slx_ctl has seen the zero, it issues only holds and the values stay,
  // so whatever holds at that point holds on every later cycle.
  logic seen_q, hold_q;
  logic signed [2*W+7:0] a_q, b_q, u_q, y_q, m_q, n_q;
  logic sel_hold;

  assign sel_hold = u_red.sel_a_i[0] == AbLines'(1) << AbHold &&
      u_red.sel_b_i[0] == AbLines'(1) << AbHold && u_red.sel_u_i[0] == BzLines'(1) << BzHold &&
      u_red.sel_y_i[0] == BzLines'(1) << BzHold;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q <= 1'b0;
      hold_q <= 1'b0;
    end else begin
      seen_q <= phase_q == PH_ITER && u_ctl.zero_seen_q;
      hold_q <= sel_hold;
    end
  end

  always_ff @(posedge clk_i) begin
    a_q <= u_red.u_fv_props.a;
    b_q <= u_red.u_fv_props.b;
    u_q <= u_red.u_fv_props.u;
    y_q <= u_red.u_fv_props.y;
    m_q <= u_red.u_fv_props.m;
    n_q <= u_red.u_fv_props.n;
  end

  always_comb begin
    if (rst_ni) begin
`ifdef SLX_FV_AFTER
      if (seen_q) begin
        ZeroSeenStays : assert (u_ctl.zero_seen_q);
        OnlyHoldsAfterZero : assert (sel_hold);
      end
      if (hold_q && u_red.u_fv_props.active_q) begin
        HoldKeepsValues : assert (u_red.u_fv_props.a == a_q && u_red.u_fv_props.b == b_q &&
                                  u_red.u_fv_props.u == u_q && u_red.u_fv_props.y == y_q &&
                                  (!u_red.u_fv_props.CheckMN ||
                                   (u_red.u_fv_props.m == m_q && u_red.u_fv_props.n == n_q)));
      end
`endif
    end
  end

endmodule
