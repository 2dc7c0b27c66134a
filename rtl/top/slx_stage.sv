// Double-buffered operand staging with width, zero and common-power checks.
`include "slx_assert.svh"

module slx_stage
  import slx_pkg::*;
  import slx_axi_pkg::*;
#(
    parameter int unsigned W = 1024,
    parameter int unsigned NUM_CTX = 8,
    parameter int unsigned ClientId = 1
) (
    input logic clk_i,
    input logic rst_ni,

    output logic clear_done_o,
    output logic secret_o,

    input  logic     disp_valid_i,
    input  slx_job_t disp_job_i,
    output logic     disp_ready_o,

    input logic [NUM_CTX-1:0] abort_i,

    output logic     cancel_valid_o,  // untaken job of an aborting context
    output slx_job_t cancel_job_o,
    input  logic     cancel_ready_i,

    output logic                    key_req_valid_o,
    output logic                    key_req_slot_o,
    output logic [     CtxBits-1:0] key_req_ctx_o,
    output logic [            31:0] key_req_handle_o,
    output logic [KeyWordsBits-1:0] key_req_words_o,
    input  logic                    key_grant_i,
    input  logic [   KeyIdBits-1:0] key_grant_id_i,

    input  logic                    key_word_valid_i,
    output logic                    key_word_ready_o,
    input  logic                    key_word_slot_i,
    input  logic                    key_word_operand_i,
    input  logic [KeyWordsBits-1:0] key_word_index_i,
    input  logic [    WordBits-1:0] key_word_data_i,
    input  logic                    key_word_last_i,     // final word of the operand
    input  logic [             1:0] key_fail_i,

    output logic         rd_req_valid_o,
    output dma_rd_req_t  rd_req_o,
    input  logic         rd_req_ready_i,
    input  logic         rd_beat_valid_i,
    input  dma_rd_beat_t rd_beat_i,

    output logic               job_valid_o,
    output slx_staged_t        job_o,
    input  logic               job_take_i,
    input  logic               word_start_i,
    output logic               word_valid_o,
    output logic        [63:0] word_a_o,
    output logic        [63:0] word_b_o,
    output logic               word_last_o,
    input  logic               release_i
);

  // SIZES
  localparam int unsigned Slots = 2;
  localparam int unsigned Operands = 2;  // 0 is A, 1 is B
  localparam int unsigned BeatsMax = (W + BeatBits - 1) / BeatBits;
  localparam int unsigned WordsMax = (W + WordBits - 1) / WordBits;
  localparam int unsigned BankAddrBits = (BeatsMax > 1) ? $clog2(BeatsMax) : 1;
  localparam int unsigned ZeroBits = $clog2(BeatsMax + 1);
  localparam int unsigned BeatIndexBits = (BeatsMax > 1) ? $clog2(BeatsMax) : 1;
  localparam int unsigned LaneBits = $clog2(BeatBits);
  localparam int unsigned ShiftBits = $clog2(WordBits);
  localparam int unsigned PositionBits = $clog2(2 * WordsMax + 1);
  localparam int unsigned CountBits = $clog2(WordsMax + 1);

  if (W < WordBits || W > WidthMax || W % WordBits != 0) begin : gen_width_check
    $fatal(1, "slx_stage: W %0d must be a multiple of 64 from 64 to %0d", W, WidthMax);
  end
  if (NUM_CTX < 1 || NUM_CTX > CtxMax) begin : gen_ctx_check
    $fatal(1, "slx_stage: NUM_CTX %0d must be from 1 to %0d", NUM_CTX, CtxMax);
  end

  typedef enum logic [2:0] {
    SLOT_FREE,
    SLOT_LOAD,    // operand reads outstanding
    SLOT_FINISH,  // both operands in, bit lengths being formed
    SLOT_READY,   // offered to the core
    SLOT_TAKEN,
    SLOT_DRAIN,   // released, read beats still to come
    SLOT_ZERO     // released secret slot being cleared
  } slot_state_e;

  // one operand beat on its way into a slot
  typedef struct packed {
    logic slot;
    logic operand;
    logic [BeatIndexBits-1:0] index;
    logic [BeatBits-1:0] data;
    logic error;
    logic last;
    logic key;  // operand word from the key port
    logic [1:0] halves;  // written halves, odd and even
  } fill_beat_t;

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
  logic [ZeroBits-1:0] zero_count_q[Slots];

  // operand statistics and the staged results
  logic [PowerBits-1:0] low_q[Slots][Operands];  // trailing zeros
  logic [PowerBits-1:0] high_q[Slots][Operands];  // highest set bit
  logic [PowerBits-1:0] power_q[Slots];
  logic swap_q[Slots];
  logic [WidthBits-1:0] bitlen_a_q[Slots];
  logic [WidthBits-1:0] bitlen_b_q[Slots];

  logic older_d, older_q;  // dispatched first of two occupied slots
  logic clear_done_q;

  logic [CtxMax-1:0] abort_all;
  logic [Slots-1:0] aborted;
  logic [Slots-1:0] untaken;
  logic [Slots-1:0] taken;
  logic [Slots-1:0] accepting;
  logic offer_slot;
  logic taken_slot;
  logic disp_slot;
  logic dispatch;
  logic take;

  assign abort_all = CtxMax'(abort_i);

  // CANCEL PATH
  logic unused_cancel_ready;
  assign cancel_valid_o = 1'b0;
  assign cancel_job_o = '0;
  assign unused_cancel_ready = cancel_ready_i;

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      aborted[s] = abort_all[slot_job_q[s].ctx];
      untaken[s] = slot_state_q[s] inside {SLOT_LOAD, SLOT_FINISH, SLOT_READY};
      taken[s] = (slot_state_q[s] == SLOT_TAKEN);
      accepting[s] = (slot_state_q[s] == SLOT_LOAD) && (op_status_q[s] == ST_DONE);
    end
  end

  // DISPATCH AND OFFER
  // Slots are offered in dispatch order, so a younger slot that fills first waits.
  assign disp_slot = (slot_state_q[0] != SLOT_FREE);
  assign disp_ready_o = clear_done_q &&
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

  // KEY REQUESTS
  logic [Slots-1:0] wants_key;
  logic key_slot;

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      wants_key[s] = key_wait_q[s] && (slot_state_q[s] == SLOT_LOAD) && !aborted[s];
    end
  end

  assign key_slot = (wants_key[0] && wants_key[1]) ? older_q : wants_key[1];
  assign key_req_valid_o = |wants_key;
  assign key_req_slot_o = key_slot;
  assign key_req_ctx_o = slot_job_q[key_slot].ctx;
  assign key_req_handle_o = slot_job_q[key_slot].key_handle;
  assign key_req_words_o = KeyWordsBits'(words_of(slot_job_q[key_slot].width));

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

  // BEAT INTAKE
  // Every operand beat and key word enters through this register. Read beats
  // cannot wait, so a key word yields to them.
  logic beat_mine;
  logic key_take;
  logic beat_valid_q;
  fill_beat_t beat_d;
  fill_beat_t beat_q;

  assign beat_mine = rd_beat_valid_i && (rd_beat_i.client == ClientBits'(ClientId));
  assign key_word_ready_o = !beat_mine;
  assign key_take = key_word_valid_i && !beat_mine;

  // A key word is placed in its half of a beat. The final word of an operand
  // with an odd word count also clears the upper half, which the funnel shift reads.
  always_comb begin
    beat_d = '0;
    if (beat_mine) begin
      beat_d.slot = rd_beat_i.tag[1];
      beat_d.operand = rd_beat_i.tag[0];
      beat_d.index = BeatIndexBits'(rd_beat_i.beat);
      beat_d.data = rd_beat_i.data;
      beat_d.error = rd_beat_i.error;
      beat_d.last = rd_beat_i.last;
      beat_d.halves = 2'b11;
    end else if (key_take) begin
      beat_d.slot = key_word_slot_i;
      beat_d.operand = key_word_operand_i;
      beat_d.index = BeatIndexBits'(key_word_index_i >> 1);
      beat_d.data = key_word_index_i[0] ? {key_word_data_i, WordBits'(0)} :
                                          {WordBits'(0), key_word_data_i};
      beat_d.last = key_word_last_i;
      beat_d.key = 1'b1;
      beat_d.halves = key_word_index_i[0] ? 2'b10 : {key_word_last_i, 1'b1};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= beat_mine || key_take;
    end
  end

  always_ff @(posedge clk_i) begin
    beat_q <= beat_d;
  end

  // BEAT SCAN
  logic beat_nonzero;
  logic [LaneBits-1:0] beat_low;
  logic [LaneBits-1:0] beat_high;
  logic [LaneBits-1:0] beat_edge;
  logic [BeatBits-1:0] above_width;
  logic beat_range;

  slx_stage_scan #(
      .Width(BeatBits)
  ) u_scan (
      .data_i(beat_q.data),
      .nonzero_o(beat_nonzero),
      .low_o(beat_low),
      .high_o(beat_high)
  );

  // Only the last beat can reach past w, from bit w mod 128 upward.
  assign beat_edge = LaneBits'(slot_job_q[beat_q.slot].width);

  always_comb begin
    for (int p = 0; p < BeatBits; p++) begin
      above_width[p] = (beat_edge != '0) && (LaneBits'(p) >= beat_edge);
    end
  end

  assign beat_range = beat_q.last && (|(beat_q.data & above_width));

  // scan results, one cycle behind the intake
  logic stat_valid_q;
  logic stat_slot_q;
  logic stat_operand_q;
  logic [BeatIndexBits-1:0] stat_index_q;
  logic stat_nonzero_q;
  logic [LaneBits-1:0] stat_low_q;
  logic [LaneBits-1:0] stat_high_q;
  logic stat_range_q;
  logic stat_error_q;
  logic stat_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_valid_q <= 1'b0;
    end else begin
      stat_valid_q <= beat_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!beat_valid_q) begin
      stat_low_q  <= '0;
      stat_high_q <= '0;
    end else begin
      stat_slot_q <= beat_q.slot;
      stat_operand_q <= beat_q.operand;
      stat_index_q <= beat_q.index;
      stat_nonzero_q <= beat_nonzero;
      stat_low_q <= beat_low;
      stat_high_q <= beat_high;
      stat_range_q <= beat_range;
      stat_error_q <= beat_q.error;
      stat_last_q <= beat_q.last;
    end
  end

  // SLOT CONTROL
  logic stat_counts;
  logic [PowerBits-1:0] stat_low_bit;
  logic [PowerBits-1:0] stat_high_bit;

  assign stat_counts   = stat_valid_q && accepting[stat_slot_q];
  assign stat_low_bit  = PowerBits'({stat_index_q, stat_low_q});
  assign stat_high_bit = PowerBits'({stat_index_q, stat_high_q});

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

      if (key_grant_i && key_slot == 1'(s)) begin
        key_wait_d[s] = 1'b0;
      end
      if (req_load && req_slot == 1'(s)) begin
        pending_d[s][req_operand]  = 1'b0;
        inflight_d[s][req_operand] = 1'b1;
      end
      if (beat_valid_q && beat_q.slot == 1'(s) && beat_q.last) begin
        inflight_d[s][beat_q.operand] = 1'b0;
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
          end else if (stat_counts && stat_slot_q == 1'(s)) begin
            if (stat_error_q) begin
              slot_state_d[s] = SLOT_READY;
              op_status_d[s] = ST_READ_ERROR;
              pending_d[s] = '0;
            end else begin
              nonzero_d[s][stat_operand_q] = nonzero_q[s][stat_operand_q] | stat_nonzero_q;
              range_d[s][stat_operand_q] = range_q[s][stat_operand_q] | stat_range_q;
              complete_d[s][stat_operand_q] = complete_q[s][stat_operand_q] | stat_last_q;
            end
          end else if (&complete_q[s] && op_status_q[s] == ST_DONE) begin
            slot_state_d[s] = SLOT_FINISH;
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
          if (zero_count_q[s] == ZeroBits'(BeatsMax)) begin
            slot_state_d[s] = SLOT_FREE;
          end
        end
        SLOT_DRAIN: begin
          if (!(|inflight_q[s])) begin
            slot_state_d[s] = SLOT_FREE;
          end
        end
        default: slot_state_d[s] = SLOT_FREE;
      endcase

      // An abort wins over every outcome except a take in the same cycle.
      if (untaken[s] && aborted[s] && !(take && offer_slot == 1'(s))) begin
        slot_state_d[s] = SLOT_READY;
        op_status_d[s] = ST_ABORTED;
        pending_d[s] = '0;
        key_wait_d[s] = 1'b0;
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
      if (key_grant_i && key_slot == 1'(s)) begin
        slot_job_q[s].key_valid <= 1'b1;
        slot_job_q[s].key_id <= key_grant_id_i;
      end

      if (stat_counts && stat_slot_q == 1'(s) && stat_nonzero_q) begin
        if (!nonzero_q[s][stat_operand_q]) begin
          low_q[s][stat_operand_q] <= stat_low_bit;
        end
        high_q[s][stat_operand_q] <= stat_high_bit;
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

  // POST-RESET SWEEP
  // Same pattern as the clearing of a slot: one row a cycle, then a read-back.
  logic [ZeroBits-1:0] sweep_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_addr_q <= '0;
      clear_done_q <= 1'b0;
    end else if (!clear_done_q) begin
      sweep_addr_q <= sweep_addr_q + 1'b1;
      clear_done_q <= (sweep_addr_q == ZeroBits'(BeatsMax));
    end
  end

  assign clear_done_o = clear_done_q;

  // STAGING BANKS
  // Each operand is split into an even-word and an odd-word bank, so any two
  // adjacent words of the funnel shift are read in one cycle.
  // Each slot has its own banks, so a slot is cleared while the other fills.
  logic [Slots-1:0][Operands-1:0][1:0] bank_write;
  logic [Slots-1:0][BankAddrBits-1:0] bank_write_addr;
  logic [Slots-1:0][BeatBits-1:0] bank_write_data;
  logic [Slots-1:0][1:0] bank_read;  // 0 even, 1 odd
  logic [BankAddrBits-1:0] bank_read_addr[Slots][2];
  logic [WordBits-1:0] bank_read_data[Slots][Operands][2];
  logic beat_write;

  assign beat_write = beat_valid_q && accepting[beat_q.slot] && !beat_q.error;

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      bank_write[s] = '0;
      bank_write_addr[s] = BankAddrBits'(beat_q.index);
      bank_write_data[s] = beat_q.data;
      if (!clear_done_q) begin
        bank_write[s] = {Operands * 2{sweep_addr_q < ZeroBits'(BeatsMax)}};
        bank_write_addr[s] = BankAddrBits'(sweep_addr_q);
        bank_write_data[s] = '0;
      end else if (slot_state_q[s] == SLOT_ZERO) begin
        bank_write[s] = {Operands * 2{zero_count_q[s] < ZeroBits'(BeatsMax)}};
        bank_write_addr[s] = BankAddrBits'(zero_count_q[s]);
        bank_write_data[s] = '0;
      end else if (beat_q.slot == 1'(s)) begin
        bank_write[s][beat_q.operand] = beat_q.halves & {2{beat_write}};
      end
    end
  end

  for (genvar slot = 0; slot < Slots; slot++) begin : gen_slot
    for (genvar operand = 0; operand < Operands; operand++) begin : gen_operand
      for (genvar half = 0; half < 2; half++) begin : gen_half
        slx_ram_1r1w #(
            .Width(WordBits),
            .Depth(BeatsMax)
        ) u_bank (
            .clk_i(clk_i),
            .rst_ni(rst_ni),
            .write_i(bank_write[slot][operand][half]),
            .write_addr_i(bank_write_addr[slot]),
            .write_data_i(bank_write_data[slot][half*WordBits+:WordBits]),
            .read_i(bank_read[slot][half]),
            .read_addr_i(bank_read_addr[slot][half]),
            .read_data_o(bank_read_data[slot][operand][half])
        );
      end
    end
  end

  // WORD STREAM
  // Word i of a core operand is bits 64*(i + off) + shift of the stored one,
  // so each cycle reads stored words j = i + off and j + 1 from both banks.
  logic stream_active_q;
  logic [CountBits-1:0] stream_count_q;
  logic stream_slot_q;
  logic [PositionBits-1:0] stream_offset_q;
  logic [ShiftBits-1:0] stream_shift_q;
  logic stream_swap_q;
  logic stream_substitute_q;
  logic [CountBits-1:0] stream_words_q;
  logic [PositionBits-1:0] stream_beats_q;
  logic stream_slot;
  logic stream_last;
  logic [PositionBits-1:0] position;
  logic [PositionBits-1:0] even_index;
  logic [PositionBits-1:0] odd_index;
  logic even_ok;
  logic odd_ok;

  assign stream_slot = job_take_i ? offer_slot : taken_slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_active_q <= 1'b0;
      stream_count_q  <= '0;
    end else if (word_start_i) begin
      stream_active_q <= 1'b1;
      stream_count_q  <= '0;
    end else if (stream_active_q) begin
      stream_active_q <= !stream_last;
      stream_count_q  <= stream_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (word_start_i) begin
      stream_slot_q <= stream_slot;
      stream_offset_q <= PositionBits'(power_q[stream_slot] >> ShiftBits);
      stream_shift_q <= ShiftBits'(power_q[stream_slot]);
      stream_swap_q <= swap_q[stream_slot];
      stream_substitute_q <= (op_status_q[stream_slot] != ST_DONE);
      stream_words_q <= CountBits'(words_of(slot_job_q[stream_slot].width));
      stream_beats_q <= PositionBits'(beats_of(slot_job_q[stream_slot].width));
    end
  end

  assign stream_last = (stream_count_q == stream_words_q - 1'b1);
  assign position = stream_offset_q + PositionBits'(stream_count_q);
  assign even_index = (position + 1'b1) >> 1;
  assign odd_index = position >> 1;
  assign even_ok = (even_index < stream_beats_q);
  assign odd_ok = (odd_index < stream_beats_q);

  // The sweep and the clearing of a slot end by reading back a cleared word,
  // so no RAM output register keeps old data.
  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      bank_read_addr[s][0] = BankAddrBits'(even_index);
      bank_read_addr[s][1] = BankAddrBits'(odd_index);
      if (!clear_done_q) begin
        bank_read[s] = {2{sweep_addr_q == ZeroBits'(BeatsMax)}};
        bank_read_addr[s][0] = '0;
        bank_read_addr[s][1] = '0;
      end else if (slot_state_q[s] == SLOT_ZERO) begin
        bank_read[s] = {2{zero_count_q[s] == ZeroBits'(BeatsMax)}};
        bank_read_addr[s][0] = '0;
        bank_read_addr[s][1] = '0;
      end else begin
        bank_read[s][0] = stream_active_q && stream_slot_q == 1'(s) && !stream_substitute_q &&
                          even_ok;
        bank_read[s][1] = stream_active_q && stream_slot_q == 1'(s) && !stream_substitute_q &&
                          odd_ok;
      end
    end
  end

  // fetch stage, in step with the RAM read
  logic fetch_valid_q;
  logic fetch_slot_q;
  logic fetch_last_q;
  logic fetch_first_q;
  logic fetch_odd_q;
  logic fetch_even_ok_q;
  logic fetch_odd_ok_q;
  logic [ShiftBits-1:0] fetch_shift_q;
  logic fetch_swap_q;
  logic fetch_substitute_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_valid_q <= 1'b0;
    end else begin
      fetch_valid_q <= stream_active_q && !word_start_i;
    end
  end

  always_ff @(posedge clk_i) begin
    fetch_slot_q <= stream_slot_q;
    fetch_last_q <= stream_last;
    fetch_first_q <= (stream_count_q == '0);
    fetch_odd_q <= position[0];
    fetch_even_ok_q <= even_ok && !stream_substitute_q;
    fetch_odd_ok_q <= odd_ok && !stream_substitute_q;
    fetch_shift_q <= stream_shift_q;
    fetch_swap_q <= stream_swap_q;
    fetch_substitute_q <= stream_substitute_q;
  end

  // funnel shift
  logic [WordBits-1:0] lower_word  [Operands];
  logic [WordBits-1:0] upper_word  [Operands];
  logic [WordBits-1:0] shifted_word[Operands];
  logic [WordBits-1:0] word_a_d;
  logic [WordBits-1:0] word_b_d;

  always_comb begin
    for (int op = 0; op < Operands; op++) begin
      logic [WordBits-1:0] even_word;
      logic [WordBits-1:0] odd_word;
      even_word = fetch_even_ok_q ? bank_read_data[fetch_slot_q][op][0] : '0;
      odd_word = fetch_odd_ok_q ? bank_read_data[fetch_slot_q][op][1] : '0;
      lower_word[op] = fetch_odd_q ? odd_word : even_word;
      upper_word[op] = fetch_odd_q ? even_word : odd_word;
      shifted_word[op] = WordBits'({upper_word[op], lower_word[op]} >> fetch_shift_q);
    end

    if (!clear_done_q) begin
      word_a_d = '0;
      word_b_d = '0;
    end else if (fetch_substitute_q) begin
      word_a_d = WordBits'(fetch_first_q);
      word_b_d = WordBits'(fetch_first_q);
    end else if (fetch_swap_q) begin
      word_a_d = shifted_word[1];
      word_b_d = shifted_word[0];
    end else begin
      word_a_d = shifted_word[0];
      word_b_d = shifted_word[1];
    end
  end

  logic word_valid_q;
  logic word_last_q;
  logic [WordBits-1:0] word_a_q;
  logic [WordBits-1:0] word_b_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_valid_q <= 1'b0;
      word_last_q  <= 1'b0;
    end else begin
      word_valid_q <= fetch_valid_q && !word_start_i;
      word_last_q  <= fetch_valid_q && !word_start_i && fetch_last_q;
    end
  end

  // The word registers return to zero between words, so no operand word stays behind.
  always_ff @(posedge clk_i) begin
    word_a_q <= fetch_valid_q ? word_a_d : '0;
    word_b_q <= fetch_valid_q ? word_b_d : '0;
  end

  assign word_valid_o = word_valid_q;
  assign word_last_o = word_last_q;
  assign word_a_o = word_a_q;
  assign word_b_o = word_b_q;

  // UNUSED
  logic unused_beat_fields;
  assign unused_beat_fields = ^{rd_beat_i.tag[ClientTagBits-1:2], rd_beat_i.beat};

  // ASSERTIONS
  logic beat_fields_ok;
  logic beat_live;
  logic [Slots-1:0] slot_idle;

  assign beat_fields_ok = (rd_beat_i.tag[ClientTagBits-1:2] == '0) &&
                          (32'(rd_beat_i.beat) < BeatsMax);
  assign beat_live = (slot_state_q[beat_q.slot] != SLOT_FREE) &&
                     (beat_q.key || inflight_q[beat_q.slot][beat_q.operand]);

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      slot_idle[s] = !(|pending_q[s]) && !(|inflight_q[s]);
    end
  end

  `SLX_ASSERT_KNOWN(DispValidKnown, disp_valid_i, clk_i, rst_ni)
  `SLX_ASSERT_KNOWN(TakeKnown, job_take_i, clk_i, rst_ni)
  `SLX_ASSERT_KNOWN(StartKnown, word_start_i, clk_i, rst_ni)
  `SLX_ASSERT_KNOWN(ReleaseKnown, release_i, clk_i, rst_ni)
  `SLX_ASSERT_KNOWN(BeatValidKnown, rd_beat_valid_i, clk_i, rst_ni)
  `SLX_ASSERT_KNOWN(JobValidKnown, job_valid_o, clk_i, rst_ni)
  `SLX_ASSERT_KNOWN(WordValidKnown, word_valid_o, clk_i, rst_ni)

  `SLX_ASSERT_HANDSHAKE(DispHold, disp_valid_i, disp_ready_o, disp_job_i, clk_i, rst_ni)
  `SLX_ASSERT_HANDSHAKE(ReadReqHold, rd_req_valid_o, rd_req_ready_i, rd_req_o, clk_i, rst_ni)
  `SLX_ASSERT(JobHold, job_valid_o && !job_take_i |=> job_valid_o && $stable(job_o.job), clk_i,
              rst_ni)
  // an abort may turn the offered job into ABORTED, nothing else changes
  `SLX_ASSERT(JobStable, job_valid_o && !job_take_i |=> $stable(job_o)
                         || job_o.op_status == ST_ABORTED, clk_i, rst_ni)
  `SLX_ASSERT(DispWidth, dispatch |-> disp_job_i.width != '0 && 32'(disp_job_i.width) <= W, clk_i,
              rst_ni)

  `SLX_ASSERT_IMM(DispAfterSweep, !dispatch || clear_done_q, clk_i, rst_ni)
  `SLX_ASSERT_IMM(TakeOffered, !job_take_i || job_valid_o, clk_i, rst_ni)
  `SLX_ASSERT_IMM(TakeOneAtATime, !job_take_i || !(|taken) || release_i, clk_i, rst_ni)
  `SLX_ASSERT_IMM(StartTaken, !word_start_i || (|taken) || job_take_i, clk_i, rst_ni)
  `SLX_ASSERT_IMM(ReleaseTaken, !release_i || (|taken), clk_i, rst_ni)
  `SLX_ASSERT_IMM(ReleaseAfterStream, !release_i || !(stream_active_q || word_start_i), clk_i,
                  rst_ni)
  `SLX_ASSERT_IMM(OneTaken, !(&taken), clk_i, rst_ni)
  `SLX_ASSERT_IMM(BeatFields, !beat_mine || beat_fields_ok, clk_i, rst_ni)
  `SLX_ASSERT_IMM(BeatForLiveSlot, !beat_valid_q || beat_live, clk_i, rst_ni)
  `SLX_ASSERT_IMM(KeyWordForSecret, !key_take || slot_job_q[key_word_slot_i].secret, clk_i, rst_ni)
  `SLX_ASSERT_IMM(ReadForOpenJob, !req_load || !slot_job_q[req_slot].secret, clk_i, rst_ni)

  for (genvar s = 0; s < Slots; s++) begin : gen_slot_checks
    `SLX_ASSERT_IMM(FreeIsIdle, slot_state_q[s] != SLOT_FREE || slot_idle[s], clk_i, rst_ni)
    `SLX_ASSERT_IMM(PendingWhileLoading, !(|pending_q[s]) || slot_state_q[s] == SLOT_LOAD, clk_i,
                    rst_ni)
    `SLX_ASSERT_IMM(ReadyIsComplete,
                    !(slot_state_q[s] inside {SLOT_READY, SLOT_TAKEN}) ||
                    op_status_q[s] != ST_DONE || slot_idle[s],
                    clk_i, rst_ni)
    `SLX_COVER(AbortReady, slot_state_q[s] == SLOT_READY && op_status_q[s] == ST_DONE && aborted[s],
               clk_i, rst_ni)
    `SLX_COVER(Drain, slot_state_q[s] == SLOT_DRAIN, clk_i, rst_ni)
    `SLX_COVER(KeyFail, key_fail_i[s] && slot_state_q[s] == SLOT_LOAD, clk_i, rst_ni)
  end

`ifndef SYNTHESIS
`ifndef SLX_RAM_MACRO
  // Every bank row and output register of a slot is zero once its clearing ends.
  logic [Slots-1:0][Operands-1:0][1:0] bank_clear;

  for (genvar slot = 0; slot < Slots; slot++) begin : gen_clear_check
    for (genvar operand = 0; operand < Operands; operand++) begin : gen_operand
      for (genvar half = 0; half < 2; half++) begin : gen_half
        always_comb begin
          bank_clear[slot][operand][half] =
              (gen_slot[slot].gen_operand[operand].gen_half[half].u_bank.read_data_o == '0);
          for (int row = 0; row < BeatsMax; row++) begin
            if (gen_slot[slot].gen_operand[operand].gen_half[half].u_bank.storage_q[row] != '0) begin
              bank_clear[slot][operand][half] = 1'b0;
            end
          end
        end
      end
    end

    logic stats_clear;
    assign stats_clear = (low_q[slot][0] == '0) && (low_q[slot][1] == '0) &&
                         (high_q[slot][0] == '0) && (high_q[slot][1] == '0) &&
                         (power_q[slot] == '0) && !swap_q[slot] &&
                         (bitlen_a_q[slot] == '0) && (bitlen_b_q[slot] == '0);

    `SLX_ASSERT(SlotCleared,
                slot_state_q[slot] == SLOT_ZERO && zero_count_q[slot] == ZeroBits'(BeatsMax)
                |=> (&bank_clear[slot]) && stats_clear,
                clk_i, rst_ni)
  end

  `SLX_ASSERT(SweepCleared, !clear_done_q && sweep_addr_q == ZeroBits'(BeatsMax) |=> &bank_clear,
              clk_i, rst_ni)
`endif

  // Beats of one request arrive in order, which the trailing-zero count needs.
  logic [BeatIndexBits:0] expect_index_q[Slots][Operands];
  logic beat_in_order;
  logic [WidthBits-1:0] beat_final;
  logic beat_last_ok;

  always_ff @(posedge clk_i) begin
    if (req_load) begin
      expect_index_q[req_slot][req_operand] <= '0;
    end
    if (beat_valid_q && !beat_q.key) begin
      expect_index_q[beat_q.slot][beat_q.operand] <=
          expect_index_q[beat_q.slot][beat_q.operand] + 1'b1;
    end
  end

  assign beat_in_order = ((BeatIndexBits + 1)'(beat_q.index) ==
                          expect_index_q[beat_q.slot][beat_q.operand]);
  assign beat_final = beats_of(slot_job_q[beat_q.slot].width) - 1'b1;
  assign beat_last_ok = (beat_q.last == (WidthBits'(beat_q.index) == beat_final));

  `SLX_ASSERT_IMM(BeatInOrder, !beat_valid_q || beat_q.key || beat_in_order, clk_i, rst_ni)
  `SLX_ASSERT_IMM(LastBeat, !beat_valid_q || beat_q.key || beat_last_ok, clk_i, rst_ni)
`endif

endmodule
