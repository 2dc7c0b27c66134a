// Parity check of the job token of a result taken from a core.
`include "slx_assert.svh"

module slx_cpl_token
  import slx_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic       take_i,
    input slx_job_t   job_i,
    input logic       job_parity_i,
    input slx_route_t route_i,

    output logic       error_o,  // the token taken in the last cycle failed its parity
    output slx_route_t route_o   // route of that result
);

  // The parity is reduced from the port into error_q only. Nothing taken in
  // the same cycle depends on it, and slx_cpl_slots corrects the entry from
  // error_q in the next cycle.
  logic error_q;
  slx_route_t route_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_q <= 1'b0;
      route_q <= '0;
    end else begin
      error_q <= take_i && ^{job_i, job_parity_i};
      if (take_i) route_q <= route_i;
    end
  end

  assign error_o = error_q;
  assign route_o = route_q;

  // ASSERTIONS
  `SLX_ASSERT_KNOWN(ErrorKnown, error_q, clk_i, rst_ni)
  `SLX_COVER(TokenFault, error_q, clk_i, rst_ni)

endmodule
