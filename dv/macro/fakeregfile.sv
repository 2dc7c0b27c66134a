// Simulation models of the ASAP7 register-file macros used by the RAM wrapper.

// Read data is X unless a read was made in the previous cycle, and a read of
// the address being written is X, because the macro defines neither case.
module fakeregfile_model #(
    parameter int unsigned Bits = 64,
    parameter int unsigned WordDepth = 64,
    localparam int unsigned AddrWidth = $clog2(WordDepth)
) (
    output logic [     Bits-1:0] rdata_out,
    input  logic [AddrWidth-1:0] raddr_in,
    input  logic                 ren_in,
    input  logic [     Bits-1:0] wdata_in,
    input  logic [AddrWidth-1:0] waddr_in,
    input  logic                 wen_in,
    input  logic [     Bits-1:0] wmask_in,
    input  logic                 rclk,
    input  logic                 wclk
);

  logic [Bits-1:0] mem[WordDepth];

  always @(posedge wclk) begin
    if (wen_in !== 1'b0 && $isunknown(waddr_in)) begin
      for (int word = 0; word < WordDepth; word++) mem[word] <= 'x;
    end else if (wen_in === 1'b1) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end else if (wen_in !== 1'b0) begin
      mem[waddr_in] <= 'x;
    end
  end

  always @(posedge rclk) begin
    if (ren_in === 1'b1 && !(wen_in !== 1'b0 && waddr_in == raddr_in)) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

endmodule

module fakeregfile_32x46 (
    output logic [45:0] rdata_out,
    input  logic [ 4:0] raddr_in,
    input  logic        ren_in,
    input  logic [45:0] wdata_in,
    input  logic [ 4:0] waddr_in,
    input  logic        wen_in,
    input  logic [45:0] wmask_in,
    input  logic        rclk,
    input  logic        wclk
);
  fakeregfile_model #(
      .Bits(46),
      .WordDepth(32)
  ) u_model (
      .*
  );
endmodule

module fakeregfile_64x64 (
    output logic [63:0] rdata_out,
    input  logic [ 5:0] raddr_in,
    input  logic        ren_in,
    input  logic [63:0] wdata_in,
    input  logic [ 5:0] waddr_in,
    input  logic        wen_in,
    input  logic [63:0] wmask_in,
    input  logic        rclk,
    input  logic        wclk
);
  fakeregfile_model #(
      .Bits(64),
      .WordDepth(64)
  ) u_model (
      .*
  );
endmodule

module fakeregfile_128x64 (
    output logic [63:0] rdata_out,
    input  logic [ 6:0] raddr_in,
    input  logic        ren_in,
    input  logic [63:0] wdata_in,
    input  logic [ 6:0] waddr_in,
    input  logic        wen_in,
    input  logic [63:0] wmask_in,
    input  logic        rclk,
    input  logic        wclk
);
  fakeregfile_model #(
      .Bits(64),
      .WordDepth(128)
  ) u_model (
      .*
  );
endmodule
