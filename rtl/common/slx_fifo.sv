// Synchronous FIFO with flop storage and valid/ready on both sides.
`include "slx_assert.svh"

module slx_fifo #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 4,  // power of two, at least 2
    parameter type T = logic [Width-1:0],
    parameter bit ZeroOnPop = 1'b0,  // clear an entry as it leaves
    localparam int unsigned CountBits = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i, // drops every entry, a push in the same cycle included

    input  logic push_valid_i,
    output logic push_ready_o,
    input  T     push_data_i,

    output logic pop_valid_o,
    input  logic pop_ready_i,
    output T     pop_data_o,

    output logic [CountBits-1:0] count_o,
    output logic                 full_o,
    output logic                 empty_o
);

  localparam int unsigned PtrBits = $clog2(Depth);

  if (Depth < 2 || (Depth & (Depth - 1)) != 0) begin : gen_depth_check
    $fatal(1, "slx_fifo: Depth %0d must be a power of two of at least 2", Depth);
  end

  // POINTERS
  // The extra top bit tells a full FIFO from an empty one.
  logic [PtrBits:0] write_ptr_d, write_ptr_q;
  logic [PtrBits:0] read_ptr_d, read_ptr_q;
  logic active_q;  // low in reset and in the first cycle after it
  logic push;
  logic pop;

  assign count_o = CountBits'(write_ptr_q - read_ptr_q);
  assign empty_o = (write_ptr_q == read_ptr_q);
  assign full_o = (write_ptr_q[PtrBits] != read_ptr_q[PtrBits]) &&
                  (write_ptr_q[PtrBits-1:0] == read_ptr_q[PtrBits-1:0]);

  assign push_ready_o = active_q && !full_o;
  assign pop_valid_o = !empty_o;
  assign push = push_valid_i && push_ready_o;
  assign pop = pop_valid_o && pop_ready_i;

  always_comb begin
    write_ptr_d = write_ptr_q;
    read_ptr_d  = read_ptr_q;
    if (clear_i) begin
      write_ptr_d = '0;
      read_ptr_d  = '0;
    end else begin
      if (push) write_ptr_d = write_ptr_q + 1'b1;
      if (pop) read_ptr_d = read_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      active_q <= 1'b0;
    end else begin
      write_ptr_q <= write_ptr_d;
      read_ptr_q <= read_ptr_d;
      active_q <= 1'b1;
    end
  end

  // STORAGE
  T storage_q[Depth];

  always_ff @(posedge clk_i) begin
    if (push && !clear_i) storage_q[write_ptr_q[PtrBits-1:0]] <= push_data_i;
    if (ZeroOnPop && pop) storage_q[read_ptr_q[PtrBits-1:0]] <= '0;
  end

  assign pop_data_o = storage_q[read_ptr_q[PtrBits-1:0]];

  // ASSERTIONS
  `SLX_ASSERT_KNOWN(PushValidKnown, push_valid_i, clk_i, rst_ni)
  `SLX_ASSERT_KNOWN(PopReadyKnown, pop_ready_i, clk_i, rst_ni)
  `SLX_ASSERT_KNOWN(PopValidKnown, pop_valid_o, clk_i, rst_ni)
  `SLX_ASSERT_KNOWN(ClearKnown, clear_i, clk_i, rst_ni)
  `SLX_ASSERT(NoOverflow, !(push && count_o == CountBits'(Depth)), clk_i, rst_ni)
  `SLX_ASSERT(NoUnderflow, !(pop && count_o == '0), clk_i, rst_ni)
  `SLX_ASSERT_HANDSHAKE(PopStable, pop_valid_o, pop_ready_i, pop_data_o, clk_i, rst_ni && !clear_i)
  `SLX_ASSERT_IMM(CountInRange, count_o <= CountBits'(Depth), clk_i, rst_ni)
  `SLX_COVER(FullSeen, full_o, clk_i, rst_ni)
  `SLX_COVER(PushPopWhileFull, full_o && pop && push_valid_i, clk_i, rst_ni)

endmodule
