// Register map of the AXI4-Lite port, shared by the register file and its context bank.
package slx_regs_pkg;

  import slx_pkg::*;
  import slx_axi_pkg::*;

  localparam int unsigned CtxFirstBlock = 4;  // context 0 at 0x100, one 0x40 block each
  localparam int unsigned RingSizeBits = IndexBits + 1;

  // REGISTER DECODE
  typedef enum logic [5:0] {
    REG_NONE,
    REG_ID,
    REG_CONFIG,
    REG_CTRL,
    REG_STATUS,
    REG_IRQ_STATUS,
    REG_IRQ_MASK,
    REG_COAL_COUNT,
    REG_COAL_TIMEOUT,
    REG_KEY_TIMEOUT,
    REG_KEY_DROPPED,
    REG_KEY_ABANDONED,
    REG_JOBS_DONE,
    REG_JOBS_ERROR,
    REG_FAULTS,
    REG_RERUNS,
    REG_CYCLES,
    REG_BUSY,
    REG_SQ_BASE_LO,
    REG_SQ_BASE_HI,
    REG_CQ_BASE_LO,
    REG_CQ_BASE_HI,
    REG_RING_SIZE,
    REG_SQ_TAIL,
    REG_SQ_HEAD,
    REG_CQ_HEAD,
    REG_CQ_TAIL,
    REG_CTX_CTRL,
    REG_CTX_STATUS,
    REG_DBG_CTRL,
    REG_DBG_STATUS,
    REG_DBG_SELECT,
    REG_DBG_DATA
  } regs_target_e;

  typedef struct packed {
    regs_target_e       target;
    logic [CtxBits-1:0] index;   // context or core
    logic               debug;   // inside the debug window
  } regs_decoded_t;

  // Address bits 1:0 are dropped before decode.
  function automatic regs_decoded_t regs_decode(input logic [LiteAddrBits-1:2] addr,
                                                input int unsigned num_ctx);
    regs_decoded_t decoded;
    logic [5:0] block;
    logic [5:0] ctx;
    decoded = '{target: REG_NONE, index: '0, debug: 1'b0};
    block = addr[11:6];
    ctx = block - 6'(CtxFirstBlock);
    if (addr[11:8] == 4'h0) begin
      unique case (addr[7:2])
        6'h00:   decoded.target = REG_ID;
        6'h01:   decoded.target = REG_CONFIG;
        6'h02:   decoded.target = REG_CTRL;
        6'h03:   decoded.target = REG_STATUS;
        6'h04:   decoded.target = REG_IRQ_STATUS;
        6'h05:   decoded.target = REG_IRQ_MASK;
        6'h06:   decoded.target = REG_COAL_COUNT;
        6'h07:   decoded.target = REG_COAL_TIMEOUT;
        6'h08:   decoded.target = REG_KEY_TIMEOUT;
        6'h09:   decoded.target = REG_KEY_DROPPED;
        6'h0A:   decoded.target = REG_KEY_ABANDONED;
        6'h0C:   decoded.target = REG_JOBS_DONE;
        6'h0D:   decoded.target = REG_JOBS_ERROR;
        6'h0E:   decoded.target = REG_FAULTS;
        6'h0F:   decoded.target = REG_RERUNS;
        6'h10:   decoded.target = REG_CYCLES;
        6'h11, 6'h12, 6'h13, 6'h14: begin
          decoded.target = REG_BUSY;
          decoded.index  = CtxBits'(addr[7:2] - 6'h11);
        end
        default: decoded.target = REG_NONE;
      endcase
    end else if (addr[11:8] == 4'h8) begin
      decoded.debug = 1'b1;
      unique case (addr[7:2])
        6'h00:   decoded.target = REG_DBG_CTRL;
        6'h01:   decoded.target = REG_DBG_STATUS;
        6'h02:   decoded.target = REG_DBG_SELECT;
        6'h03:   decoded.target = REG_DBG_DATA;
        default: decoded.target = REG_NONE;
      endcase
    end else if (block >= 6'(CtxFirstBlock) && 32'(ctx) < num_ctx) begin
      decoded.index = CtxBits'(ctx);
      unique case (addr[5:2])
        4'h0: decoded.target = REG_SQ_BASE_LO;
        4'h1: decoded.target = REG_SQ_BASE_HI;
        4'h2: decoded.target = REG_CQ_BASE_LO;
        4'h3: decoded.target = REG_CQ_BASE_HI;
        4'h4: decoded.target = REG_RING_SIZE;
        4'h5: decoded.target = REG_SQ_TAIL;
        4'h6: decoded.target = REG_SQ_HEAD;
        4'h7: decoded.target = REG_CQ_HEAD;
        4'h8: decoded.target = REG_CQ_TAIL;
        4'h9: decoded.target = REG_CTX_CTRL;
        4'hA: decoded.target = REG_CTX_STATUS;
        default: decoded.target = REG_NONE;
      endcase
    end
    return decoded;
  endfunction

  // RING INDICES
  function automatic logic [IndexBits-1:0] regs_index_mask(input logic [3:0] log2);
    logic [RingSizeBits-1:0] span;
    span = RingSizeBits'(2) << log2;
    return IndexBits'(span - RingSizeBits'(1));
  endfunction

endpackage
