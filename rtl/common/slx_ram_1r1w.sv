// Two-port RAM wrapper with one write port and one registered read port.
`include "slx_assert.svh"

module slx_ram_1r1w #(
    parameter int unsigned Width = 64,
    parameter int unsigned Depth = 32,
    localparam int unsigned AddrBits = (Depth > 1) ? $clog2(Depth) : 1
) (
    input logic clk_i,
    input logic rst_ni, // assertions only, contents are never reset

    input logic                write_i,
    input logic [AddrBits-1:0] write_addr_i,
    input logic [   Width-1:0] write_data_i,

    input  logic                read_i,
    input  logic [AddrBits-1:0] read_addr_i,
    output logic [   Width-1:0] read_data_o
);

`ifdef SLX_RAM_MACRO

  // MACRO MAPPING
  $fatal(1, "slx_ram_1r1w: no macro for Width %0d and Depth %0d", Width, Depth);

`else

  // BEHAVIOURAL MODEL
  logic [Width-1:0] storage_q[Depth];
  logic [Width-1:0] read_data_q;

  // A read of the address written in the same cycle returns the old data.
  always_ff @(posedge clk_i) begin
    if (write_i) storage_q[write_addr_i] <= write_data_i;
    if (read_i) read_data_q <= storage_q[read_addr_i];
  end

  assign read_data_o = read_data_q;

`endif

  // ASSERTIONS
  `SLX_ASSERT_KNOWN(WriteKnown, write_i, clk_i, rst_ni)
  `SLX_ASSERT_KNOWN(ReadKnown, read_i, clk_i, rst_ni)
  `SLX_ASSERT_IMM(WriteAddrInRange, !write_i || 32'(write_addr_i) < Depth, clk_i, rst_ni)
  `SLX_ASSERT_IMM(ReadAddrInRange, !read_i || 32'(read_addr_i) < Depth, clk_i, rst_ni)

endmodule
