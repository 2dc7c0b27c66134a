// AXI4-Lite register file with context configuration, doorbells, interrupts and counters.
`include "slx_assert.svh"

module slx_regs
  import slx_pkg::*;
  import slx_axi_pkg::*;
  import slx_core_pkg::*;
#(
    parameter int unsigned W = 1024,
    parameter int unsigned NUM_CORES = 2,
    parameter int unsigned NUM_CTX = 8,
    parameter int unsigned CreditJobs = 4 * NUM_CORES
) (
    input logic clk_i,
    input logic rst_ni,

    input  axil_req_t axil_req_i,
    output axil_rsp_t axil_rsp_o,

    output slx_ctx_cfg_t    [NUM_CTX-1:0] cfg_o,
    input  slx_ctx_status_t [NUM_CTX-1:0] status_i,
    output logic            [NUM_CTX-1:0] abort_o,
    output logic            [NUM_CTX-1:0] bad_pointer_o,

    input logic [  NUM_CTX-1:0] irq_done_i,
    input logic [  NUM_CTX-1:0] irq_error_i,
    input logic                 count_done_i,
    input logic                 count_error_i,
    input logic                 count_fault_i,
    input logic                 count_rerun_i,
    input logic [NUM_CORES-1:0] core_busy_i,
    input logic                 sweep_done_i,
    input logic                 debug_en_i,
    input logic                 key_dropped_i,
    input logic [NUM_CORES-1:0] core_secret_i,
    input logic [NUM_CORES-1:0] secret_offer_i, // secret job offered, not yet staged

    output slx_dbg_req_t [NUM_CORES-1:0] dbg_req_o,
    input  slx_dbg_rsp_t [NUM_CORES-1:0] dbg_rsp_i,
    output logic         [NUM_CORES-1:0] core_halted_o,

    output logic [ 7:0] coal_count_o,
    output logic [15:0] coal_timeout_o,
    output logic [31:0] key_timeout_o,
    output logic        lock_o,
    output logic        irq_o
);

  localparam int unsigned RegBits = LiteDataBits;
  localparam int unsigned SizeBits = IndexBits + 1;
  localparam int unsigned CtxFirstBlock = 4;  // context 0 at 0x100, one 0x40 block each
  localparam int unsigned IrqErrorBit = 16;
  localparam logic [31:0] KeyTimeoutReset = 32'h0010_0000;

  if (NUM_CTX < 1 || NUM_CTX > CtxMax) begin : gen_ctx_check
    $fatal(1, "slx_regs: NUM_CTX %0d out of range", NUM_CTX);
  end
  if (NUM_CORES < 1 || NUM_CORES > CoresMax) begin : gen_core_check
    $fatal(1, "slx_regs: NUM_CORES %0d out of range", NUM_CORES);
  end

  // REGISTER DECODE
  typedef enum logic [4:0] {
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
  } reg_e;

  typedef struct packed {
    reg_e               target;
    logic [CtxBits-1:0] index;   // context or core
    logic               debug;   // inside the debug window
  } decoded_t;

  // Address bits 1:0 are dropped before decode.
  function automatic decoded_t decode(input logic [LiteAddrBits-1:2] addr);
    decoded_t decoded;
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
    end else if (block >= 6'(CtxFirstBlock) && 32'(ctx) < NUM_CTX) begin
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

  // INDEX HELPERS
  function automatic logic [IndexBits-1:0] index_mask(input logic [3:0] log2);
    logic [SizeBits-1:0] span;
    span = SizeBits'(2) << log2;
    return IndexBits'(span - SizeBits'(1));
  endfunction

  function automatic logic size_valid(input logic [3:0] log2);
    return (32'(log2) >= RingLog2Min) && (32'(log2) <= RingLog2Max);
  endfunction

  // CONTEXT SELECT
  localparam int unsigned CtxIdxBits = (NUM_CTX > 1) ? $clog2(NUM_CTX) : 1;

  // An index past the build's contexts selects context 0.
  function automatic logic [CtxIdxBits-1:0] ctx_index(input logic [CtxBits-1:0] index);
    return (32'(index) < NUM_CTX) ? CtxIdxBits'(index) : '0;
  endfunction

  // STATE
  logic active_q;  // low in reset and in the first cycle after it
  logic lock_q;
  logic [RegBits-1:0] irq_status_q;
  logic [RegBits-1:0] irq_mask_q;
  logic [7:0] coal_count_q;
  logic [15:0] coal_timeout_q;
  logic [31:0] key_timeout_q;
  logic [31:0] key_dropped_q;
  logic [31:0] jobs_done_q;
  logic [31:0] jobs_error_q;
  logic [31:0] faults_q;
  logic [31:0] reruns_q;
  logic [31:0] cycles_q;
  logic [NUM_CORES-1:0] core_busy_q;
  logic [31:0] busy_q[NUM_CORES];
  slx_ctx_cfg_t cfg_q[NUM_CTX];
  logic [NUM_CTX-1:0] abort_q;
  logic [NUM_CTX-1:0] bad_pointer_q;
  logic [1:0] dbg_core_q;
  logic [3:0] dbg_register_q;
  logic [7:0] dbg_word_q;
  logic dbg_select_q;  // DBG_SELECT written in the previous cycle
  logic [NUM_CORES-1:0] dbg_halt_q;
  logic [NUM_CORES-1:0] dbg_step_q;
  logic [NUM_CORES-1:0] core_permitted;
  logic debug_permitted;
  logic named_permitted;  // core named by a DBG_CTRL write
  logic sel_permitted;
  logic sel_halt;
  logic sel_step;
  logic sel_halted;
  logic sel_ready;
  slx_dbg_rsp_t sel_rsp;

  assign debug_permitted = debug_en_i && !lock_q && sweep_done_i;

  // WRITE CHANNELS
  // Address and data are held until both have arrived, and the write is performed in the
  // following cycle against the context status of that cycle.
  logic                           aw_held_q;
  logic      [  LiteAddrBits-1:2] aw_addr_q;
  logic                           w_held_q;
  logic      [       RegBits-1:0] w_data_q;
  logic      [LiteDataBits/8-1:0] w_strb_q;
  logic                           b_valid_q;
  axi_resp_e                      b_resp_q;
  logic                           aw_take;
  logic                           w_take;
  logic                           write_held;
  logic                           write_fire;
  logic                           write_late;  // performed a cycle after it is held
  logic                           late_first_q;  // late write in its first held cycle

  assign axil_rsp_o.aw_ready = active_q && !aw_held_q && !b_valid_q;
  assign axil_rsp_o.w_ready = active_q && !w_held_q && !b_valid_q;
  assign aw_take = axil_req_i.aw_valid && axil_rsp_o.aw_ready;
  assign w_take = axil_req_i.w_valid && axil_rsp_o.w_ready;
  assign write_held = aw_held_q && w_held_q && !b_valid_q;

  // WRITE DECODE AND CHECKS
  decoded_t                         wr;
  logic            [CtxIdxBits-1:0] wr_ctx;
  slx_ctx_cfg_t                     wr_cfg;
  slx_ctx_status_t                  wr_status;
  logic            [ IndexBits-1:0] wr_value;
  logic            [ IndexBits-1:0] wr_sq_mask;
  logic            [ IndexBits-1:0] wr_cq_mask;
  logic            [ IndexBits-1:0] fill_new;
  logic            [ IndexBits-1:0] fill_old;
  logic            [ IndexBits-1:0] used_new;
  logic            [ IndexBits-1:0] used_old;
  logic                             doorbell_ok;
  logic                             cq_head_ok;
  logic                             ctx_ctrl_ok;
  logic                             ctx_disabled;
  logic                             sizes_valid;
  logic                             new_enable;
  logic                             new_abort;
  logic            [           3:0] new_weight;
  logic                             write_ok;  // accepted, answered OKAY
  logic                             write_bad_pointer;
  logic                             pointer_ok_q;
  logic                             pointer_aborting_q;

  assign wr = decode(aw_addr_q);

  // A DBG_CTRL write is performed a cycle late. By then a secret job that slx_ring
  // picked a cycle earlier shows in the permission check, and a halt being set
  // already keeps slx_ring from picking that core, so the two never meet in a core.
  // Doorbell and completion-head writes are checked in their first held cycle and
  // performed in the next from the registered result, to keep the ring status off
  // the configuration enables.
  assign write_late = wr.target == REG_DBG_CTRL || wr.target == REG_SQ_TAIL ||
                      wr.target == REG_CQ_HEAD;
  assign write_fire = write_held && (!write_late || late_first_q);

  assign wr_value = w_data_q[IndexBits-1:0];
  assign new_enable = w_data_q[0];
  assign new_abort = w_data_q[1];
  assign new_weight = w_data_q[11:8];

  assign wr_ctx = ctx_index(wr.index);
  assign wr_cfg = cfg_q[wr_ctx];
  assign wr_status = status_i[wr_ctx];

  assign ctx_disabled = wr_status.state == CTX_DISABLED;
  assign wr_sq_mask = index_mask(wr_cfg.sq_log2);
  assign wr_cq_mask = index_mask(wr_cfg.cq_log2);

  // Doorbell: the new fill level may not shrink and may not exceed the ring size.
  assign fill_new = (wr_value - wr_status.sq_head) & wr_sq_mask;
  assign fill_old = (wr_cfg.sq_tail - wr_status.sq_head) & wr_sq_mask;
  assign doorbell_ok = (wr_status.state == CTX_ACTIVE) && ((wr_value & ~wr_sq_mask) == '0) &&
                       (fill_new >= fill_old) &&
                       (SizeBits'(fill_new) <= (SizeBits'(1) << wr_cfg.sq_log2));

  // Completion head: it may only move towards the tail.
  assign used_new = (wr_status.cq_tail - wr_value) & wr_cq_mask;
  assign used_old = (wr_status.cq_tail - wr_cfg.cq_head) & wr_cq_mask;
  assign cq_head_ok = ((wr_value & ~wr_cq_mask) == '0) && (used_new <= used_old);

  assign sizes_valid = size_valid(wr_cfg.sq_log2) && size_valid(wr_cfg.cq_log2);

  // Context control: enable and weight are locked on a running context, enable needs
  // valid ring sizes and a disabled context, and clearing it needs an idle one.
  always_comb begin
    ctx_ctrl_ok = 1'b1;
    if (lock_q && !ctx_disabled &&
        (new_enable != wr_cfg.enable || new_weight != wr_cfg.weight)) begin
      ctx_ctrl_ok = 1'b0;
    end
    if (new_enable && !wr_cfg.enable && (!sizes_valid || !ctx_disabled)) ctx_ctrl_ok = 1'b0;
    if (!new_enable && wr_cfg.enable && !wr_status.idle) ctx_ctrl_ok = 1'b0;
  end

  always_comb begin
    write_ok = 1'b0;
    write_bad_pointer = 1'b0;
    if (w_strb_q == '1) begin
      unique case (wr.target)
        REG_CTRL, REG_IRQ_STATUS, REG_IRQ_MASK, REG_COAL_COUNT, REG_COAL_TIMEOUT, REG_KEY_TIMEOUT:
        write_ok = 1'b1;
        REG_SQ_BASE_LO: write_ok = ctx_disabled && (w_data_q[5:0] == '0);
        REG_CQ_BASE_LO: write_ok = ctx_disabled && (w_data_q[3:0] == '0);
        REG_SQ_BASE_HI, REG_CQ_BASE_HI, REG_RING_SIZE: write_ok = ctx_disabled;
        REG_SQ_TAIL: begin
          write_ok = pointer_ok_q;
          write_bad_pointer = !pointer_ok_q && !pointer_aborting_q;
        end
        REG_CQ_HEAD: begin
          write_ok = pointer_ok_q;
          write_bad_pointer = !pointer_ok_q;
        end
        REG_CTX_CTRL: write_ok = ctx_ctrl_ok;
        REG_DBG_CTRL, REG_DBG_SELECT: write_ok = 1'b1;
        default: write_ok = 1'b0;
      endcase
    end
    if (wr.debug && !(wr.target == REG_DBG_CTRL ? named_permitted : sel_permitted)) begin
      write_ok = 1'b0;
    end
  end

  // WRITE CHANNEL REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_held_q <= 1'b0;
      w_held_q <= 1'b0;
      b_valid_q <= 1'b0;
      b_resp_q <= RESP_OKAY;
      late_first_q <= 1'b0;
    end else begin
      late_first_q <= write_held && write_late && !late_first_q;
      if (aw_take) aw_held_q <= 1'b1;
      else if (write_fire) aw_held_q <= 1'b0;
      if (w_take) w_held_q <= 1'b1;
      else if (write_fire) w_held_q <= 1'b0;
      if (write_fire) begin
        b_valid_q <= 1'b1;
        b_resp_q  <= write_ok ? RESP_OKAY : RESP_SLVERR;
      end else if (axil_req_i.b_ready) begin
        b_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_take) aw_addr_q <= axil_req_i.aw_addr[LiteAddrBits-1:2];
    if (write_held && !late_first_q) begin
      pointer_ok_q <= (wr.target == REG_SQ_TAIL) ? doorbell_ok : cq_head_ok;
      pointer_aborting_q <= wr_status.state == CTX_ABORTING;
    end
    if (w_take) begin
      w_data_q <= axil_req_i.w_data;
      w_strb_q <= axil_req_i.w_strb;
    end
  end

  assign axil_rsp_o.b_valid = b_valid_q;
  assign axil_rsp_o.b_resp  = b_resp_q;

  // GLOBAL REGISTERS
  logic               write_global;
  logic [RegBits-1:0] irq_set;
  logic [RegBits-1:0] irq_clear;
  logic [NUM_CTX-1:0] error_entry;

  assign write_global = write_fire && write_ok;

  for (genvar c = 0; c < NUM_CTX; c++) begin : gen_error_entry
    assign error_entry[c] = bad_pointer_q[c] && (status_i[c].state != CTX_ERROR);
  end

  always_comb begin
    irq_set = '0;
    irq_set[NUM_CTX-1:0] = irq_done_i;
    irq_set[IrqErrorBit+:NUM_CTX] = irq_error_i | error_entry;
    irq_clear = (write_global && wr.target == REG_IRQ_STATUS) ? w_data_q : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      lock_q <= 1'b0;
      irq_status_q <= '0;
      irq_mask_q <= '0;
      coal_count_q <= 8'd1;
      coal_timeout_q <= '0;
      key_timeout_q <= KeyTimeoutReset;
      dbg_core_q <= '0;
      dbg_register_q <= '0;
      dbg_word_q <= '0;
      dbg_select_q <= 1'b0;
    end else begin
      dbg_select_q <= write_global && wr.target == REG_DBG_SELECT;
      active_q <= 1'b1;
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      if (write_global) begin
        unique case (wr.target)
          REG_CTRL: lock_q <= lock_q | w_data_q[0];
          REG_IRQ_MASK: irq_mask_q <= w_data_q;
          REG_COAL_COUNT: coal_count_q <= w_data_q[7:0];
          REG_COAL_TIMEOUT: coal_timeout_q <= w_data_q[15:0];
          REG_KEY_TIMEOUT: key_timeout_q <= w_data_q;
          REG_DBG_CTRL: dbg_core_q <= w_data_q[5:4];
          REG_DBG_SELECT: begin
            dbg_register_q <= w_data_q[3:0];
            dbg_word_q <= w_data_q[15:8];
          end
          default: ;
        endcase
      end
    end
  end

  // COUNTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      jobs_done_q <= '0;
      jobs_error_q <= '0;
      faults_q <= '0;
      reruns_q <= '0;
      cycles_q <= '0;
      key_dropped_q <= '0;
    end else begin
      // The count inputs only enable their counters, so they stay out of the carry chains.
      if (key_dropped_i) key_dropped_q <= key_dropped_q + 32'd1;
      if (count_done_i) jobs_done_q <= jobs_done_q + 32'd1;
      if (count_error_i) jobs_error_q <= jobs_error_q + 32'd1;
      if (count_fault_i) faults_q <= faults_q + 32'd1;
      if (count_rerun_i) reruns_q <= reruns_q + 32'd1;
      cycles_q <= cycles_q + 32'd1;
    end
  end

  // The busy flag is registered before its counter, because it arrives late as a state
  // decode in slx_seq and left no setup margin through the 32-bit carry chain.
  for (genvar k = 0; k < NUM_CORES; k++) begin : gen_busy
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        core_busy_q[k] <= 1'b0;
        busy_q[k] <= '0;
      end else begin
        core_busy_q[k] <= core_busy_i[k];
        busy_q[k] <= busy_q[k] + 32'(core_busy_q[k]);
      end
    end
  end

  // CONTEXT REGISTERS
  for (genvar c = 0; c < NUM_CTX; c++) begin : gen_ctx
    logic write_here;
    logic enable_set;

    assign write_here = write_fire && write_ok && (wr.index == CtxBits'(c));
    assign enable_set = new_enable && !cfg_q[c].enable;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cfg_q[c] <= '0;
        abort_q[c] <= 1'b0;
        bad_pointer_q[c] <= 1'b0;
      end else begin
        abort_q[c] <= 1'b0;
        bad_pointer_q[c] <= write_fire && write_bad_pointer && (wr.index == CtxBits'(c));
        if (write_here) begin
          unique case (wr.target)
            REG_SQ_BASE_LO: cfg_q[c].sq_base[31:0] <= w_data_q;
            REG_SQ_BASE_HI: cfg_q[c].sq_base[63:32] <= w_data_q;
            REG_CQ_BASE_LO: cfg_q[c].cq_base[31:0] <= w_data_q;
            REG_CQ_BASE_HI: cfg_q[c].cq_base[63:32] <= w_data_q;
            REG_RING_SIZE: begin
              cfg_q[c].sq_log2 <= w_data_q[3:0];
              cfg_q[c].cq_log2 <= w_data_q[11:8];
            end
            REG_SQ_TAIL: cfg_q[c].sq_tail <= wr_value;
            REG_CQ_HEAD: cfg_q[c].cq_head <= wr_value;
            REG_CTX_CTRL: begin
              cfg_q[c].enable <= new_enable;
              cfg_q[c].drain  <= w_data_q[2];
              cfg_q[c].weight <= new_weight;
              if (enable_set) begin
                cfg_q[c].sq_tail <= '0;
                cfg_q[c].cq_head <= '0;
              end
              abort_q[c] <= new_abort && (status_i[c].state == CTX_ACTIVE ||
                                          status_i[c].state == CTX_ERROR);
            end
            default: ;
          endcase
        end
      end
    end

    assign cfg_o[c] = cfg_q[c];
  end

  assign abort_o = abort_q;
  assign bad_pointer_o = bad_pointer_q;

  // DEBUG WINDOW
  // A core loses its halt bit and waiting step one cycle after its permission
  // drops, so a core that takes a secret job always runs it.
  assign core_permitted = {NUM_CORES{debug_permitted}} & ~core_secret_i;

  always_comb begin
    named_permitted = 1'b0;
    sel_permitted = 1'b0;
    sel_halt = 1'b0;
    sel_step = 1'b0;
    sel_rsp = '0;
    for (int unsigned k = 0; k < NUM_CORES; k++) begin
      if (w_data_q[5:4] == 2'(k)) named_permitted = core_permitted[k] && !secret_offer_i[k];
      if (dbg_core_q == 2'(k)) begin
        sel_permitted = core_permitted[k];
        sel_halt = dbg_halt_q[k];
        sel_step = dbg_step_q[k];
        sel_rsp = dbg_rsp_i[k];
      end
    end
  end

  assign sel_halted = sel_halt && !sel_step && sel_rsp.halted;
  assign sel_ready  = sel_halted && sel_rsp.ready && !dbg_select_q;

  for (genvar k = 0; k < NUM_CORES; k++) begin : gen_dbg
    logic write_here;

    assign write_here = write_global && wr.target == REG_DBG_CTRL && w_data_q[5:4] == 2'(k);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        dbg_halt_q[k] <= 1'b0;
        dbg_step_q[k] <= 1'b0;
      end else if (!core_permitted[k]) begin
        dbg_halt_q[k] <= 1'b0;
        dbg_step_q[k] <= 1'b0;
      end else if (write_here) begin
        dbg_halt_q[k] <= w_data_q[0];
        dbg_step_q[k] <= w_data_q[0] && ((dbg_step_q[k] && !dbg_rsp_i[k].step_taken) ||
                                         w_data_q[1]);
      end else if (dbg_rsp_i[k].step_taken) begin
        dbg_step_q[k] <= 1'b0;
      end
    end

    assign dbg_req_o[k] = '{
            halt: dbg_halt_q[k],
            step: dbg_step_q[k],
            select: dbg_select_q,
            code: dbg_register_q,
            word: dbg_word_q
        };
  end

  // HALT SEEN BY THE RING
  logic [NUM_CORES-1:0] halt_early;

  always_comb begin
    halt_early = '0;
    for (int unsigned k = 0; k < NUM_CORES; k++) begin
      halt_early[k] = late_first_q && wr.target == REG_DBG_CTRL && w_data_q[0] &&
                      w_data_q[5:4] == 2'(k);
    end
  end

  assign core_halted_o = dbg_halt_q | halt_early;

  // READ CHANNEL
  // The address is decoded in the cycle after AR and the data registered a cycle later.
  logic                               ar_held_q;
  logic            [LiteAddrBits-1:2] ar_addr_q;
  logic                               r_valid_q;
  logic            [     RegBits-1:0] r_data_q;
  axi_resp_e                          r_resp_q;
  logic                               ar_take;
  decoded_t                           rd;
  logic            [  CtxIdxBits-1:0] rd_ctx;
  slx_ctx_cfg_t                       rd_cfg;
  slx_ctx_status_t                    rd_status;
  logic            [            31:0] rd_busy;
  logic            [     RegBits-1:0] rd_data;
  logic                               rd_ok;
  logic            [   IndexBits-1:0] rd_outstanding;
  logic                               rd_wait;

  assign axil_rsp_o.ar_ready = active_q && !ar_held_q && !r_valid_q;
  assign ar_take = axil_req_i.ar_valid && axil_rsp_o.ar_ready;
  assign rd = decode(ar_addr_q);

  assign rd_ctx = ctx_index(rd.index);
  assign rd_cfg = cfg_q[rd_ctx];
  assign rd_status = status_i[rd_ctx];

  always_comb begin
    rd_busy = '0;
    for (int unsigned k = 0; k < NUM_CORES; k++) begin
      if (rd.index == CtxBits'(k)) rd_busy = busy_q[k];
    end
  end

  // A DBG_DATA read waits for the word while the core stays halted.
  assign rd_wait = rd.target == REG_DBG_DATA && sel_permitted && sel_halted && !sel_ready;

  assign rd_outstanding = (rd_status.cq_reserved - rd_status.cq_tail) & index_mask(rd_cfg.cq_log2);

  always_comb begin
    rd_data = '0;
    rd_ok   = 1'b1;
    unique case (rd.target)
      REG_ID: rd_data = IdMagic;
      REG_CONFIG: begin
        rd_data[11:0]  = 12'(W);
        rd_data[14:12] = 3'(NUM_CORES - 1);
        rd_data[19:15] = 5'(NUM_CTX);
        rd_data[26:20] = 7'(CreditJobs);
      end
      REG_CTRL: rd_data[0] = lock_q;
      REG_STATUS: rd_data[3:0] = {lock_q, debug_en_i, debug_permitted, sweep_done_i};
      REG_IRQ_STATUS: rd_data = irq_status_q;
      REG_IRQ_MASK: rd_data = irq_mask_q;
      REG_COAL_COUNT: rd_data[7:0] = coal_count_q;
      REG_COAL_TIMEOUT: rd_data[15:0] = coal_timeout_q;
      REG_KEY_TIMEOUT: rd_data = key_timeout_q;
      REG_KEY_DROPPED: rd_data = key_dropped_q;
      REG_JOBS_DONE: rd_data = jobs_done_q;
      REG_JOBS_ERROR: rd_data = jobs_error_q;
      REG_FAULTS: rd_data = faults_q;
      REG_RERUNS: rd_data = reruns_q;
      REG_CYCLES: rd_data = cycles_q;
      REG_BUSY: rd_data = rd_busy;
      REG_SQ_BASE_LO: rd_data = rd_cfg.sq_base[31:0];
      REG_SQ_BASE_HI: rd_data = rd_cfg.sq_base[63:32];
      REG_CQ_BASE_LO: rd_data = rd_cfg.cq_base[31:0];
      REG_CQ_BASE_HI: rd_data = rd_cfg.cq_base[63:32];
      REG_RING_SIZE: begin
        rd_data[3:0]  = rd_cfg.sq_log2;
        rd_data[11:8] = rd_cfg.cq_log2;
      end
      REG_SQ_TAIL: rd_data[IndexBits-1:0] = rd_cfg.sq_tail;
      REG_SQ_HEAD: rd_data[IndexBits-1:0] = rd_status.sq_head;
      REG_CQ_HEAD: rd_data[IndexBits-1:0] = rd_cfg.cq_head;
      REG_CQ_TAIL: rd_data[IndexBits-1:0] = rd_status.cq_tail;
      REG_CTX_CTRL: begin
        rd_data[0] = rd_cfg.enable;
        rd_data[1] = rd_status.state == CTX_ABORTING;
        rd_data[2] = rd_cfg.drain;
        rd_data[11:8] = rd_cfg.weight;
      end
      REG_CTX_STATUS: begin
        rd_data[1:0] = rd_status.state;
        rd_data[2] = rd_status.idle;
        rd_data[31:16] = rd_outstanding;
      end
      REG_DBG_CTRL: begin
        rd_data[0]   = sel_halt;
        rd_data[1]   = sel_step;
        rd_data[5:4] = dbg_core_q;
      end
      REG_DBG_STATUS: begin
        rd_data[0]   = sel_halted;
        rd_data[1]   = 1'b1;
        rd_data[2]   = sel_ready;
        rd_data[7:4] = sel_rsp.state;
      end
      REG_DBG_SELECT: begin
        rd_data[3:0]  = dbg_register_q;
        rd_data[15:8] = dbg_word_q;
      end
      REG_DBG_DATA: begin
        rd_data = sel_rsp.data;
        rd_ok   = sel_halted && sel_ready;
      end
      default: rd_ok = 1'b0;
    endcase
    if (rd.debug && !sel_permitted) rd_ok = 1'b0;
    if (!rd_ok) rd_data = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_held_q <= 1'b0;
      r_valid_q <= 1'b0;
      r_resp_q  <= RESP_OKAY;
      r_data_q  <= '0;
    end else begin
      if (ar_take) begin
        ar_held_q <= 1'b1;
      end else if (ar_held_q && !rd_wait) begin
        ar_held_q <= 1'b0;
        r_valid_q <= 1'b1;
        r_data_q  <= rd_data;
        r_resp_q  <= rd_ok ? RESP_OKAY : RESP_SLVERR;
      end else if (axil_req_i.r_ready) begin
        r_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ar_take) ar_addr_q <= axil_req_i.ar_addr[LiteAddrBits-1:2];
  end

  assign axil_rsp_o.r_valid = r_valid_q;
  assign axil_rsp_o.r_data = r_data_q;
  assign axil_rsp_o.r_resp = r_resp_q;

  // OUTPUTS
  assign coal_count_o = coal_count_q;
  assign coal_timeout_o = coal_timeout_q;
  assign key_timeout_o = key_timeout_q;
  assign lock_o = lock_q;
  assign irq_o = |(irq_status_q & irq_mask_q);

  // UNUSED
  logic unused_fields;
  assign unused_fields = ^{axil_req_i.aw_addr[1:0], axil_req_i.ar_addr[1:0], wr_cfg.sq_base,
                           wr_cfg.cq_base, wr_cfg.drain, wr_status.cq_reserved,
                           sel_rsp.step_taken};

  // ASSERTIONS
  logic [1+$bits(axi_resp_e)-1:0] b_payload;
  logic [RegBits+$bits(axi_resp_e)-1:0] r_payload;
  assign b_payload = {axil_rsp_o.b_valid, axil_rsp_o.b_resp};
  assign r_payload = {axil_rsp_o.r_data, axil_rsp_o.r_resp};

  `SLX_ASSERT_HANDSHAKE(BStable, axil_rsp_o.b_valid, axil_req_i.b_ready, b_payload, clk_i, rst_ni)
  `SLX_ASSERT_HANDSHAKE(RStable, axil_rsp_o.r_valid, axil_req_i.r_ready, r_payload, clk_i, rst_ni)
  `SLX_ASSERT_HANDSHAKE(AwStable, axil_req_i.aw_valid, axil_rsp_o.aw_ready, axil_req_i.aw_addr,
                        clk_i, rst_ni)
  `SLX_ASSERT_HANDSHAKE(WStable, axil_req_i.w_valid, axil_rsp_o.w_ready, axil_req_i.w_data, clk_i,
                        rst_ni)
  `SLX_ASSERT_HANDSHAKE(ArStable, axil_req_i.ar_valid, axil_rsp_o.ar_ready, axil_req_i.ar_addr,
                        clk_i, rst_ni)
  `SLX_ASSERT(NoReadyFirstCycle,
              !active_q |-> !axil_rsp_o.aw_ready && !axil_rsp_o.w_ready && !axil_rsp_o.ar_ready,
              clk_i, rst_ni)
  `SLX_ASSERT(PulsesOneHot, $onehot0(abort_o | bad_pointer_o), clk_i, rst_ni)
  `SLX_ASSERT(PulsesFollowWrite, (|(abort_o | bad_pointer_o)) |-> $past(write_fire), clk_i, rst_ni)
  `SLX_ASSERT(RefusedBadPointer, write_fire && write_bad_pointer |-> !write_ok, clk_i, rst_ni)
  `SLX_ASSERT(IrqEventWins, (|irq_set) |=> (irq_status_q & $past(irq_set)) == $past(irq_set),
              clk_i, rst_ni)
  `SLX_COVER(IrqClearMeetsEvent, |(irq_set & irq_clear), clk_i, rst_ni)
  `SLX_ASSERT(LateWriteHeld, late_first_q |-> write_held && write_late, clk_i, rst_ni)

  for (genvar k = 0; k < NUM_CORES; k++) begin : gen_halt_checks
    `SLX_ASSERT(HaltKeepsSecretOut, dbg_halt_q[k] |-> !core_secret_i[k] && !secret_offer_i[k],
                clk_i, rst_ni)
  end

endmodule
