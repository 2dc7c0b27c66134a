// AXI4 master and AXI4-Lite bus types and the DMA client interface.
package slx_axi_pkg;

  localparam int unsigned AddrBits = 64;
  localparam int unsigned DataBits = 128;
  localparam int unsigned StrbBits = DataBits / 8;
  localparam int unsigned IdBits = 4;
  localparam int unsigned LenBits = 8;
  localparam int unsigned MaxBurst = 16;  // beats
  localparam int unsigned MaxOutstanding = 8;  // per direction

  localparam int unsigned LiteAddrBits = 12;
  localparam int unsigned LiteDataBits = 32;

  typedef enum logic [1:0] {
    RESP_OKAY   = 2'b00,
    RESP_EXOKAY = 2'b01,
    RESP_SLVERR = 2'b10,
    RESP_DECERR = 2'b11
  } axi_resp_e;

  // AXI4 MASTER CHANNELS
  typedef struct packed {
    logic [IdBits-1:0] id;
    logic [AddrBits-1:0] addr;
    logic [LenBits-1:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic [3:0] cache;
    logic [2:0] prot;
  } axi_addr_t;

  // The DMA issues INCR bursts of full 16-byte beats on ID 0, modifiable and bufferable.
  function automatic axi_addr_t dma_burst(input logic [AddrBits-1:0] addr,
                                          input logic [LenBits-1:0] len);
    axi_addr_t request;
    request = '{
        id: '0,
        addr: addr,
        len: len,
        size: 3'd4,
        burst: 2'b01,
        cache: 4'b0011,
        prot: 3'b000
    };
    return request;
  endfunction

  typedef struct packed {
    logic [DataBits-1:0] data;
    logic [StrbBits-1:0] strb;
    logic last;
  } axi_w_t;

  typedef struct packed {
    logic [IdBits-1:0] id;
    axi_resp_e resp;
  } axi_b_t;

  typedef struct packed {
    logic [IdBits-1:0] id;
    logic [DataBits-1:0] data;
    axi_resp_e resp;
    logic last;
  } axi_r_t;

  typedef struct packed {
    logic aw_valid;
    axi_addr_t aw;
    logic w_valid;
    axi_w_t w;
    logic b_ready;
    logic ar_valid;
    axi_addr_t ar;
    logic r_ready;
  } axi_req_t;

  typedef struct packed {
    logic   aw_ready;
    logic   w_ready;
    logic   b_valid;
    axi_b_t b;
    logic   ar_ready;
    logic   r_valid;
    axi_r_t r;
  } axi_rsp_t;

  // AXI4-LITE SLAVE CHANNELS
  typedef struct packed {
    logic aw_valid;
    logic [LiteAddrBits-1:0] aw_addr;
    logic w_valid;
    logic [LiteDataBits-1:0] w_data;
    logic [LiteDataBits/8-1:0] w_strb;
    logic b_ready;
    logic ar_valid;
    logic [LiteAddrBits-1:0] ar_addr;
    logic r_ready;
  } axil_req_t;

  typedef struct packed {
    logic aw_ready;
    logic w_ready;
    logic b_valid;
    axi_resp_e b_resp;
    logic ar_ready;
    logic r_valid;
    logic [LiteDataBits-1:0] r_data;
    axi_resp_e r_resp;
  } axil_rsp_t;

  // DMA CLIENT INTERFACE
  localparam int unsigned ClientBits = 3;  // read client: 0 ring, 1 + core index for staging
  localparam int unsigned ClientTagBits = 8;  // opaque to the DMA, returned with the data
  localparam int unsigned XferBeatsBits = 12;  // beats in one client request

  // one read request of a client, split by the DMA into bursts
  typedef struct packed {
    logic [ClientBits-1:0] client;
    logic [ClientTagBits-1:0] tag;
    logic [AddrBits-1:0] addr;  // 16-byte aligned
    logic [XferBeatsBits-1:0] beats;  // at least one
  } dma_rd_req_t;

  // one returned read beat, routed back to its client
  typedef struct packed {
    logic [ClientBits-1:0] client;
    logic [ClientTagBits-1:0] tag;
    logic [XferBeatsBits-1:0] beat;  // index of the beat within the request
    logic [DataBits-1:0] data;
    logic error;  // SLVERR or DECERR on this beat
    logic last;  // final beat of the client request
  } dma_rd_beat_t;

  // one write request of slx_cpl; its data beats follow on the write data channel
  typedef struct packed {
    logic [ClientTagBits-1:0] tag;
    logic [AddrBits-1:0] addr;  // 16-byte aligned
    logic [XferBeatsBits-1:0] beats;
  } dma_wr_req_t;

  // the end of one write request, after every write response of it
  typedef struct packed {
    logic [ClientTagBits-1:0] tag;
    logic error;  // any SLVERR or DECERR among its responses
  } dma_wr_done_t;

endpackage
