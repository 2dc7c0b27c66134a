// Two-flop synchronizer.
`include "slx_assert.svh"

module slx_sync #(
    parameter int unsigned Width = 1,
    parameter logic [Width-1:0] ResetValue = '0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [Width-1:0] data_i,
    output logic [Width-1:0] data_o
);

  // Each bit is synchronized alone, so a multi-bit input must be a set of
  // independent flags or change by at most one bit at a time.
  logic [Width-1:0] first_q;
  logic [Width-1:0] second_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q  <= ResetValue;
      second_q <= ResetValue;
    end else begin
      first_q  <= data_i;
      second_q <= first_q;
    end
  end

  assign data_o = second_q;

  // ASSERTIONS
  `SLX_ASSERT_KNOWN(OutputKnown, data_o, clk_i, rst_ni)

endmodule
