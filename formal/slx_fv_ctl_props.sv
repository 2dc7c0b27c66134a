// Consistency of the registered control in slx_ctl, the induction helper of the update rules.
`include "slx_assert.svh"

module slx_fv_ctl_props
  import slx_core_pkg::*;
(
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic [5:0]             b0_low_i,
    input logic [OpCount-1:0]     op_i,
    input logic [AbLines-1:0]     sel_a_i,
    input logic [AbLines-1:0]     sel_b_i,
    input logic [BzLines-1:0]     sel_u_i,
    input logic [BzLines-1:0]     sel_y_i,
    input logic [7:0][5:0]        kb0_i,
    input logic [7:0][2:0]        neg_vb0_i
);

  logic running, onehot, tables, matched;

  // the op in flight is the INIT load or an update, whose successor is decoded from the tables
  assign running = !op_i[OpHold];
  assign onehot = op_i != '0 && (op_i & (op_i - 1'b1)) == '0;

  always_comb begin
    tables = 1'b1;
    for (int ki = 0; ki < 8; ki++) begin
      tables = tables && kb0_i[ki] == 6'(b0_low_i * 6'(ki - 3)) &&
          neg_vb0_i[ki] == 3'(-(b0_low_i[2:0] * 3'(ki)));
    end
    matched = op_i[OpInit] == sel_a_i[AbLoad] && op_i[OpInit] == sel_b_i[AbLoad];
    for (int line = 1; line <= 22; line++) begin
      matched = matched && op_i[OpSideA+line] == sel_u_i[line] &&
          op_i[OpSideB+line] == sel_y_i[line];
    end
  end

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      OpOneHot : assert (onehot);
      OpMatchesSelects : assert (matched);
      TablesMatchB0 : assert (!running || tables);
    end
  end
`endif
  `SLX_ASSERT(OpOneHotC, onehot && matched, clk_i, rst_ni)
  `SLX_ASSERT(TablesMatchB0C, running |-> tables, clk_i, rst_ni)

endmodule
