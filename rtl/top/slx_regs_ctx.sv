// Context register bank with the doorbell, completion-head and control write checks.
`include "slx_assert.svh"

module slx_regs_ctx
  import slx_pkg::*;
  import slx_regs_pkg::*;
#(
    parameter int unsigned NUM_CTX = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input regs_decoded_t        wr_i,     // address of the held write
    input logic          [31:0] data_i,
    input logic                 lock_i,
    input logic                 check_i,  // load the registered pointer check
    input logic                 write_i,  // accepted write performed
    input logic                 refuse_i, // refused pointer write performed

    output logic disabled_o,  // addressed context is disabled
    output logic ctrl_ok_o,
    output logic pointer_ok_o,
    output logic pointer_error_o,  // refused pointer write sets the error bit

    input  logic            [CtxBits-1:0] read_index_i,
    output slx_ctx_cfg_t                  read_cfg_o,
    output slx_ctx_status_t               read_status_o,

    output slx_ctx_cfg_t    [NUM_CTX-1:0] cfg_o,
    input  slx_ctx_status_t [NUM_CTX-1:0] status_i,
    output logic            [NUM_CTX-1:0] abort_o,
    output logic            [NUM_CTX-1:0] bad_pointer_o,  // not for a check that saw ABORTING
    output logic            [NUM_CTX-1:0] irq_error_o     // sets the error bit
);

  localparam int unsigned CtxIdxBits = (NUM_CTX > 1) ? $clog2(NUM_CTX) : 1;

  // An index past the build's contexts selects context 0.
  function automatic logic [CtxIdxBits-1:0] ctx_index(input logic [CtxBits-1:0] index);
    return (32'(index) < NUM_CTX) ? CtxIdxBits'(index) : '0;
  endfunction

  function automatic logic size_valid(input logic [3:0] log2);
    return (32'(log2) >= RingLog2Min) && (32'(log2) <= RingLog2Max);
  endfunction

  slx_ctx_cfg_t                     cfg_q              [NUM_CTX];
  logic            [   NUM_CTX-1:0] abort_q;
  logic            [   NUM_CTX-1:0] bad_pointer_q;
  logic            [   NUM_CTX-1:0] irq_error_q;

  // WRITE CHECKS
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
  logic                             doorbell_form_ok;
  logic                             cq_head_form_ok;
  logic                             pointer_form_ok;
  logic                             pointer_state_ok;
  logic                             ctx_ctrl_ok;
  logic                             ctx_disabled;
  logic                             sizes_valid;
  logic                             new_enable;
  logic                             new_abort;
  logic            [           3:0] new_weight;
  logic                             pointer_ok_q;
  logic                             pointer_error_q;
  logic                             pointer_aborting_q;

  assign wr_value = data_i[IndexBits-1:0];
  assign new_enable = data_i[0];
  assign new_abort = data_i[1];
  assign new_weight = data_i[11:8];

  assign wr_ctx = ctx_index(wr_i.index);
  assign wr_cfg = cfg_q[wr_ctx];
  assign wr_status = status_i[wr_ctx];

  assign ctx_disabled = wr_status.state == CTX_DISABLED;
  assign wr_sq_mask = regs_index_mask(wr_cfg.sq_log2);
  assign wr_cq_mask = regs_index_mask(wr_cfg.cq_log2);

  // Doorbell: the new fill level may not shrink and may not exceed the ring size.
  assign fill_new = (wr_value - wr_status.sq_head) & wr_sq_mask;
  assign fill_old = (wr_cfg.sq_tail - wr_status.sq_head) & wr_sq_mask;
  assign doorbell_form_ok = ((wr_value & ~wr_sq_mask) == '0) && (fill_new >= fill_old) &&
                            (RingSizeBits'(fill_new) <= (RingSizeBits'(1) << wr_cfg.sq_log2));

  // Completion head: it may only move towards the tail.
  assign used_new = (wr_status.cq_tail - wr_value) & wr_cq_mask;
  assign used_old = (wr_status.cq_tail - wr_cfg.cq_head) & wr_cq_mask;
  assign cq_head_form_ok = ((wr_value & ~wr_cq_mask) == '0) && (used_new <= used_old);

  assign sizes_valid = size_valid(wr_cfg.sq_log2) && size_valid(wr_cfg.cq_log2);

  // Context control: enable and weight are locked on a running context, enable needs
  // valid ring sizes and a disabled context, and clearing it needs an idle one.
  always_comb begin
    ctx_ctrl_ok = 1'b1;
    if (lock_i && !ctx_disabled &&
        (new_enable != wr_cfg.enable || new_weight != wr_cfg.weight)) begin
      ctx_ctrl_ok = 1'b0;
    end
    if (new_enable && !wr_cfg.enable && (!sizes_valid || !ctx_disabled)) ctx_ctrl_ok = 1'b0;
    if (!new_enable && wr_cfg.enable && !wr_status.idle) ctx_ctrl_ok = 1'b0;
  end

  // The form and the state are checked apart, because a well-formed write that is
  // refused only because its context is aborting sets no error bit.
  assign pointer_form_ok = (wr_i.target == REG_SQ_TAIL) ? doorbell_form_ok : cq_head_form_ok;
  assign pointer_state_ok = (wr_i.target == REG_SQ_TAIL) ? wr_status.state == CTX_ACTIVE :
                                                          !ctx_disabled;

  // registered pointer check
  always_ff @(posedge clk_i) begin
    if (check_i) begin
      pointer_ok_q <= pointer_form_ok && pointer_state_ok;
      pointer_error_q <= !pointer_form_ok || !(pointer_state_ok || wr_status.state == CTX_ABORTING);
      pointer_aborting_q <= wr_status.state == CTX_ABORTING;
    end
  end

  assign disabled_o = ctx_disabled;
  assign ctrl_ok_o = ctx_ctrl_ok;
  assign pointer_ok_o = pointer_ok_q;
  assign pointer_error_o = pointer_error_q;

  // CONTEXT REGISTERS
  for (genvar c = 0; c < NUM_CTX; c++) begin : gen_ctx
    logic write_here;
    logic enable_set;

    assign write_here = write_i && (wr_i.index == CtxBits'(c));
    assign enable_set = new_enable && !cfg_q[c].enable;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cfg_q[c] <= '0;
        abort_q[c] <= 1'b0;
        bad_pointer_q[c] <= 1'b0;
        irq_error_q[c] <= 1'b0;
      end else begin
        abort_q[c] <= 1'b0;
        irq_error_q[c] <= refuse_i && (wr_i.index == CtxBits'(c));

        // The ring sees no pulse for a check that saw ABORTING, because the abort can end
        // before the pulse arrives and the ring would then enter ERROR from ACTIVE.
        bad_pointer_q[c] <= refuse_i && (wr_i.index == CtxBits'(c)) && !pointer_aborting_q;

        if (write_here) begin
          unique case (wr_i.target)
            REG_SQ_BASE_LO: cfg_q[c].sq_base[31:0] <= data_i;
            REG_SQ_BASE_HI: cfg_q[c].sq_base[63:32] <= data_i;
            REG_CQ_BASE_LO: cfg_q[c].cq_base[31:0] <= data_i;
            REG_CQ_BASE_HI: cfg_q[c].cq_base[63:32] <= data_i;
            REG_RING_SIZE: begin
              cfg_q[c].sq_log2 <= data_i[3:0];
              cfg_q[c].cq_log2 <= data_i[11:8];
            end
            REG_SQ_TAIL: cfg_q[c].sq_tail <= wr_value;
            REG_CQ_HEAD: cfg_q[c].cq_head <= wr_value;
            REG_CTX_CTRL: begin
              cfg_q[c].enable <= new_enable;
              cfg_q[c].drain  <= data_i[2];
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
  assign irq_error_o = irq_error_q;

  // READ SELECT
  logic [CtxIdxBits-1:0] read_ctx;

  assign read_ctx = ctx_index(read_index_i);
  assign read_cfg_o = cfg_q[read_ctx];
  assign read_status_o = status_i[read_ctx];

  // UNUSED
  logic unused_fields;
  assign unused_fields = ^{wr_i.debug, wr_cfg.sq_base, wr_cfg.cq_base, wr_cfg.drain, wr_status.cq_reserved};

  // ASSERTIONS
  `SLX_ASSERT(PulsesOneHot, $onehot0(abort_q | irq_error_q), clk_i, rst_ni)
  `SLX_ASSERT(PulsesFollowWrite, (|(abort_q | irq_error_q)) |-> $past(write_i || refuse_i), clk_i,
              rst_ni)
  `SLX_ASSERT(OneWriteKind, !(write_i && refuse_i), clk_i, rst_ni)
  `SLX_ASSERT(ErrorOnlyRefused, check_i |=> !(pointer_ok_q && pointer_error_q), clk_i, rst_ni)
  `SLX_ASSERT(NoErrorEntryFromAbort,
              check_i && wr_status.state == CTX_ABORTING |-> ##2 bad_pointer_q == '0, clk_i, rst_ni)
  `SLX_ASSERT(RingPulseSetsError, (bad_pointer_q & ~irq_error_q) == '0, clk_i, rst_ni)

endmodule
