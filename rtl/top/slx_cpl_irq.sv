// Completion interrupt coalescing by count and timeout, per context.
`include "slx_assert.svh"

module slx_cpl_irq #(
    parameter int unsigned NUM_CTX = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [NUM_CTX-1:0] restart_i,  // context enabled, drop what is pending

    input logic                        notice_valid_i,
    input logic [slx_pkg::CtxBits-1:0] notice_ctx_i,
    input logic                        notice_irq_i,    // descriptor irq flag

    input logic [ 7:0] coal_count_i,
    input logic [15:0] coal_timeout_i,

    output logic [NUM_CTX-1:0] irq_done_o  // pulse per interrupt event
);

  // SETTINGS
  logic [ 7:0] count_limit;
  logic [15:0] timeout_last;  // timer value of the last waiting cycle
  logic        timer_on;

  assign count_limit = (coal_count_i == '0) ? 8'd1 : coal_count_i;
  assign timeout_last = coal_timeout_i - 1'b1;
  assign timer_on = (coal_timeout_i != '0);

  // PER CONTEXT
  logic [NUM_CTX-1:0][ 7:0] pending_q;  // completions not yet reported
  logic [NUM_CTX-1:0][15:0] timer_q;  // cycles since the first of them
  logic [NUM_CTX-1:0]       event_q;

  for (genvar c = 0; c < NUM_CTX; c++) begin : gen_ctx
    logic       hit;
    logic [7:0] pending_next;
    logic       fire;

    assign hit = notice_valid_i && (32'(notice_ctx_i) == c);
    assign pending_next = pending_q[c] + 8'(hit && pending_q[c] != 8'hFF);
    assign fire = (hit && (notice_irq_i || pending_next >= count_limit)) ||
                  (pending_q[c] != '0 && timer_on && timer_q[c] >= timeout_last);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pending_q[c] <= '0;
        timer_q[c]   <= '0;
        event_q[c]   <= 1'b0;
      end else if (restart_i[c]) begin
        pending_q[c] <= '0;
        timer_q[c]   <= '0;
        event_q[c]   <= 1'b0;
      end else begin
        event_q[c] <= fire;
        if (fire) begin
          pending_q[c] <= '0;
          timer_q[c]   <= '0;
        end else begin
          pending_q[c] <= pending_next;
          if (pending_q[c] != '0) timer_q[c] <= timer_q[c] + 1'b1;
        end
      end
    end
  end

  assign irq_done_o = event_q;

  // ASSERTIONS
  `SLX_ASSERT(NoticeContextInRange, !notice_valid_i || 32'(notice_ctx_i) < NUM_CTX, clk_i, rst_ni)
  `SLX_ASSERT(NoEventWhenIdle, (event_q & ~$past(restart_i)) == '0 || $past(notice_valid_i)
              || $past(pending_q != '0), clk_i, rst_ni)

endmodule
