// Single-port RAM wrapper with registered read data and no write mask.
`include "slx_assert.svh"

module slx_ram_1rw #(
    parameter int unsigned Width = 64,
    parameter int unsigned Depth = 32,
    localparam int unsigned AddrBits = (Depth > 1) ? $clog2(Depth) : 1
) (
    input logic clk_i,
    input logic rst_ni, // assertions only, contents are never reset

    input  logic                enable_i,
    input  logic                write_i,
    input  logic [AddrBits-1:0] addr_i,
    input  logic [   Width-1:0] write_data_i,
    output logic [   Width-1:0] read_data_o
);

  // MACRO SELECTION
  // The layout flow sets SLX_RAM_MACRO and refuses arrays above ArrayMaxBits.
  // No one-port array is that large, so none is mapped yet.
`ifdef SLX_RAM_MACRO
  localparam int unsigned ArrayMaxBits = 4096;
  if (Width * Depth > ArrayMaxBits) begin : gen_unmapped
    $fatal(1, "slx_ram_1rw: no macro for Width %0d and Depth %0d", Width, Depth);
  end
`endif

  // BEHAVIOURAL MODEL
  logic [Width-1:0] storage_q[Depth];
  logic [Width-1:0] read_data_q;

  // Every enabled access, a write included, returns the old data at the address.
  always_ff @(posedge clk_i) begin
    if (enable_i && write_i) storage_q[addr_i] <= write_data_i;
    if (enable_i) read_data_q <= storage_q[addr_i];
  end

  assign read_data_o = read_data_q;

  // ASSERTIONS
  `SLX_ASSERT_KNOWN(EnableKnown, enable_i, clk_i, rst_ni)
  `SLX_ASSERT_KNOWN(WriteKnown, write_i, clk_i, rst_ni)
  `SLX_ASSERT_IMM(AddrInRange, !enable_i || 32'(addr_i) < Depth, clk_i, rst_ni)

endmodule
