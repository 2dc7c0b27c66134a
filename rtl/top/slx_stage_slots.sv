// Slot states, operand checks, key requests and cancels of the two staging slots.
`include "slx_assert.svh"

module slx_stage_slots
  import slx_pkg::*;
  import slx_axi_pkg::*;
#(
    parameter int unsigned W = 1024,
    parameter int unsigned NUM_CTX = 8,
    parameter int unsigned ClientId = 1,
    localparam int unsigned Slots = 2,
    localparam int unsigned BeatsMax = (W + BeatBits - 1) / BeatBits,
    localparam int unsigned BeatIndexBits = (BeatsMax > 1) ? $clog2(BeatsMax) : 1,
    localparam int unsigned ZeroBits = $clog2(BeatsMax + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic clear_done_i,
    output logic secret_o,

    input  logic     disp_valid_i,
    input  slx_job_t disp_job_i,
    output logic     disp_ready_o,

    input logic [NUM_CTX-1:0] abort_i,

    output logic     cancel_valid_o,
    output slx_job_t cancel_job_o,
    input  logic     cancel_ready_i,

    output logic                    key_req_valid_o,
    output logic                    key_req_slot_o,
    output logic [     CtxBits-1:0] key_req_ctx_o,
    output logic [            31:0] key_req_handle_o,
    output logic [KeyWordsBits-1:0] key_req_words_o,
    input  logic                    key_grant_i,
    input  logic [   KeyIdBits-1:0] key_grant_id_i,
    input  logic [             1:0] key_fail_i,

    output logic        rd_req_valid_o,
    output dma_rd_req_t rd_req_o,
    input  logic        rd_req_ready_i,

    input logic                     beat_valid_i,
    input logic                     beat_slot_i,
    input logic                     beat_operand_i,
    input logic [BeatIndexBits-1:0] beat_index_i,
    input logic                     beat_last_i,
    input logic                     beat_key_i,

    input logic                 stat_valid_i,
    input logic                 stat_slot_i,
    input logic                 stat_operand_i,
    input logic                 stat_nonzero_i,
    input logic [PowerBits-1:0] stat_low_i,
    input logic [PowerBits-1:0] stat_high_i,
    input logic                 stat_range_i,
    input logic                 stat_error_i,
    input logic                 stat_last_i,

    output logic [Slots-1:0] accepting_o,
    output logic [WidthBits-1:0] width_o[Slots],
    output logic [Slots-1:0] zero_o,
    output logic [ZeroBits-1:0] zero_count_o[Slots],

    output logic        job_valid_o,
    output slx_staged_t job_o,
    input  logic        job_take_i,
    input  logic        release_i,

    input  logic                 word_start_i,
    input  logic                 stream_active_i,
    output logic                 stream_slot_o,
    output logic [PowerBits-1:0] stream_power_o,
    output logic                 stream_swap_o,
    output logic                 stream_substitute_o,
    output logic [WidthBits-1:0] stream_width_o
);

  // SIZES
  localparam int unsigned Operands = 2;  // 0 is A, 1 is B
  localparam int unsigned LaneBits = $clog2(BeatBits);
  localparam int unsigned ShiftBits = $clog2(WordBits);

  typedef enum logic [2:0] {
    SLOT_FREE,
    SLOT_LOAD,    // operand reads or key words outstanding
    SLOT_FINISH,  // both operands in, bit lengths being formed
    SLOT_READY,   // offered to the core
    SLOT_TAKEN,
    SLOT_DRAIN,   // read beats or a cancel still to come
    SLOT_ZERO     // secret slot being cleared
  } slot_state_e;

  function automatic logic [WidthBits-1:0] beats_of(input logic [WidthBits-1:0] width);
    return WidthBits'(((WidthBits + 1)'(width) + (WidthBits + 1)'(BeatBits - 1)) >> LaneBits);
  endfunction

  function automatic logic [WidthBits-1:0] words_of(input logic [WidthBits-1:0] width);
    return WidthBits'(((WidthBits + 1)'(width) + (WidthBits + 1)'(WordBits - 1)) >> ShiftBits);
  endfunction

  // SLOT STATE
  slot_state_e slot_state_d[Slots];
  slot_state_e slot_state_q[Slots];
  slx_status_e op_status_d[Slots];
  slx_status_e op_status_q[Slots];
  slx_job_t slot_job_q[Slots];

  // per operand: read not yet issued, beats still to come, last beat counted
  logic [Slots-1:0][Operands-1:0] pending_d, pending_q;
  logic [Slots-1:0][Operands-1:0] inflight_d, inflight_q;
  logic [Slots-1:0][Operands-1:0] complete_d, complete_q;
  logic [Slots-1:0][Operands-1:0] nonzero_d, nonzero_q;
  logic [Slots-1:0][Operands-1:0] range_d, range_q;
  logic [Slots-1:0] key_wait_d, key_wait_q;  // secret slot waiting for its key request
  logic [Slots-1:0] dead_d, dead_q;  // aborted before the core took it
  logic [Slots-1:0] cancel_d, cancel_q;  // its cancel not yet accepted
  logic [ZeroBits-1:0] zero_count_q[Slots];

  // operand statistics and the staged results
  logic [PowerBits-1:0] low_q[Slots][Operands];  // trailing zeros
  logic [PowerBits-1:0] high_q[Slots][Operands];  // highest set bit
  logic [PowerBits-1:0] power_q[Slots];
  logic swap_q[Slots];
  logic [WidthBits-1:0] bitlen_a_q[Slots];
  logic [WidthBits-1:0] bitlen_b_q[Slots];

  logic older_d, older_q;  // dispatched first of two occupied slots

  logic [CtxMax-1:0] abort_all;
  logic [Slots-1:0] aborted;
  logic [Slots-1:0] untaken;
  logic [Slots-1:0] taken;
  logic [Slots-1:0] killed;
  logic offer_slot;
  logic taken_slot;
  logic disp_slot;
  logic dispatch;
  logic take;

  assign abort_all = CtxMax'(abort_i);

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      aborted[s] = abort_all[slot_job_q[s].ctx];
      untaken[s] = slot_state_q[s] inside {SLOT_LOAD, SLOT_FINISH, SLOT_READY};
      taken[s] = (slot_state_q[s] == SLOT_TAKEN);
      accepting_o[s] = (slot_state_q[s] == SLOT_LOAD) && (op_status_q[s] == ST_DONE);
      width_o[s] = slot_job_q[s].width;
      zero_o[s] = (slot_state_q[s] == SLOT_ZERO);
      zero_count_o[s] = zero_count_q[s];
    end
  end

  // DISPATCH AND OFFER
  // Slots are offered in dispatch order, so a younger slot that fills first waits.
  assign disp_slot = (slot_state_q[0] != SLOT_FREE);
  assign disp_ready_o = clear_done_i &&
                        ((slot_state_q[0] == SLOT_FREE) || (slot_state_q[1] == SLOT_FREE));
  assign dispatch = disp_valid_i && disp_ready_o;

  assign offer_slot = (untaken[0] && untaken[1]) ? older_q : untaken[1];
  assign taken_slot = taken[1];
  assign job_valid_o = (slot_state_q[offer_slot] == SLOT_READY);
  assign take = job_take_i && job_valid_o;

  always_comb begin
    older_d = older_q;
    if (dispatch) begin
      older_d = (slot_state_q[!disp_slot] != SLOT_FREE) ? !disp_slot : disp_slot;
    end
  end

  always_comb begin
    secret_o = 1'b0;
    for (int s = 0; s < Slots; s++) begin
      secret_o |= (slot_state_q[s] != SLOT_FREE) && slot_job_q[s].secret;
    end
  end

  // Jobs that did not pass their checks carry the substitute pair a0 = b0 = 1.
  always_comb begin
    job_o.job = slot_job_q[offer_slot];
    job_o.op_status = op_status_q[offer_slot];
    if (op_status_q[offer_slot] == ST_DONE) begin
      job_o.power = power_q[offer_slot];
      job_o.swap = swap_q[offer_slot];
      job_o.bitlen_a = bitlen_a_q[offer_slot];
      job_o.bitlen_b = bitlen_b_q[offer_slot];
    end else begin
      job_o.power = '0;
      job_o.swap = 1'b0;
      job_o.bitlen_a = WidthBits'(1);
      job_o.bitlen_b = WidthBits'(1);
    end
  end

  // STREAM SOURCE
  assign stream_slot_o = job_take_i ? offer_slot : taken_slot;
  assign stream_power_o = power_q[stream_slot_o];
  assign stream_swap_o = swap_q[stream_slot_o];
  assign stream_substitute_o = (op_status_q[stream_slot_o] != ST_DONE);
  assign stream_width_o = slot_job_q[stream_slot_o].width;

  // READ REQUESTS
  logic rd_req_valid_q;
  dma_rd_req_t rd_req_q;
  logic [Slots-1:0] wants_read;
  logic req_load;
  logic req_slot;
  logic req_operand;

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      wants_read[s] = (|pending_q[s]) && !aborted[s];
    end
  end

  assign req_slot = (wants_read[0] && wants_read[1]) ? older_q : wants_read[1];
  assign req_operand = !pending_q[req_slot][0];
  assign req_load = (|wants_read) && (!rd_req_valid_q || rd_req_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_req_valid_q <= 1'b0;
    end else if (!rd_req_valid_q || rd_req_ready_i) begin
      rd_req_valid_q <= req_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_load) begin
      rd_req_q.client <= ClientBits'(ClientId);
      rd_req_q.tag <= ClientTagBits'({req_slot, req_operand});
      rd_req_q.addr <= req_operand ? slot_job_q[req_slot].b_addr : slot_job_q[req_slot].a_addr;
      rd_req_q.beats <= XferBeatsBits'(beats_of(slot_job_q[req_slot].width));
    end
  end

  assign rd_req_valid_o = rd_req_valid_q;
  assign rd_req_o = rd_req_q;

  // KEY REQUEST
  // The request is registered from the next slot state, so a slot asks from
  // the second cycle after its dispatch and stops in the cycle after its
  // grant. Only the valid is masked by the abort of its own context, because
  // slx_key must never grant an ID to an aborting context.
  logic [Slots-1:0] wants_key;
  logic key_pick;
  logic key_req_valid_q;
  logic key_req_slot_q;
  logic [CtxBits-1:0] key_req_ctx_q;
  logic [31:0] key_req_handle_q;
  logic [KeyWordsBits-1:0] key_req_words_q;
  logic key_grant;

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      wants_key[s] = key_wait_d[s] && (slot_state_q[s] == SLOT_LOAD) &&
                     (slot_state_d[s] == SLOT_LOAD);
    end
  end

  assign key_pick = (wants_key[0] && wants_key[1]) ? older_d : wants_key[1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_req_valid_q <= 1'b0;
      key_req_slot_q  <= 1'b0;
      key_req_ctx_q   <= '0;
    end else begin
      key_req_valid_q <= |wants_key;
      key_req_slot_q  <= key_pick;
      key_req_ctx_q   <= slot_job_q[key_pick].ctx;
    end
  end

  always_ff @(posedge clk_i) begin
    key_req_handle_q <= slot_job_q[key_pick].key_handle;
    key_req_words_q  <= KeyWordsBits'(words_of(slot_job_q[key_pick].width));
  end

  assign key_req_valid_o = key_req_valid_q && !abort_all[key_req_ctx_q];
  assign key_req_slot_o = key_req_slot_q;
  assign key_req_ctx_o = key_req_ctx_q;
  assign key_req_handle_o = key_req_handle_q;
  assign key_req_words_o = key_req_words_q;
  assign key_grant = key_grant_i && key_req_valid_o;

  // CANCEL
  // A dead slot's cancel is offered once the slot has no read in flight,
  // because the record that it becomes frees the operand buffers. A slot that
  // waits for its reads does not hold up the other, except that two slots of
  // one context leave oldest first. An offered cancel holds until the ring takes it.
  logic cancel_accept;
  logic cancel_hold;
  logic same_ctx;
  logic [Slots-1:0] cancel_open;
  logic cancel_pick;
  logic cancel_valid_d, cancel_valid_q;
  logic cancel_slot_d, cancel_slot_q;

  assign cancel_accept = cancel_valid_q && cancel_ready_i;
  assign cancel_hold = cancel_valid_q && !cancel_ready_i;
  assign same_ctx = (slot_job_q[0].ctx == slot_job_q[1].ctx);

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      cancel_open[s] = cancel_d[s] && !(|inflight_d[s]) &&
                       !(cancel_d[1-s] && same_ctx && older_d == 1'(1 - s));
    end
  end

  assign cancel_pick = (cancel_open[0] && cancel_open[1]) ? older_d : cancel_open[1];
  assign cancel_valid_d = cancel_hold || (|cancel_open);
  assign cancel_slot_d = cancel_hold ? cancel_slot_q : cancel_pick;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cancel_slot_q  <= 1'b0;
      cancel_valid_q <= 1'b0;
    end else begin
      cancel_slot_q  <= cancel_slot_d;
      cancel_valid_q <= cancel_valid_d;
    end
  end

  always_comb begin
    cancel_job_o = slot_job_q[cancel_slot_q];
    cancel_job_o.status = ST_ABORTED;
  end

  assign cancel_valid_o = cancel_valid_q;

  // SLOT CONTROL
  logic stat_counts;

  assign stat_counts = stat_valid_i && accepting_o[stat_slot_i];

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      slot_state_d[s] = slot_state_q[s];
      op_status_d[s] = op_status_q[s];
      key_wait_d[s] = key_wait_q[s];
      pending_d[s] = pending_q[s];
      inflight_d[s] = inflight_q[s];
      complete_d[s] = complete_q[s];
      nonzero_d[s] = nonzero_q[s];
      range_d[s] = range_q[s];
      dead_d[s] = dead_q[s];
      cancel_d[s] = cancel_q[s];
      killed[s] = 1'b0;

      if (key_grant && key_req_slot_q == 1'(s)) begin
        key_wait_d[s] = 1'b0;
      end
      if (req_load && req_slot == 1'(s)) begin
        pending_d[s][req_operand]  = 1'b0;
        inflight_d[s][req_operand] = 1'b1;
      end
      if (beat_valid_i && beat_slot_i == 1'(s) && beat_last_i) begin
        inflight_d[s][beat_operand_i] = 1'b0;
      end
      if (cancel_accept && cancel_slot_q == 1'(s)) begin
        cancel_d[s] = 1'b0;
      end

      unique case (slot_state_q[s])
        SLOT_FREE: begin
          if (dispatch && disp_slot == 1'(s)) begin
            slot_state_d[s] = SLOT_LOAD;
            op_status_d[s] = ST_DONE;
            pending_d[s] = disp_job_i.secret ? '0 : '1;
            key_wait_d[s] = disp_job_i.secret;
            complete_d[s] = '0;
            nonzero_d[s] = '0;
            range_d[s] = '0;
          end
        end
        SLOT_LOAD: begin
          if (key_fail_i[s] && op_status_q[s] == ST_DONE) begin
            slot_state_d[s] = SLOT_READY;
            op_status_d[s]  = ST_KEY_ERROR;
            key_wait_d[s]   = 1'b0;
          end else if (stat_counts && stat_slot_i == 1'(s)) begin
            if (stat_error_i) begin
              op_status_d[s] = ST_READ_ERROR;
              pending_d[s]   = '0;
            end else begin
              nonzero_d[s][stat_operand_i] = nonzero_q[s][stat_operand_i] | stat_nonzero_i;
              range_d[s][stat_operand_i] = range_q[s][stat_operand_i] | stat_range_i;
              complete_d[s][stat_operand_i] = complete_q[s][stat_operand_i] | stat_last_i;
            end
          end else if (&complete_q[s] && op_status_q[s] == ST_DONE) begin
            slot_state_d[s] = SLOT_FINISH;
          end else if (op_status_q[s] == ST_READ_ERROR && !(|inflight_q[s])) begin
            slot_state_d[s] = SLOT_READY;
          end
        end
        SLOT_FINISH: begin
          slot_state_d[s] = SLOT_READY;
          if (op_status_q[s] == ST_DONE) begin
            if (|range_q[s]) begin
              op_status_d[s] = ST_RANGE_ERROR;
            end else if (!(&nonzero_q[s])) begin
              op_status_d[s] = ST_ZERO_OPERAND;
            end
          end
        end
        SLOT_READY: begin
          if (take && offer_slot == 1'(s)) begin
            slot_state_d[s] = SLOT_TAKEN;
          end
        end
        SLOT_TAKEN: begin
          if (release_i) begin
            slot_state_d[s] = slot_job_q[s].secret ? SLOT_ZERO :
                              (|inflight_q[s]) ? SLOT_DRAIN : SLOT_FREE;
          end
        end
        SLOT_ZERO: begin
          op_status_d[s] = ST_DONE;
          nonzero_d[s] = '0;
          range_d[s] = '0;
          if (zero_count_q[s] == ZeroBits'(BeatsMax)) begin
            slot_state_d[s] = (|inflight_q[s] || cancel_q[s]) ? SLOT_DRAIN : SLOT_FREE;
          end
        end
        SLOT_DRAIN: begin
          if (!(|inflight_q[s]) && !cancel_q[s]) begin
            slot_state_d[s] = SLOT_FREE;
          end
        end
        default: slot_state_d[s] = SLOT_FREE;
      endcase

      // An abort wins over every outcome except a take in the same cycle. The
      // slot is dead from then on: it leaves through the cancel, is cleared if
      // secret, and waits for its read beats before it is free.
      if (untaken[s] && aborted[s] && !(take && offer_slot == 1'(s))) begin
        slot_state_d[s] = slot_job_q[s].secret ? SLOT_ZERO : SLOT_DRAIN;
        op_status_d[s] = ST_ABORTED;
        pending_d[s] = '0;
        key_wait_d[s] = 1'b0;
        dead_d[s] = 1'b1;
        cancel_d[s] = 1'b1;
        killed[s] = 1'b1;
      end

      if (slot_state_d[s] == SLOT_FREE) begin
        dead_d[s] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < Slots; s++) begin
        slot_state_q[s] <= SLOT_FREE;
        op_status_q[s]  <= ST_DONE;
      end
      pending_q <= '0;
      inflight_q <= '0;
      complete_q <= '0;
      nonzero_q <= '0;
      range_q <= '0;
      key_wait_q <= '0;
      dead_q <= '0;
      cancel_q <= '0;
      older_q <= 1'b0;
      for (int s = 0; s < Slots; s++) zero_count_q[s] <= '0;
    end else begin
      for (int s = 0; s < Slots; s++) begin
        slot_state_q[s] <= slot_state_d[s];
        op_status_q[s]  <= op_status_d[s];
      end
      pending_q <= pending_d;
      inflight_q <= inflight_d;
      complete_q <= complete_d;
      nonzero_q <= nonzero_d;
      range_q <= range_d;
      key_wait_q <= key_wait_d;
      dead_q <= dead_d;
      cancel_q <= cancel_d;
      older_q <= older_d;
      for (int s = 0; s < Slots; s++) begin
        zero_count_q[s] <= (slot_state_q[s] == SLOT_ZERO) ? zero_count_q[s] + 1'b1 : '0;
      end
    end
  end

  // SLOT DATA
  // The swap and power are taken when both operands are in, and the bit
  // lengths one cycle later, to keep the compare and the subtract apart.
  always_ff @(posedge clk_i) begin
    for (int s = 0; s < Slots; s++) begin
      if (dispatch && disp_slot == 1'(s)) begin
        slot_job_q[s] <= disp_job_i;
      end
      if (key_grant && key_req_slot_q == 1'(s)) begin
        slot_job_q[s].key_valid <= 1'b1;
        slot_job_q[s].key_id <= key_grant_id_i;
      end

      if (stat_counts && stat_slot_i == 1'(s) && stat_nonzero_i) begin
        if (!nonzero_q[s][stat_operand_i]) begin
          low_q[s][stat_operand_i] <= stat_low_i;
        end
        high_q[s][stat_operand_i] <= stat_high_i;
      end

      if (slot_state_q[s] == SLOT_LOAD) begin
        swap_q[s]  <= (low_q[s][0] < low_q[s][1]);
        power_q[s] <= (low_q[s][0] < low_q[s][1]) ? low_q[s][0] : low_q[s][1];
      end

      if (slot_state_q[s] == SLOT_FINISH) begin
        bitlen_a_q[s] <= (swap_q[s] ? high_q[s][1] : high_q[s][0]) + PowerBits'(1) - power_q[s];
        bitlen_b_q[s] <= (swap_q[s] ? high_q[s][0] : high_q[s][1]) + PowerBits'(1) - power_q[s];
      end

      // secret statistics
      if (slot_state_q[s] == SLOT_ZERO) begin
        low_q[s] <= '{default: '0};
        high_q[s] <= '{default: '0};
        power_q[s] <= '0;
        swap_q[s] <= 1'b0;
        bitlen_a_q[s] <= '0;
        bitlen_b_q[s] <= '0;
      end
    end
  end

  // ASSERTIONS
  logic beat_live;
  logic [Slots-1:0] slot_idle;

  assign beat_live = (slot_state_q[beat_slot_i] != SLOT_FREE) &&
                     (beat_key_i || inflight_q[beat_slot_i][beat_operand_i]);

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      slot_idle[s] = !(|pending_q[s]) && !(|inflight_q[s]);
    end
  end

  `SLX_ASSERT_KNOWN(DispValidKnown, disp_valid_i, clk_i, rst_ni)
  `SLX_ASSERT_KNOWN(TakeKnown, job_take_i, clk_i, rst_ni)
  `SLX_ASSERT_KNOWN(ReleaseKnown, release_i, clk_i, rst_ni)
  `SLX_ASSERT_KNOWN(JobValidKnown, job_valid_o, clk_i, rst_ni)
  `SLX_ASSERT_KNOWN(CancelValidKnown, cancel_valid_o, clk_i, rst_ni)
  `SLX_ASSERT_KNOWN(KeyReqValidKnown, key_req_valid_o, clk_i, rst_ni)

  `SLX_ASSERT_HANDSHAKE(DispHold, disp_valid_i, disp_ready_o, disp_job_i, clk_i, rst_ni)
  `SLX_ASSERT_HANDSHAKE(ReadReqHold, rd_req_valid_o, rd_req_ready_i, rd_req_o, clk_i, rst_ni)
  `SLX_ASSERT_HANDSHAKE(CancelHold, cancel_valid_o, cancel_ready_i, cancel_job_o, clk_i, rst_ni)
  // only an abort of the offered job withdraws it
  `SLX_ASSERT(JobHold, job_valid_o && !job_take_i && !aborted[offer_slot] |=> job_valid_o && $stable
                       (job_o), clk_i, rst_ni)
  `SLX_ASSERT(DispWidth, dispatch |-> disp_job_i.width != '0 && 32'(disp_job_i.width) <= W, clk_i,
              rst_ni)

  `SLX_ASSERT_IMM(DispAfterSweep, !dispatch || clear_done_i, clk_i, rst_ni)
  `SLX_ASSERT_IMM(TakeOffered, !job_take_i || job_valid_o, clk_i, rst_ni)
  `SLX_ASSERT_IMM(TakeOneAtATime, !job_take_i || !(|taken) || release_i, clk_i, rst_ni)
  `SLX_ASSERT_IMM(StartTaken, !word_start_i || (|taken) || job_take_i, clk_i, rst_ni)
  `SLX_ASSERT_IMM(ReleaseTaken, !release_i || (|taken), clk_i, rst_ni)
  `SLX_ASSERT_IMM(ReleaseAfterStream, !release_i || !(stream_active_i || word_start_i), clk_i,
                  rst_ni)
  `SLX_ASSERT_IMM(OneTaken, !(&taken), clk_i, rst_ni)
  `SLX_ASSERT_IMM(BeatForLiveSlot, !beat_valid_i || beat_live, clk_i, rst_ni)
  `SLX_ASSERT_IMM(ReadForOpenJob, !req_load || !slot_job_q[req_slot].secret, clk_i, rst_ni)
  `SLX_ASSERT_IMM(GrantOnRequest, !key_grant_i || key_req_valid_o, clk_i, rst_ni)
  `SLX_ASSERT_IMM(RequestForWaitingSlot,
                  !key_req_valid_q || (key_wait_q[key_req_slot_q] && !dead_q[key_req_slot_q]),
                  clk_i, rst_ni)
  // Key words of a closed request are dropped in slx_key and never reach a slot.
  `SLX_ASSERT_IMM(
      KeyWordForLoadingSlot,
      !(beat_valid_i && beat_key_i) || (slot_state_q[beat_slot_i] == SLOT_LOAD && slot_job_q[beat_slot_i].secret && !dead_q[beat_slot_i]),
      clk_i, rst_ni)
  `SLX_ASSERT_IMM(DeadNeverOffered, !job_valid_o || !dead_q[offer_slot], clk_i, rst_ni)
  `SLX_ASSERT_IMM(DeadNeverTaken, !take || !dead_q[offer_slot], clk_i, rst_ni)
  `SLX_ASSERT_IMM(DeadNeverStreamed, !word_start_i || !dead_q[stream_slot_o], clk_i, rst_ni)
  `SLX_ASSERT_IMM(CancelOfDeadSlot,
                  !cancel_valid_o || (dead_q[cancel_slot_q] && cancel_q[cancel_slot_q]), clk_i,
                  rst_ni)

  for (genvar s = 0; s < Slots; s++) begin : gen_slot_checks
    `SLX_ASSERT_IMM(FreeIsIdle, slot_state_q[s] != SLOT_FREE || slot_idle[s], clk_i, rst_ni)
    `SLX_ASSERT_IMM(FreeIsLive, slot_state_q[s] != SLOT_FREE || !(dead_q[s] || cancel_q[s]), clk_i,
                    rst_ni)
    `SLX_ASSERT_IMM(PendingWhileLoading, !(|pending_q[s]) || slot_state_q[s] == SLOT_LOAD, clk_i,
                    rst_ni)
    `SLX_ASSERT_IMM(ReadyIsComplete,
                    !(slot_state_q[s] inside {SLOT_READY, SLOT_TAKEN}) ||
                    op_status_q[s] != ST_DONE || slot_idle[s],
                    clk_i, rst_ni)
    `SLX_ASSERT_IMM(DeadIsParked, !dead_q[s] || slot_state_q[s] inside {SLOT_DRAIN, SLOT_ZERO},
                    clk_i, rst_ni)
    `SLX_ASSERT_IMM(KillOnce, !killed[s] || !dead_q[s], clk_i, rst_ni)
    `SLX_COVER(AbortReady, slot_state_q[s] == SLOT_READY && op_status_q[s] == ST_DONE && aborted[s],
               clk_i, rst_ni)
    `SLX_COVER(AbortLoading, slot_state_q[s] == SLOT_LOAD && killed[s], clk_i, rst_ni)
    `SLX_COVER(AbortSecret, killed[s] && slot_job_q[s].secret, clk_i, rst_ni)
    `SLX_COVER(CancelStalled, cancel_valid_o && !cancel_ready_i && cancel_slot_q == 1'(s), clk_i,
               rst_ni)
    `SLX_COVER(Drain, slot_state_q[s] == SLOT_DRAIN, clk_i, rst_ni)
    `SLX_COVER(KeyFail, key_fail_i[s] && slot_state_q[s] == SLOT_LOAD, clk_i, rst_ni)
  end

`ifndef SYNTHESIS
  // Each dead slot sends exactly one cancel before it is free again.
  logic [1:0] cancels_q[Slots];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < Slots; s++) cancels_q[s] <= '0;
    end else begin
      for (int s = 0; s < Slots; s++) begin
        if (killed[s]) begin
          cancels_q[s] <= '0;
        end else if (cancel_accept && cancel_slot_q == 1'(s) && cancels_q[s] != 2'd3) begin
          cancels_q[s] <= cancels_q[s] + 1'b1;
        end
      end
    end
  end

  for (genvar s = 0; s < Slots; s++) begin : gen_cancel_checks
    logic stats_clear;
    assign stats_clear = (low_q[s][0] == '0) && (low_q[s][1] == '0) &&
                         (high_q[s][0] == '0) && (high_q[s][1] == '0) &&
                         (power_q[s] == '0) && !swap_q[s] &&
                         (bitlen_a_q[s] == '0) && (bitlen_b_q[s] == '0);

    `SLX_ASSERT(OneCancel, dead_q[s] && slot_state_d[s] == SLOT_FREE |-> cancels_q[s] == 2'd1,
                clk_i, rst_ni)
    `SLX_ASSERT(NoCancelWhenLive, !dead_q[s] |-> !(cancel_accept && cancel_slot_q == 1'(s)), clk_i,
                rst_ni)
    `SLX_ASSERT(NoCancelInFlight, cancel_valid_o && cancel_slot_q == 1'(s) |-> !(|inflight_q[s]),
                clk_i, rst_ni)
    `SLX_ASSERT(NoOfferInFlight, job_valid_o && offer_slot == 1'(s) |-> !(|inflight_q[s]), clk_i,
                rst_ni)
    `SLX_ASSERT(
        StatsCleared,
        slot_state_q[s] == SLOT_ZERO && zero_count_q[s] == ZeroBits'(BeatsMax) |=> stats_clear,
        clk_i, rst_ni)
  end

  // Beats of one request arrive in order, which the trailing-zero count needs.
  logic [BeatIndexBits:0] expect_index_q[Slots][Operands];
  logic beat_in_order;
  logic [WidthBits-1:0] beat_final;
  logic beat_last_ok;

  always_ff @(posedge clk_i) begin
    if (req_load) begin
      expect_index_q[req_slot][req_operand] <= '0;
    end
    if (beat_valid_i && !beat_key_i) begin
      expect_index_q[beat_slot_i][beat_operand_i] <=
          expect_index_q[beat_slot_i][beat_operand_i] + 1'b1;
    end
  end

  assign beat_in_order = ((BeatIndexBits + 1)'(beat_index_i) ==
                          expect_index_q[beat_slot_i][beat_operand_i]);
  assign beat_final = beats_of(slot_job_q[beat_slot_i].width) - 1'b1;
  assign beat_last_ok = (beat_last_i == (WidthBits'(beat_index_i) == beat_final));

  `SLX_ASSERT_IMM(BeatInOrder, !beat_valid_i || beat_key_i || beat_in_order, clk_i, rst_ni)
  `SLX_ASSERT_IMM(LastBeat, !beat_valid_i || beat_key_i || beat_last_ok, clk_i, rst_ni)
`endif

endmodule
