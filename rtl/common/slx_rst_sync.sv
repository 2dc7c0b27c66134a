// Reset synchronizer with asynchronous assertion and synchronous release.
`include "slx_assert.svh"

module slx_rst_sync #(
    parameter int unsigned Stages = 2  // 2 or 3
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  if (Stages < 2 || Stages > 3) begin : gen_stages_check
    $fatal(1, "slx_rst_sync: Stages %0d must be 2 or 3", Stages);
  end

  // The assertion below samples the synchronized reset on the clock, which
  // the linter reports as a mixed use of an asynchronously reset flop.
  /* verilator lint_off SYNCASYNCNET */
  logic [Stages-1:0] sync_q;
  /* verilator lint_on SYNCASYNCNET */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) sync_q <= '0;
    else sync_q <= {sync_q[Stages-2:0], 1'b1};
  end

  assign rst_no = sync_q[Stages-1];

  // ASSERTIONS
  `SLX_ASSERT(HeldInReset, rst_ni || !rst_no, clk_i, 1'b1)
  `SLX_ASSERT_KNOWN(OutputKnown, rst_no, clk_i, rst_ni)

endmodule
