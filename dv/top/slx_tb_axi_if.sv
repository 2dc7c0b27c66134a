// AXI4 memory port of the engine, with handshakes registered for the testbench.
interface slx_tb_axi_if (
    input logic clk,
    input logic rst_n
);
  import slx_axi_pkg::*;

  logic                awvalid;
  logic                awready;
  logic [  IdBits-1:0] awid;
  logic [AddrBits-1:0] awaddr;
  logic [         7:0] awlen;
  logic [         2:0] awsize;
  logic [         1:0] awburst;
  logic [         3:0] awcache;
  logic [         2:0] awprot;
  logic                wvalid;
  logic                wready;
  logic [DataBits-1:0] wdata;
  logic [StrbBits-1:0] wstrb;
  logic                wlast;
  logic                bvalid;
  logic                bready;
  logic [  IdBits-1:0] bid;
  logic [         1:0] bresp;
  logic                arvalid;
  logic                arready;
  logic [  IdBits-1:0] arid;
  logic [AddrBits-1:0] araddr;
  logic [         7:0] arlen;
  logic [         2:0] arsize;
  logic [         1:0] arburst;
  logic [         3:0] arcache;
  logic [         2:0] arprot;
  logic                rvalid;
  logic                rready;
  logic [  IdBits-1:0] rid;
  logic [DataBits-1:0] rdata;
  logic [         1:0] rresp;
  logic                rlast;

  // SAMPLED AT THE RISING EDGE
  // The testbench reads these after the falling edge, so every value is the one
  // the design saw at the edge, free of races with its own updates.
  logic                rst_q;
  logic aw_valid_q, aw_ready_q, w_valid_q, w_ready_q, b_fire_q, ar_valid_q, ar_ready_q, r_fire_q;
  logic rready_q, bready_q;
  axi_addr_t aw_q;
  axi_addr_t ar_q;
  axi_w_t    w_q;

  always @(posedge clk) begin
    rst_q      <= rst_n;
    aw_valid_q <= awvalid;
    aw_ready_q <= awready;
    w_valid_q  <= wvalid;
    w_ready_q  <= wready;
    b_fire_q   <= bvalid && bready;
    ar_valid_q <= arvalid;
    ar_ready_q <= arready;
    r_fire_q   <= rvalid && rready;
    rready_q   <= rready;
    bready_q   <= bready;
    aw_q       <= '{awid, awaddr, awlen, awsize, awburst, awcache, awprot};
    ar_q       <= '{arid, araddr, arlen, arsize, arburst, arcache, arprot};
    w_q        <= '{wdata, wstrb, wlast};
  end

  // ABORT BOUND TERMS
  int unsigned worst_latency;  // L, kept by the memory model

endinterface
