// AXI4-Lite register file with context configuration, doorbells, interrupts and counters.
`include "slx_assert.svh"

module slx_regs
  import slx_pkg::*;
  import slx_axi_pkg::*;
  import slx_core_pkg::*;
  import slx_regs_pkg::*;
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
    input logic                 key_abandoned_i,
    input logic [NUM_CORES-1:0] core_secret_i,
    input logic [NUM_CORES-1:0] secret_offer_i,   // secret job offered, not yet staged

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
  localparam int unsigned IrqErrorBit = 16;
  localparam logic [31:0] KeyTimeoutReset = 32'h0010_0000;
  localparam logic [3:0] Release = 4'd1;

  if (NUM_CTX < 1 || NUM_CTX > CtxMax) begin : gen_ctx_check
    $fatal(1, "slx_regs: NUM_CTX %0d out of range", NUM_CTX);
  end
  if (NUM_CORES < 1 || NUM_CORES > CoresMax) begin : gen_core_check
    $fatal(1, "slx_regs: NUM_CORES %0d out of range", NUM_CORES);
  end

  // STATE
  logic active_q;  // low in reset and in the first cycle after it
  logic lock_q;
  logic [RegBits-1:0] irq_status_q;
  logic [RegBits-1:0] irq_mask_q;
  logic [7:0] coal_count_q;
  logic [15:0] coal_timeout_q;
  logic [31:0] key_timeout_q;
  logic [31:0] key_dropped_q;
  logic [31:0] key_abandoned_q;
  logic [31:0] jobs_done_q;
  logic [31:0] jobs_error_q;
  logic [31:0] faults_q;
  logic [31:0] reruns_q;
  logic [31:0] cycles_q;
  logic [NUM_CORES-1:0] core_busy_q;
  logic [31:0] busy_q[NUM_CORES];
  logic debug_permitted;

  assign debug_permitted = debug_en_i && !lock_q && sweep_done_i;

  // WRITE CHANNELS
  // Address and data are held until both have arrived, and the write is performed in the
  // following cycle against the context status of that cycle.
  logic                               aw_held_q;
  regs_decoded_t                      wr_q;  // address decoded as AW is taken
  logic                               w_held_q;
  logic          [       RegBits-1:0] w_data_q;
  logic          [LiteDataBits/8-1:0] w_strb_q;
  logic                               b_valid_q;
  axi_resp_e                          b_resp_q;
  logic                               aw_take;
  logic                               w_take;
  logic                               write_held;
  logic                               write_fire;
  logic                               write_late;  // performed a cycle after it is held
  logic                               late_first_q;  // late write in its first held cycle

  assign axil_rsp_o.aw_ready = active_q && !aw_held_q && !b_valid_q;
  assign axil_rsp_o.w_ready = active_q && !w_held_q && !b_valid_q;
  assign aw_take = axil_req_i.aw_valid && axil_rsp_o.aw_ready;
  assign w_take = axil_req_i.w_valid && axil_rsp_o.w_ready;
  assign write_held = aw_held_q && w_held_q && !b_valid_q;

  // WRITE CHECKS
  logic ctx_disabled;
  logic ctx_ctrl_ok;
  logic pointer_ok;
  logic pointer_error;
  logic named_permitted;  // core named by a DBG_CTRL write
  logic sel_permitted;
  logic write_ok;  // accepted, answered OKAY
  logic write_bad_pointer;

  // A DBG_CTRL write is performed a cycle late. By then a secret job that slx_ring
  // picked a cycle earlier shows in the permission check, and a halt being set
  // already keeps slx_ring from picking that core, so the two never meet in a core.
  // Doorbell and completion-head writes are checked in their first held cycle and
  // performed in the next from the registered result, to keep the ring status off
  // the configuration enables.
  assign write_late = wr_q.target == REG_DBG_CTRL || wr_q.target == REG_SQ_TAIL ||
                      wr_q.target == REG_CQ_HEAD;
  assign write_fire = write_held && (!write_late || late_first_q);

  always_comb begin
    write_ok = 1'b0;
    write_bad_pointer = 1'b0;
    if (w_strb_q == '1) begin
      unique case (wr_q.target)
        REG_CTRL, REG_IRQ_STATUS, REG_IRQ_MASK, REG_COAL_COUNT, REG_COAL_TIMEOUT, REG_KEY_TIMEOUT:
        write_ok = 1'b1;
        REG_SQ_BASE_LO: write_ok = ctx_disabled && (w_data_q[5:0] == '0);
        REG_CQ_BASE_LO: write_ok = ctx_disabled && (w_data_q[3:0] == '0);
        REG_SQ_BASE_HI, REG_CQ_BASE_HI, REG_RING_SIZE: write_ok = ctx_disabled;
        REG_SQ_TAIL, REG_CQ_HEAD: begin
          write_ok = pointer_ok;
          write_bad_pointer = pointer_error;
        end
        REG_CTX_CTRL: write_ok = ctx_ctrl_ok;
        REG_DBG_CTRL, REG_DBG_SELECT: write_ok = 1'b1;
        default: write_ok = 1'b0;
      endcase
    end
    if (wr_q.debug && !(wr_q.target == REG_DBG_CTRL ? named_permitted : sel_permitted)) begin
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
      wr_q <= '{target: REG_NONE, index: '0, debug: 1'b0};
    end else begin
      late_first_q <= write_held && write_late && !late_first_q;
      if (aw_take) begin
        aw_held_q <= 1'b1;
        wr_q <= regs_decode(axil_req_i.aw_addr[LiteAddrBits-1:2], NUM_CTX);
      end else if (write_fire) begin
        aw_held_q <= 1'b0;
      end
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
  logic [NUM_CTX-1:0] pointer_irq_error;
  logic [NUM_CTX-1:0] error_entry;

  assign write_global = write_fire && write_ok;

  for (genvar c = 0; c < NUM_CTX; c++) begin : gen_error_entry
    assign error_entry[c] = pointer_irq_error[c] && (status_i[c].state != CTX_ERROR);
  end

  always_comb begin
    irq_set = '0;
    irq_set[NUM_CTX-1:0] = irq_done_i;
    irq_set[IrqErrorBit+:NUM_CTX] = irq_error_i | error_entry;
    irq_clear = (write_global && wr_q.target == REG_IRQ_STATUS) ? w_data_q : '0;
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
    end else begin
      active_q <= 1'b1;
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      if (write_global) begin
        unique case (wr_q.target)
          REG_CTRL: lock_q <= lock_q | w_data_q[0];
          REG_IRQ_MASK: irq_mask_q <= w_data_q;
          REG_COAL_COUNT: coal_count_q <= w_data_q[7:0];
          REG_COAL_TIMEOUT: coal_timeout_q <= w_data_q[15:0];
          REG_KEY_TIMEOUT: key_timeout_q <= w_data_q;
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
      key_abandoned_q <= '0;
    end else begin
      // The count inputs only enable their counters, so they stay out of the carry chains.
      if (key_dropped_i) key_dropped_q <= key_dropped_q + 32'd1;
      if (key_abandoned_i) key_abandoned_q <= key_abandoned_q + 32'd1;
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
  regs_decoded_t rd;  // decoded read address
  slx_ctx_cfg_t rd_cfg;
  slx_ctx_status_t rd_status;

  slx_regs_ctx #(
      .NUM_CTX(NUM_CTX)
  ) u_ctx (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .wr_i           (wr_q),
      .data_i         (w_data_q),
      .lock_i         (lock_q),
      .check_i        (write_held && !late_first_q),
      .write_i        (write_global),
      .refuse_i       (write_fire && write_bad_pointer),
      .disabled_o     (ctx_disabled),
      .ctrl_ok_o      (ctx_ctrl_ok),
      .pointer_ok_o   (pointer_ok),
      .pointer_error_o(pointer_error),
      .read_index_i   (rd.index),
      .read_cfg_o     (rd_cfg),
      .read_status_o  (rd_status),
      .cfg_o          (cfg_o),
      .status_i       (status_i),
      .abort_o        (abort_o),
      .bad_pointer_o  (bad_pointer_o),
      .irq_error_o    (pointer_irq_error)
  );

  // DEBUG WINDOW
  logic        sel_halt;
  logic        sel_step;
  logic        sel_halted;
  logic        sel_ready;
  logic [ 3:0] sel_state;
  logic [31:0] sel_data;
  logic [ 1:0] dbg_core;
  logic [ 3:0] dbg_register;
  logic [ 7:0] dbg_word;

  slx_regs_dbg #(
      .NUM_CORES(NUM_CORES)
  ) u_dbg (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .permitted_i      (debug_permitted),
      .core_secret_i    (core_secret_i),
      .secret_offer_i   (secret_offer_i),
      .ctrl_write_i     (write_global && wr_q.target == REG_DBG_CTRL),
      .ctrl_pending_i   (late_first_q && wr_q.target == REG_DBG_CTRL),
      .select_write_i   (write_global && wr_q.target == REG_DBG_SELECT),
      .data_i           (w_data_q),
      .named_permitted_o(named_permitted),
      .sel_permitted_o  (sel_permitted),
      .sel_halt_o       (sel_halt),
      .sel_step_o       (sel_step),
      .sel_halted_o     (sel_halted),
      .sel_ready_o      (sel_ready),
      .sel_state_o      (sel_state),
      .sel_data_o       (sel_data),
      .core_o           (dbg_core),
      .register_o       (dbg_register),
      .word_o           (dbg_word),
      .dbg_req_o        (dbg_req_o),
      .dbg_rsp_i        (dbg_rsp_i),
      .core_halted_o    (core_halted_o)
  );

  // READ CHANNEL
  // The address is decoded in the cycle after AR and the data registered a cycle later.
  logic                         ar_held_q;
  logic      [LiteAddrBits-1:2] ar_addr_q;
  logic                         r_valid_q;
  logic      [     RegBits-1:0] r_data_q;
  axi_resp_e                    r_resp_q;
  logic                         ar_take;
  logic      [            31:0] rd_busy;
  logic      [     RegBits-1:0] rd_data;
  logic                         rd_ok;
  logic      [   IndexBits-1:0] rd_cq_mask;
  logic      [   IndexBits-1:0] rd_outstanding;
  logic                         rd_wait;

  assign axil_rsp_o.ar_ready = active_q && !ar_held_q && !r_valid_q;
  assign ar_take = axil_req_i.ar_valid && axil_rsp_o.ar_ready;
  assign rd = regs_decode(ar_addr_q, NUM_CTX);

  always_comb begin
    rd_busy = '0;
    for (int unsigned k = 0; k < NUM_CORES; k++) begin
      if (rd.index == CtxBits'(k)) rd_busy = busy_q[k];
    end
  end

  // A DBG_DATA read waits for the word while the core stays halted.
  assign rd_wait = rd.target == REG_DBG_DATA && sel_permitted && sel_halted && !sel_ready;

  assign rd_cq_mask = regs_index_mask(rd_cfg.cq_log2);
  assign rd_outstanding = (rd_status.cq_reserved - rd_status.cq_tail) & rd_cq_mask;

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
        rd_data[31:28] = Release;
      end
      REG_CTRL: rd_data[0] = lock_q;
      REG_STATUS: rd_data[3:0] = {lock_q, debug_en_i, debug_permitted, sweep_done_i};
      REG_IRQ_STATUS: rd_data = irq_status_q;
      REG_IRQ_MASK: rd_data = irq_mask_q;
      REG_COAL_COUNT: rd_data[7:0] = coal_count_q;
      REG_COAL_TIMEOUT: rd_data[15:0] = coal_timeout_q;
      REG_KEY_TIMEOUT: rd_data = key_timeout_q;
      REG_KEY_DROPPED: rd_data = key_dropped_q;
      REG_KEY_ABANDONED: rd_data = key_abandoned_q;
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
        rd_data[5:4] = dbg_core;
      end
      REG_DBG_STATUS: begin
        rd_data[0]   = sel_halted;
        rd_data[1]   = 1'b1;
        rd_data[2]   = sel_ready;
        rd_data[7:4] = sel_state;
      end
      REG_DBG_SELECT: begin
        rd_data[3:0]  = dbg_register;
        rd_data[15:8] = dbg_word;
      end
      REG_DBG_DATA: begin
        rd_data = sel_data;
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
  assign unused_fields = ^{axil_req_i.aw_addr[1:0], axil_req_i.ar_addr[1:0]};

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
  `SLX_ASSERT(IrqEventWins, (|irq_set) |=> (irq_status_q & $past(irq_set)) == $past(irq_set),
              clk_i, rst_ni)
  `SLX_COVER(IrqClearMeetsEvent, |(irq_set & irq_clear), clk_i, rst_ni)
  `SLX_ASSERT(LateWriteHeld, late_first_q |-> write_held && write_late, clk_i, rst_ni)

endmodule
