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
  localparam int unsigned BeatsMax = (W + BeatBits - 1) / BeatBits;
  localparam int unsigned BeatIndexBits = (BeatsMax > 1) ? $clog2(BeatsMax) : 1;
  localparam int unsigned ZeroBits = $clog2(BeatsMax + 1);

  if (W < WordBits || W > WidthMax || W % WordBits != 0) begin : gen_width_check
    $fatal(1, "slx_stage: W %0d must be a multiple of 64 from 64 to %0d", W, WidthMax);
  end
  if (NUM_CTX < 1 || NUM_CTX > CtxMax) begin : gen_ctx_check
    $fatal(1, "slx_stage: NUM_CTX %0d must be from 1 to %0d", NUM_CTX, CtxMax);
  end

  // INTAKE
  logic beat_valid;
  logic beat_slot;
  logic beat_operand;
  logic [BeatIndexBits-1:0] beat_index;
  logic [BeatBits-1:0] beat_data;
  logic beat_error;
  logic beat_last;
  logic beat_key;
  logic [1:0] beat_halves;
  logic stat_valid;
  logic stat_slot;
  logic stat_operand;
  logic stat_nonzero;
  logic [PowerBits-1:0] stat_low;
  logic [PowerBits-1:0] stat_high;
  logic stat_range;
  logic stat_error;
  logic stat_last;
  logic [WidthBits-1:0] slot_width[Slots];

  slx_stage_intake #(
      .W(W),
      .ClientId(ClientId)
  ) u_intake (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .rd_beat_valid_i(rd_beat_valid_i),
      .rd_beat_i(rd_beat_i),
      .key_word_valid_i(key_word_valid_i),
      .key_word_ready_o(key_word_ready_o),
      .key_word_slot_i(key_word_slot_i),
      .key_word_operand_i(key_word_operand_i),
      .key_word_index_i(key_word_index_i),
      .key_word_data_i(key_word_data_i),
      .key_word_last_i(key_word_last_i),
      .width_i(slot_width),
      .beat_valid_o(beat_valid),
      .beat_slot_o(beat_slot),
      .beat_operand_o(beat_operand),
      .beat_index_o(beat_index),
      .beat_data_o(beat_data),
      .beat_error_o(beat_error),
      .beat_last_o(beat_last),
      .beat_key_o(beat_key),
      .beat_halves_o(beat_halves),
      .stat_valid_o(stat_valid),
      .stat_slot_o(stat_slot),
      .stat_operand_o(stat_operand),
      .stat_nonzero_o(stat_nonzero),
      .stat_low_o(stat_low),
      .stat_high_o(stat_high),
      .stat_range_o(stat_range),
      .stat_error_o(stat_error),
      .stat_last_o(stat_last)
  );

  // SLOTS
  logic clear_done;
  logic [Slots-1:0] accepting;
  logic [Slots-1:0] zero;
  logic [ZeroBits-1:0] zero_count[Slots];
  logic stream_active;
  logic stream_slot;
  logic [PowerBits-1:0] stream_power;
  logic stream_swap;
  logic stream_substitute;
  logic [WidthBits-1:0] stream_width;

  slx_stage_slots #(
      .W(W),
      .NUM_CTX(NUM_CTX),
      .ClientId(ClientId)
  ) u_slots (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .clear_done_i(clear_done),
      .secret_o(secret_o),
      .disp_valid_i(disp_valid_i),
      .disp_job_i(disp_job_i),
      .disp_ready_o(disp_ready_o),
      .abort_i(abort_i),
      .cancel_valid_o(cancel_valid_o),
      .cancel_job_o(cancel_job_o),
      .cancel_ready_i(cancel_ready_i),
      .key_req_valid_o(key_req_valid_o),
      .key_req_slot_o(key_req_slot_o),
      .key_req_ctx_o(key_req_ctx_o),
      .key_req_handle_o(key_req_handle_o),
      .key_req_words_o(key_req_words_o),
      .key_grant_i(key_grant_i),
      .key_grant_id_i(key_grant_id_i),
      .key_fail_i(key_fail_i),
      .rd_req_valid_o(rd_req_valid_o),
      .rd_req_o(rd_req_o),
      .rd_req_ready_i(rd_req_ready_i),
      .beat_valid_i(beat_valid),
      .beat_slot_i(beat_slot),
      .beat_operand_i(beat_operand),
      .beat_index_i(beat_index),
      .beat_last_i(beat_last),
      .beat_key_i(beat_key),
      .stat_valid_i(stat_valid),
      .stat_slot_i(stat_slot),
      .stat_operand_i(stat_operand),
      .stat_nonzero_i(stat_nonzero),
      .stat_low_i(stat_low),
      .stat_high_i(stat_high),
      .stat_range_i(stat_range),
      .stat_error_i(stat_error),
      .stat_last_i(stat_last),
      .accepting_o(accepting),
      .width_o(slot_width),
      .zero_o(zero),
      .zero_count_o(zero_count),
      .job_valid_o(job_valid_o),
      .job_o(job_o),
      .job_take_i(job_take_i),
      .release_i(release_i),
      .word_start_i(word_start_i),
      .stream_active_i(stream_active),
      .stream_slot_o(stream_slot),
      .stream_power_o(stream_power),
      .stream_swap_o(stream_swap),
      .stream_substitute_o(stream_substitute),
      .stream_width_o(stream_width)
  );

  // STORAGE AND WORD STREAM
  slx_stage_store #(
      .W(W)
  ) u_store (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .clear_done_o(clear_done),
      .beat_valid_i(beat_valid),
      .beat_slot_i(beat_slot),
      .beat_operand_i(beat_operand),
      .beat_index_i(beat_index),
      .beat_data_i(beat_data),
      .beat_error_i(beat_error),
      .beat_halves_i(beat_halves),
      .accepting_i(accepting),
      .zero_i(zero),
      .zero_count_i(zero_count),
      .word_start_i(word_start_i),
      .stream_slot_i(stream_slot),
      .stream_power_i(stream_power),
      .stream_swap_i(stream_swap),
      .stream_substitute_i(stream_substitute),
      .stream_width_i(stream_width),
      .stream_active_o(stream_active),
      .word_valid_o(word_valid_o),
      .word_a_o(word_a_o),
      .word_b_o(word_b_o),
      .word_last_o(word_last_o)
  );

  assign clear_done_o = clear_done;

  // ASSERTIONS
  `SLX_ASSERT_KNOWN(ClearDoneKnown, clear_done_o, clk_i, rst_ni)
  `SLX_ASSERT_KNOWN(CancelKnown, cancel_valid_o, clk_i, rst_ni)

endmodule
