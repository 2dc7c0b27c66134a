// Ordering properties of the completion reorder storage, for proofs and simulation.
`include "slx_assert.svh"

// The bound counts ready cycles from stored to read. The proof harness sets a
// tight one. In simulation it follows the specification: at most the 4 queued
// records and one record of every other context are posted ahead of a stored
// record, and one more ready cycle can pass before its read.
`ifndef SLX_FV_POST_CYCLES
`define SLX_FV_POST_CYCLES 0
`endif

module slx_fv_order_cpl_props #(
    parameter int unsigned NUM_CTX = 8,
    parameter int unsigned PostCycles = `SLX_FV_POST_CYCLES != 0 ? `SLX_FV_POST_CYCLES : NUM_CTX + 5,
    localparam int unsigned CtxIdxBits = (NUM_CTX > 1) ? $clog2(NUM_CTX) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [NUM_CTX-1:0][slx_pkg::IndexBits-1:0] seq_mask_i,
    input logic [NUM_CTX-1:0] restart_i,
    input logic in_valid_i,
    input logic [slx_pkg::CtxBits-1:0] in_ctx_i,
    input logic out_valid_i,
    input logic out_ready_i,
    input logic [slx_pkg::CtxBits-1:0] out_ctx_i,
    input logic [slx_pkg::IndexBits-1:0] out_seq_i,
    input logic [NUM_CTX-1:0] stored_next_i,  // expected entry is stored
    input logic read_i,
    input logic [CtxIdxBits-1:0] read_ctx_i,
    input logic post_space_i  // a post FIFO place left after the read in flight
);

  import slx_pkg::*;

  localparam int unsigned HeldBits = 8;
  localparam int unsigned WaitBits = $clog2(PostCycles + 2);

  // SHADOW COUNTERS
  logic out_take;
  logic [NUM_CTX-1:0][HeldBits-1:0] held_q;  // entries in, records not yet out
  logic [NUM_CTX-1:0][IndexBits-1:0] out_next_q;
  logic [NUM_CTX-1:0][WaitBits-1:0] wait_q;
  logic [NUM_CTX-1:0] out_here;
  logic [NUM_CTX-1:0] in_here;

  assign out_take = out_valid_i && out_ready_i;

  for (genvar c = 0; c < NUM_CTX; c++) begin : gen_ctx
    assign in_here[c]  = in_valid_i && 32'(in_ctx_i) == c;
    assign out_here[c] = out_take && 32'(out_ctx_i) == c;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        held_q[c] <= '0;
        out_next_q[c] <= '0;
        wait_q[c] <= '0;
      end else begin
        held_q[c] <= held_q[c] + HeldBits'(in_here[c]) - HeldBits'(out_here[c]);
        if (restart_i[c]) out_next_q[c] <= '0;
        else if (out_here[c]) out_next_q[c] <= (out_next_q[c] + 1'b1) & seq_mask_i[c];
        if (!stored_next_i[c] || (read_i && 32'(read_ctx_i) == c)) wait_q[c] <= '0;
        else if (out_ready_i && wait_q[c] <= WaitBits'(PostCycles)) wait_q[c] <= wait_q[c] + 1'b1;
      end
    end

    // PROPERTIES
`ifdef FORMAL
    always @(posedge clk_i) begin
      if (rst_ni) begin
        if (out_here[c]) assert (held_q[c] != '0);
        if (out_here[c]) assert (out_seq_i == out_next_q[c]);
        assert (32'(wait_q[c]) < PostCycles);
      end
    end
`else
    `SLX_ASSERT(OutAccepted, out_here[c] |-> held_q[c] != '0, clk_i, rst_ni)
    `SLX_ASSERT(OutInOrder, out_here[c] |-> out_seq_i == out_next_q[c], clk_i, rst_ni)
    `SLX_ASSERT(StoredPosted, 32'(wait_q[c]) < PostCycles, clk_i, rst_ni)
`endif
  end

  // A ready stored entry is read within NUM_CTX cycles with post FIFO space.
  // The simulation form is StoredReadInTurn in slx_cpl_reorder.
`ifdef FORMAL
  logic [NUM_CTX-1:0][CtxIdxBits:0] passed_over_q;

  for (genvar c = 0; c < NUM_CTX; c++) begin : gen_turn
    logic read_here;

    assign read_here = read_i && 32'(read_ctx_i) == c;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) passed_over_q[c] <= '0;
      else if (!stored_next_i[c] || restart_i[c] || read_here) passed_over_q[c] <= '0;
      else if (post_space_i) passed_over_q[c] <= passed_over_q[c] + 1'b1;
    end

    always @(posedge clk_i) begin
      if (rst_ni && stored_next_i[c] && post_space_i && 32'(passed_over_q[c]) == NUM_CTX - 1) begin
        assert (read_here);
      end
    end
  end
`endif

  `SLX_ASSERT_IMM(OutContextInRange, !out_take || 32'(out_ctx_i) < NUM_CTX, clk_i, rst_ni)

endmodule
