// Miter of slx_key against a mutated copy, both driven by the same free inputs.
module slx_fv_key_miter
  import slx_pkg::*;
#(
    parameter  int unsigned NUM_CORES = 2,
    parameter  int unsigned NUM_CTX   = 2,
    localparam int unsigned NC        = NUM_CORES,
    localparam int unsigned Entries   = 2 * NC
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [NUM_CTX-1:0] abort_i,
    input logic [       31:0] key_timeout_i,

    input logic [NC-1:0]                   stage_req_valid_i,
    input logic [NC-1:0]                   stage_req_slot_i,
    input logic [NC-1:0][     CtxBits-1:0] stage_req_ctx_i,
    input logic [NC-1:0][            31:0] stage_req_handle_i,
    input logic [NC-1:0][KeyWordsBits-1:0] stage_req_words_i,
    input logic [NC-1:0]                   word_ready_i,

    input logic                        res_valid_i,
    input logic                        res_key_valid_i,
    input logic        [KeyIdBits-1:0] res_id_i,
    input logic        [         63:0] res_data_i,
    input logic                        res_last_i,
    input slx_status_e                 res_status_i,

    input logic                 key_req_ready_i,
    input logic                 key_in_valid_i,
    input logic [KeyIdBits-1:0] key_in_id_i,
    input logic [         63:0] key_in_data_i,
    input logic                 key_in_last_i,
    input logic                 key_in_error_i,
    input logic                 key_out_ready_i
);

  logic [1:0]                        dropped;
  logic [1:0]                        abandoned;
  logic [1:0][          NC-1:0]      stage_grant;
  logic [1:0][   KeyIdBits-1:0]      stage_grant_id;
  logic [1:0][          NC-1:0]      word_valid;
  logic [1:0]                        word_slot;
  logic [1:0]                        word_operand;
  logic [1:0][KeyWordsBits-1:0]      word_index;
  logic [1:0][    WordBits-1:0]      word_data;
  logic [1:0]                        word_last;
  logic [1:0][          NC-1:0][1:0] fail;
  logic [1:0]                        res_ready;
  logic [1:0]                        res_drop;
  logic [1:0]                        key_req_valid;
  logic [1:0][   KeyIdBits-1:0]      key_req_id;
  logic [1:0][            31:0]      key_req_handle;
  logic [1:0][KeyWordsBits-1:0]      key_req_words;
  logic [1:0]                        key_in_ready;
  logic [1:0]                        key_out_valid;
  logic [1:0][   KeyIdBits-1:0]      key_out_id;
  logic [1:0][            63:0]      key_out_data;
  logic [1:0]                        key_out_last;
  logic [1:0][             7:0]      key_out_status;

  // RESET IN THE FIRST CYCLE
  logic                              started_q = 1'b0;
  logic                              reset_n;

  always @(posedge clk_i) started_q <= 1'b1;

  assign reset_n = started_q && rst_ni;

  // ORIGINAL AND MUTANT
  slx_key #(
      .NUM_CORES(NUM_CORES),
      .NUM_CTX  (NUM_CTX)
  ) u_original (
      .clk_i             (clk_i),
      .rst_ni            (reset_n),
      .abort_i           (abort_i),
      .key_timeout_i     (key_timeout_i),
      .dropped_o         (dropped[0]),
      .abandoned_o       (abandoned[0]),
      .stage_req_valid_i (stage_req_valid_i),
      .stage_req_slot_i  (stage_req_slot_i),
      .stage_req_ctx_i   (stage_req_ctx_i),
      .stage_req_handle_i(stage_req_handle_i),
      .stage_req_words_i (stage_req_words_i),
      .stage_grant_o     (stage_grant[0]),
      .stage_grant_id_o  (stage_grant_id[0]),
      .word_valid_o      (word_valid[0]),
      .word_ready_i      (word_ready_i),
      .word_slot_o       (word_slot[0]),
      .word_operand_o    (word_operand[0]),
      .word_index_o      (word_index[0]),
      .word_data_o       (word_data[0]),
      .word_last_o       (word_last[0]),
      .fail_o            (fail[0]),
      .res_valid_i       (res_valid_i),
      .res_ready_o       (res_ready[0]),
      .res_key_valid_i   (res_key_valid_i),
      .res_id_i          (res_id_i),
      .res_data_i        (res_data_i),
      .res_last_i        (res_last_i),
      .res_status_i      (res_status_i),
      .res_drop_o        (res_drop[0]),
      .key_req_valid_o   (key_req_valid[0]),
      .key_req_ready_i   (key_req_ready_i),
      .key_req_id_o      (key_req_id[0]),
      .key_req_handle_o  (key_req_handle[0]),
      .key_req_words_o   (key_req_words[0]),
      .key_in_valid_i    (key_in_valid_i),
      .key_in_ready_o    (key_in_ready[0]),
      .key_in_id_i       (key_in_id_i),
      .key_in_data_i     (key_in_data_i),
      .key_in_last_i     (key_in_last_i),
      .key_in_error_i    (key_in_error_i),
      .key_out_valid_o   (key_out_valid[0]),
      .key_out_ready_i   (key_out_ready_i),
      .key_out_id_o      (key_out_id[0]),
      .key_out_data_o    (key_out_data[0]),
      .key_out_last_o    (key_out_last[0]),
      .key_out_status_o  (key_out_status[0])
  );

  slx_key_mutant #(
      .NUM_CORES(NUM_CORES),
      .NUM_CTX  (NUM_CTX)
  ) u_mutant (
      .clk_i             (clk_i),
      .rst_ni            (reset_n),
      .abort_i           (abort_i),
      .key_timeout_i     (key_timeout_i),
      .dropped_o         (dropped[1]),
      .abandoned_o       (abandoned[1]),
      .stage_req_valid_i (stage_req_valid_i),
      .stage_req_slot_i  (stage_req_slot_i),
      .stage_req_ctx_i   (stage_req_ctx_i),
      .stage_req_handle_i(stage_req_handle_i),
      .stage_req_words_i (stage_req_words_i),
      .stage_grant_o     (stage_grant[1]),
      .stage_grant_id_o  (stage_grant_id[1]),
      .word_valid_o      (word_valid[1]),
      .word_ready_i      (word_ready_i),
      .word_slot_o       (word_slot[1]),
      .word_operand_o    (word_operand[1]),
      .word_index_o      (word_index[1]),
      .word_data_o       (word_data[1]),
      .word_last_o       (word_last[1]),
      .fail_o            (fail[1]),
      .res_valid_i       (res_valid_i),
      .res_ready_o       (res_ready[1]),
      .res_key_valid_i   (res_key_valid_i),
      .res_id_i          (res_id_i),
      .res_data_i        (res_data_i),
      .res_last_i        (res_last_i),
      .res_status_i      (res_status_i),
      .res_drop_o        (res_drop[1]),
      .key_req_valid_o   (key_req_valid[1]),
      .key_req_ready_i   (key_req_ready_i),
      .key_req_id_o      (key_req_id[1]),
      .key_req_handle_o  (key_req_handle[1]),
      .key_req_words_o   (key_req_words[1]),
      .key_in_valid_i    (key_in_valid_i),
      .key_in_ready_o    (key_in_ready[1]),
      .key_in_id_i       (key_in_id_i),
      .key_in_data_i     (key_in_data_i),
      .key_in_last_i     (key_in_last_i),
      .key_in_error_i    (key_in_error_i),
      .key_out_valid_o   (key_out_valid[1]),
      .key_out_ready_i   (key_out_ready_i),
      .key_out_id_o      (key_out_id[1]),
      .key_out_data_o    (key_out_data[1]),
      .key_out_last_o    (key_out_last[1]),
      .key_out_status_o  (key_out_status[1])
  );

  // OUTPUTS AGREE, reset included
  always @(*) begin
    assert (dropped[0] == dropped[1]);
    assert (abandoned[0] == abandoned[1]);
    assert (stage_grant[0] == stage_grant[1]);
    assert (stage_grant_id[0] == stage_grant_id[1]);
    assert (word_valid[0] == word_valid[1]);
    assert (word_slot[0] == word_slot[1]);
    assert (word_operand[0] == word_operand[1]);
    assert (word_index[0] == word_index[1]);
    assert (word_data[0] == word_data[1]);
    assert (word_last[0] == word_last[1]);
    assert (fail[0] == fail[1]);
    assert (res_ready[0] == res_ready[1]);
    assert (res_drop[0] == res_drop[1]);
    assert (key_req_valid[0] == key_req_valid[1]);
    assert (key_req_id[0] == key_req_id[1]);
    assert (key_req_handle[0] == key_req_handle[1]);
    assert (key_req_words[0] == key_req_words[1]);
    assert (key_in_ready[0] == key_in_ready[1]);
    assert (key_out_valid[0] == key_out_valid[1]);
    assert (key_out_id[0] == key_out_id[1]);
    assert (key_out_data[0] == key_out_data[1]);
    assert (key_out_last[0] == key_out_last[1]);
    assert (key_out_status[0] == key_out_status[1]);
  end

  // INDUCTION INVARIANTS
  // Every register of the two copies agrees, except the result packet timer,
  // which agrees while a packet is open. A closed packet reloads the timer
  // in every cycle and never reads it. Registers that feed only assertions
  // are left out.
`define SAME(name) (u_original.name == u_mutant.name)
  logic same_request, same_result, same_ids, same_entries, same_fifo;

  assign same_request = `SAME(req_valid_q) && `SAME(pick_last_q) && `SAME(req_id_q) &&
      `SAME(req_handle_q) && `SAME(req_words_q) && `SAME(req_entry_q) && `SAME(dropped_q);

  assign same_result = `SAME(out_open_q) && `SAME(abandoned_q) &&
      (!u_original.out_open_q || `SAME(out_timer_q));

  always @(*) begin
    same_ids = `SAME(id_used_q) && `SAME(id_sent_q) && `SAME(id_open_q) && `SAME(id_epoch_q);
    for (int i = 0; i < KeyIds; i++) same_ids &= `SAME(id_entry_q[i]);
  end

  always @(*) begin
    same_entries = `SAME(busy_q);
    for (int e = 0; e < Entries; e++) begin
      same_entries &= `SAME(entry_id_q[e]) && `SAME(entry_ctx_q[e]) && `SAME(entry_words_q[e]) &&
          `SAME(entry_count_q[e]) && `SAME(entry_timer_q[e]);
    end
  end

  always @(*) begin
    same_fifo = `SAME(u_in.write_ptr_q) && `SAME(u_in.read_ptr_q) && `SAME(u_in.active_q);
    for (int i = 0; i < 2; i++) same_fifo &= `SAME(u_in.storage_q[i]);
  end

  // Core numbers past the build's read undefined bits, which the prover
  // would choose apart in the two copies.
  always @(*) begin
    assert (32'(u_original.pick_last_q) < NC);
    assert (same_request);
    assert (same_result);
    assert (same_ids);
    assert (same_entries);
    assert (same_fifo);
  end
`undef SAME

endmodule
