// AXI4-Lite register port of the engine, with handshakes registered for the testbench.
interface slx_tb_axil_if (
    input logic clk,
    input logic rst_n
);
  import slx_axi_pkg::*;

  logic                    awvalid;
  logic                    awready;
  logic [LiteAddrBits-1:0] awaddr;
  logic                    wvalid;
  logic                    wready;
  logic [LiteDataBits-1:0] wdata;
  logic [             3:0] wstrb;
  logic                    bvalid;
  logic                    bready;
  logic [             1:0] bresp;
  logic                    arvalid;
  logic                    arready;
  logic [LiteAddrBits-1:0] araddr;
  logic                    rvalid;
  logic                    rready;
  logic [LiteDataBits-1:0] rdata;
  logic [             1:0] rresp;

  // SAMPLED AT THE RISING EDGE
  logic aw_fire_q, w_fire_q, b_fire_q, ar_fire_q, r_fire_q;
  logic b_valid_q, r_valid_q;
  logic [1:0] bresp_q;
  logic [1:0] rresp_q;
  logic [LiteDataBits-1:0] rdata_q;

  always @(posedge clk) begin
    aw_fire_q <= awvalid && awready;
    w_fire_q  <= wvalid && wready;
    b_fire_q  <= bvalid && bready;
    ar_fire_q <= arvalid && arready;
    r_fire_q  <= rvalid && rready;
    b_valid_q <= bvalid;
    r_valid_q <= rvalid;
    bresp_q   <= bresp;
    rresp_q   <= rresp;
    rdata_q   <= rdata;
  end

endinterface
