// Acceptance order and abort progress of the submission rings, for proofs and simulation.
`include "slx_assert.svh"

// Simulation partners answer slowly, so their bound is loose. Proof harnesses set a
// tight one together with their latency rules.
`ifndef SLX_FV_ABORT_CYCLES
`define SLX_FV_ABORT_CYCLES 1024
`endif

module slx_fv_order_ring_props #(
    parameter int unsigned NUM_CTX = 8,
    parameter int unsigned AbortCycles = `SLX_FV_ABORT_CYCLES,  // longest abort, C of the full bound
    parameter int unsigned AbortBursts = 0  // k of the full bound, 0 for a fixed bound
) (
    input logic clk_i,
    input logic rst_ni,

    input slx_pkg::slx_ctx_cfg_t [NUM_CTX-1:0] cfg_i,
    input slx_pkg::slx_ctx_status_t [NUM_CTX-1:0] status_i,
    input logic disp_pop_i,  // descriptor leaves the buffer for a core
    input logic [slx_pkg::CtxBits-1:0] disp_ctx_i,
    input logic [slx_pkg::IndexBits-1:0] disp_seq_i,
    input logic err_pop_i,  // descriptor leaves the buffer for the error path
    input logic [slx_pkg::CtxBits-1:0] err_ctx_i,
    input logic [slx_pkg::IndexBits-1:0] err_seq_i,

    input logic [31:0] latency_i  // L, longest burst latency so far
);

  import slx_pkg::*;

  localparam bit FullBound = AbortBursts != 0;
  localparam int unsigned AbortBits = FullBound ? 32 : $clog2(AbortCycles + 2);

  for (genvar c = 0; c < NUM_CTX; c++) begin : gen_ctx
    logic [IndexBits-1:0] cq_mask;
    logic [IndexBits-1:0] outstanding;
    logic [IndexBits-1:0] pop_offset;
    logic enable_rise;
    logic pop_here;
    logic [IndexBits-1:0] pop_seq;
    logic aborting;
    logic [IndexBits-1:0] next_seq_q;
    logic [AbortBits-1:0] abort_cycles_q;
    logic abort_over;

    assign cq_mask = IndexBits'((32'd2 << cfg_i[c].cq_log2) - 1);
    assign outstanding = (status_i[c].cq_reserved - status_i[c].cq_tail) & cq_mask;
    assign pop_offset = (pop_seq - status_i[c].cq_tail) & cq_mask;
    assign enable_rise = status_i[c].state == CTX_DISABLED && cfg_i[c].enable;
    assign pop_here = (disp_pop_i && 32'(disp_ctx_i) == c) || (err_pop_i && 32'(err_ctx_i) == c);
    assign pop_seq = (err_pop_i && 32'(err_ctx_i) == c) ? err_seq_i : disp_seq_i;
    assign aborting = status_i[c].state == CTX_ABORTING;

    // ABORT LIMIT
    if (FullBound) begin : gen_full
      logic [63:0] limit;

      // L only grows during an abort, so the limit is checked every cycle with
      // the value seen so far. It is never looser than the same bound taken at
      // the end of the run.
      assign limit = 64'(AbortCycles) + 64'(AbortBursts) * 64'(latency_i);
      assign abort_over = 64'(abort_cycles_q) >= limit;
    end else begin : gen_fixed
      assign abort_over = 32'(abort_cycles_q) >= AbortCycles;
    end

    // SHADOW SEQUENCE
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        next_seq_q <= '0;
        abort_cycles_q <= '0;
      end else begin
        if (enable_rise) next_seq_q <= '0;
        else if (pop_here) next_seq_q <= (next_seq_q + 1'b1) & cq_mask;
        if (!aborting) abort_cycles_q <= '0;
        else if (FullBound ? !(&abort_cycles_q) : 32'(abort_cycles_q) <= AbortCycles)
          abort_cycles_q <= abort_cycles_q + 1'b1;
      end
    end

    // PROPERTIES
`ifdef FORMAL
    always @(posedge clk_i) begin
      if (rst_ni) begin
        if (pop_here) PopInOrder : assert (pop_seq == next_seq_q);
        if (pop_here) PopReserved : assert (pop_offset < outstanding);
        AbortEnds : assert (!abort_over);
      end
    end
`else
    `SLX_ASSERT(PopInOrder, pop_here |-> pop_seq == next_seq_q, clk_i, rst_ni)
    `SLX_ASSERT(PopReserved, pop_here |-> pop_offset < outstanding, clk_i, rst_ni)
    `SLX_ASSERT(AbortEnds, !abort_over, clk_i, rst_ni)
`endif
  end

endmodule
