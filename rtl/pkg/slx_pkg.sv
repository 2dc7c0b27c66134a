// Shared parameters, descriptor, job token, status codes and records.
package slx_pkg;

  // BUILD LIMITS
  localparam int unsigned WidthMax = 2048;
  localparam int unsigned CoresMax = 4;
  localparam int unsigned CtxMax = 16;
  localparam int unsigned WordBits = 64;
  localparam int unsigned BeatBits = 128;

  localparam int unsigned WidthBits = 12;  // declared width field
  localparam int unsigned CtxBits = 4;
  localparam int unsigned IndexBits = 16;  // ring indices, modulo twice the size
  localparam int unsigned IterBits = 32;
  localparam int unsigned PowerBits = 12;  // common power of two, up to WidthMax - 1
  localparam int unsigned ZeroLag = 2;  // updates applied after the zero state

  localparam int unsigned IdMagic = 32'h534C_5847;

  // KEY PORT
  localparam int unsigned KeyIdBits = 4;
  localparam int unsigned KeyIds = 1 << KeyIdBits;
  localparam int unsigned KeyWordsBits = 6;  // words per operand, ceil(w/64)

  // OPCODES AND MODES
  typedef enum logic [3:0] {
    OP_XGCD = 4'd1,
    OP_INV  = 4'd2
  } slx_opcode_e;

  // STATUS CODES
  typedef enum logic [7:0] {
    ST_DONE           = 8'h00,
    ST_NOT_INVERTIBLE = 8'h01,
    ST_ZERO_OPERAND   = 8'h02,
    ST_RANGE_ERROR    = 8'h03,
    ST_BAD_OPCODE     = 8'h10,
    ST_BAD_WIDTH      = 8'h11,
    ST_BAD_BUFFER     = 8'h12,
    ST_RESERVED_SET   = 8'h13,
    ST_DESC_ERROR     = 8'h20,
    ST_READ_ERROR     = 8'h21,
    ST_WRITE_ERROR    = 8'h22,
    ST_ABORTED        = 8'h30,
    ST_FAULT          = 8'h31,
    ST_KEY_ERROR      = 8'h32
  } slx_status_e;

  // DESCRIPTOR (64 bytes, little-endian, four beats)
  typedef struct packed {
    logic [95:0] reserved_hi;  // bytes 52..63
    logic [31:0] res_len;  // bytes 48..51
    logic [63:0] res_addr;  // bytes 40..47
    logic [63:0] b_addr;  // bytes 32..39
    logic [31:0] b_len;  // bytes 28..31
    logic [31:0] a_len;  // bytes 24..27
    logic [63:0] a_addr;  // bytes 16..23
    logic [63:0] tag;  // bytes 8..15
    logic [31:0] key_handle;  // bytes 4..7
    logic [3:0] reserved_ctl_hi;  // bits 31:28
    logic [WidthBits-1:0] width;  // bits 27:16
    logic [8:0] reserved_ctl;  // bits 15:7
    logic irq;  // bit 6
    logic secret;  // bit 5
    logic ct;  // bit 4
    logic [3:0] opcode;  // bits 3:0
  } slx_desc_t;

  // JOB TOKEN, created by slx_ring at dispatch
  typedef struct packed {
    logic [CtxBits-1:0] ctx;
    logic [IndexBits-1:0] sq_index;  // submission ring index, reported in the record
    logic [IndexBits-1:0] seq;  // completion slot, the per-context sequence number
    slx_opcode_e opcode;
    logic ct;
    logic secret;
    logic irq;
    logic [WidthBits-1:0] width;
    logic [31:0] key_handle;
    logic key_valid;  // a key request ID was issued for this job
    logic [KeyIdBits-1:0] key_id;
    logic [63:0] tag;
    logic [63:0] a_addr;
    logic [63:0] b_addr;
    logic [63:0] res_addr;
    slx_status_e status;  // descriptor-level status, ST_DONE for a valid job
  } slx_job_t;

  // STAGED JOB, the token plus what slx_stage found
  typedef struct packed {
    slx_job_t job;
    logic [PowerBits-1:0] power;  // common power of two
    logic swap;
    logic [WidthBits-1:0] bitlen_a;  // after strip and swap
    logic [WidthBits-1:0] bitlen_b;
    slx_status_e op_status;  // ST_DONE, ST_ZERO_OPERAND, ST_RANGE_ERROR, ST_READ_ERROR, ST_KEY_ERROR
  } slx_staged_t;

  // RESULT ROUTE, the token fields that place a record and a key packet
  typedef struct packed {
    logic [CtxBits-1:0] ctx;
    logic [IndexBits-1:0] seq;
    logic irq;
    logic secret;
    logic key_valid;
    logic [KeyIdBits-1:0] key_id;
  } slx_route_t;

  // Only the routing fields are copied, so the rest of the token is unread.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic slx_route_t slx_route(input slx_job_t job);
    slx_route_t route;
    route.ctx = job.ctx;
    route.seq = job.seq;
    route.irq = job.irq;
    route.secret = job.secret;
    route.key_valid = job.key_valid;
    route.key_id = job.key_id;
    return route;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // CORE RESULT, handed from the core to slx_cpl
  // The parity and the route are taken from the staged job, apart from the
  // token copy, so slx_cpl can still place the record of a token hit by an
  // upset.
  typedef struct packed {
    slx_job_t job;
    logic job_parity;  // even parity of job
    slx_route_t route;
    slx_status_e status;
    logic rerun;
    logic write_data;  // result words are in the slot and go to memory or the key port
    logic [IterBits-1:0] iterations;
  } slx_result_t;

  // COMPLETION RECORD (16 bytes, one beat)
  typedef struct packed {
    logic [IterBits-1:0] iterations;  // bytes 12..15
    logic phase;  // byte 11 bit 7
    logic [4:0] flags_reserved;
    logic flag_secret;  // byte 11 bit 1
    logic flag_rerun;  // byte 11 bit 0
    slx_status_e status;  // byte 10
    logic [IndexBits-1:0] sq_index;  // bytes 8..9
    logic [63:0] tag;  // bytes 0..7
  } slx_record_t;

  // CONTEXT STATES
  typedef enum logic [1:0] {
    CTX_DISABLED = 2'd0,
    CTX_ACTIVE   = 2'd1,
    CTX_ABORTING = 2'd2,
    CTX_ERROR    = 2'd3
  } slx_ctx_state_e;

  // CONTEXT CONFIGURATION, held by slx_regs
  typedef struct packed {
    logic enable;
    logic drain;
    logic [3:0] weight;  // 0 counts as 1
    logic [3:0] sq_log2;  // 1..12
    logic [3:0] cq_log2;  // 1..12
    logic [63:0] sq_base;  // 64-byte aligned
    logic [63:0] cq_base;  // 16-byte aligned
    logic [IndexBits-1:0] sq_tail;  // software doorbell
    logic [IndexBits-1:0] cq_head;  // software consumer index
  } slx_ctx_cfg_t;

  // CONTEXT STATUS, held by slx_ring
  typedef struct packed {
    slx_ctx_state_e state;
    logic [IndexBits-1:0] sq_head;
    logic [IndexBits-1:0] cq_tail;
    logic [IndexBits-1:0] cq_reserved;  // next completion slot to reserve
    logic idle;  // no accepted job without its record
  } slx_ctx_status_t;

  localparam int unsigned RingLog2Min = 1;
  localparam int unsigned RingLog2Max = 12;

  // SIZES

  // 64-bit words of one operand of declared width w
  function automatic int unsigned slx_operand_words(input int unsigned w);
    return (w + 63) / 64;
  endfunction

  // bytes of one operand buffer as read: whole beats
  function automatic int unsigned slx_operand_bytes(input int unsigned w);
    return 16 * ((w + 127) / 128);
  endfunction

  // bytes of one result field: signed w + 2 bits in whole beats
  function automatic int unsigned slx_field_bytes(input int unsigned w);
    return 16 * ((w + 2 + 127) / 128);
  endfunction

  function automatic int unsigned slx_result_bytes(input int unsigned w, input slx_opcode_e op);
    return (op == OP_INV) ? slx_field_bytes(w) : 3 * slx_field_bytes(w);
  endfunction

  // constant-time update cycles, floor(1.75 * w)
  function automatic int unsigned slx_ct_iterations(input int unsigned w);
    return w + ((3 * w) >> 2);
  endfunction

  // delta register width for build width W
  function automatic int unsigned slx_delta_bits(input int unsigned width);
    return $clog2(width) + 2;
  endfunction

endpackage
