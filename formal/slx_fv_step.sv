// Proof harness: one update of slx_red from a free state within the bounds.
`include "slx_assert.svh"

module slx_fv_step
  import slx_core_pkg::*;
#(
    parameter int unsigned W = 8
) (
    input logic               clk_i,
    input logic [AbLines-1:0] sel_a_i,  // selects of the first step
    input logic [AbLines-1:0] sel_b_i,
    input logic [BzLines-1:0] sel_u_i,
    input logic [BzLines-1:0] sel_y_i
);

  localparam int unsigned NS = slx_slices(W);

  // SELECTS: free in the first step, a readout in the second
  logic first_q = 1'b1;
  logic [AbLines-1:0] sel_a, sel_b;
  logic [BzLines-1:0] sel_u, sel_y;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  assign sel_a = first_q ? sel_a_i : AbLines'(1) << AbRead;
  assign sel_b = first_q ? sel_b_i : AbLines'(1) << AbRead;
  assign sel_u = first_q ? sel_u_i : BzLines'(1) << BzRead;
  assign sel_y = first_q ? sel_y_i : BzLines'(1) << BzRead;

  slx_red #(
      .W(W)
  ) u_red (
      .clk_i          (clk_i),
      .rst_ni         (1'b1),
      .zeroize_end_i  (1'b0),
      .sel_a_i        ({NS{sel_a}}),
      .sel_b_i        ({NS{sel_b}}),
      .sel_u_i        ({NS{sel_u}}),
      .sel_y_i        ({NS{sel_y}}),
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
      .read_word_o    ()
  );

  // ASSUMPTIONS, on the free start state only
  // The state is a run state within the bounds of the algorithm note, with
  // b0 odd and the triples loaded, and the selects either load the job or
  // apply one update rule whose divisions are exact. The bound properties
  // then check the result (Start after a load, Step after an update).
  logic init;
`ifdef SLX_FV_LINES
  // lines of group n: 1 shift by 1, 2 shift by 2, 3 shift by 3, 4 sum, 5 difference
  localparam logic [BzLines-1:0] LineMask =
      (`SLX_FV_LINES) == 1 ? BzLines'(32'h3 << BzShift1) :
      (`SLX_FV_LINES) == 2 ? BzLines'(32'hf << BzShift2) :
      (`SLX_FV_LINES) == 3 ? BzLines'(32'hff << BzShift3) :
      (`SLX_FV_LINES) == 4 ? BzLines'(32'hf << BzSum) : BzLines'(32'hf << BzDiff);
`endif

  assign init = sel_a_i[AbLoad] && sel_b_i[AbLoad] && sel_u_i[BzInit] && sel_y_i[BzInit];

  always_comb begin
    if (first_q) begin
      assume (u_red.u_fv_props.active_q && u_red.u_fv_props.cycles_q != '0 &&
              !u_red.u_fv_props.expect_valid_q);
      assume (u_red.u_fv_props.bounded && u_red.u_fv_props.normal &&
              u_red.u_fv_props.triples && u_red.b0_q[0] && u_red.a0_q[W-1:0] != '0 &&
              u_red.a0_q[63:W] == '0 &&
              u_red.b0_q[63:W] == '0);
      assume (init || (u_red.u_fv_props.iteration && u_red.u_fv_props.exact &&
                       u_red.u_fv_props.consistent));
`ifdef SLX_FV_LINES
      // a long proof is split into groups of update lines, 0 being the load
      assume ((`SLX_FV_LINES) == 0 ? init : !init && (sel_u_i[BzHold] || sel_y_i[BzHold]) &&
              ((sel_u_i | sel_y_i) & ~BzLines'(1) & LineMask) != '0);
`endif
      assume (sel_a_i != '0 && (sel_a_i & (sel_a_i - 1'b1)) == '0);
      assume (sel_b_i != '0 && (sel_b_i & (sel_b_i - 1'b1)) == '0);
      assume (sel_u_i != '0 && (sel_u_i & (sel_u_i - 1'b1)) == '0);
      assume (sel_y_i != '0 && (sel_y_i & (sel_y_i - 1'b1)) == '0);
    end
  end

endmodule
