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

  // MACRO SELECTION
  // The layout flow sets SLX_RAM_MACRO and refuses arrays above ArrayMaxBits,
  // so only those arrays go to ASAP7 register-file macros.
`ifdef SLX_RAM_MACRO
  localparam int unsigned ArrayMaxBits = 4096;
  localparam bit UseMacro = Width * Depth > ArrayMaxBits;
`else
  localparam bit UseMacro = 1'b0;
`endif
  localparam int unsigned MacroWidth = (Depth == 32) ? 46 : 64;
  localparam int unsigned Columns = (Width + MacroWidth - 1) / MacroWidth;

  // BEHAVIOURAL MODEL
  // Declared here, outside the generate, because testbenches probe storage_q.
  logic [Width-1:0] storage_q[Depth];
  logic [Width-1:0] read_data_q;

  if (UseMacro) begin : gen_macro
    logic [Columns*MacroWidth-1:0] write_data_wide;
    logic [Columns*MacroWidth-1:0] read_data_wide;

    assign write_data_wide = (Columns * MacroWidth)'(write_data_i);
    assign read_data_o = read_data_wide[Width-1:0];

    // The macros differ only in their name.
    `define SLX_RAM_1R1W_COLUMN(macro) \
        macro u_macro ( \
            .rdata_out(read_data_wide[column*MacroWidth+:MacroWidth]), \
            .raddr_in (read_addr_i), \
            .ren_in   (read_i), \
            .wdata_in (write_data_wide[column*MacroWidth+:MacroWidth]), \
            .waddr_in (write_addr_i), \
            .wen_in   (write_i), \
            .wmask_in ({MacroWidth{1'b1}}), \
            .rclk     (clk_i), \
            .wclk     (clk_i) \
        );

    for (genvar column = 0; column < Columns; column++) begin : gen_column
      if (Depth == 32) begin : gen_32x46
        `SLX_RAM_1R1W_COLUMN(fakeregfile_32x46)
      end else if (Depth == 64) begin : gen_64x64
        `SLX_RAM_1R1W_COLUMN(fakeregfile_64x64)
      end else if (Depth == 128) begin : gen_128x64
        `SLX_RAM_1R1W_COLUMN(fakeregfile_128x64)
      end else begin : gen_unmapped
        $fatal(1, "slx_ram_1r1w: no macro for Width %0d and Depth %0d", Width, Depth);
      end
    end

    `undef SLX_RAM_1R1W_COLUMN

    // The macro leaves a read of the address written in the same cycle
    // undefined, and its output is valid only in the cycle after a read.
    `SLX_ASSERT(MacroNoReadOfWrite, !(write_i && read_i && write_addr_i == read_addr_i), clk_i,
                rst_ni)

  end else begin : gen_array
    // A read of the address written in the same cycle returns the old data.
    always_ff @(posedge clk_i) begin
      if (write_i) storage_q[write_addr_i] <= write_data_i;
      if (read_i) read_data_q <= storage_q[read_addr_i];
    end

    assign read_data_o = read_data_q;
  end

  // ASSERTIONS
  `SLX_ASSERT_KNOWN(WriteKnown, write_i, clk_i, rst_ni)
  `SLX_ASSERT_KNOWN(ReadKnown, read_i, clk_i, rst_ni)
  `SLX_ASSERT_IMM(WriteAddrInRange, !write_i || 32'(write_addr_i) < Depth, clk_i, rst_ni)
  `SLX_ASSERT_IMM(ReadAddrInRange, !read_i || 32'(read_addr_i) < Depth, clk_i, rst_ni)

endmodule
