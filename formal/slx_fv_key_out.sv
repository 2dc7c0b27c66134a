// Proof harness for the result timeout of slx_key.
module slx_fv_key_out
  import slx_pkg::*;
#(
    parameter int unsigned PacketMax = 4  // longest packet in words
) (
    input logic clk_i,

    // staging and operand side
    input logic [             1:0] abort_i,
    input logic [            31:0] key_timeout_i,
    input logic                    stage_req_valid_i,
    input logic                    stage_req_slot_i,
    input logic [     CtxBits-1:0] stage_req_ctx_i,
    input logic [KeyWordsBits-1:0] stage_req_words_i,
    input logic                    word_ready_i,
    input logic                    key_req_ready_i,
    input logic                    key_in_valid_i,
    input logic [   KeyIdBits-1:0] key_in_id_i,
    input logic                    key_in_last_i,
    input logic                    key_in_error_i,

    // result slots and key manager
    input logic                 res_valid_i,
    input logic                 res_key_valid_i,
    input logic [KeyIdBits-1:0] res_id_i,
    input logic [         63:0] res_data_i,
    input logic                 res_last_i,
    input logic [          7:0] res_status_i,
    input logic                 key_out_ready_i
);

  localparam int unsigned TakenBits = $clog2(PacketMax);

  // RESET
  logic init_q = 1'b1;
  logic rst_ni;

  always_ff @(posedge clk_i) init_q <= 1'b0;
  assign rst_ni = !init_q;

  // DESIGN
  logic                 res_ready;
  logic                 res_drop;
  logic                 abandoned;
  logic                 key_req_valid;
  logic [KeyIdBits-1:0] key_req_id;
  logic                 key_out_valid;
  logic [KeyIdBits-1:0] key_out_id;
  logic [         63:0] key_out_data;
  logic                 key_out_last;
  logic [          7:0] key_out_status;

  /* verilator lint_off PINCONNECTEMPTY */
  slx_key #(
      .NUM_CORES(1),
      .NUM_CTX  (2)
  ) u_key (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .abort_i           (abort_i),
      .key_timeout_i     (key_timeout_i),
      .dropped_o         (),
      .abandoned_o       (abandoned),
      .stage_req_valid_i (stage_req_valid_i),
      .stage_req_slot_i  (stage_req_slot_i),
      .stage_req_ctx_i   (stage_req_ctx_i),
      .stage_req_handle_i('0),
      .stage_req_words_i (stage_req_words_i),
      .stage_grant_o     (),
      .stage_grant_id_o  (),
      .word_valid_o      (),
      .word_ready_i      (word_ready_i),
      .word_slot_o       (),
      .word_operand_o    (),
      .word_index_o      (),
      .word_data_o       (),
      .word_last_o       (),
      .fail_o            (),
      .res_valid_i       (res_valid_i),
      .res_ready_o       (res_ready),
      .res_key_valid_i   (res_key_valid_i),
      .res_id_i          (res_id_i),
      .res_data_i        (res_data_i),
      .res_last_i        (res_last_i),
      .res_status_i      (slx_status_e'(res_status_i)),
      .res_drop_o        (res_drop),
      .key_req_valid_o   (key_req_valid),
      .key_req_ready_i   (key_req_ready_i),
      .key_req_id_o      (key_req_id),
      .key_req_handle_o  (),
      .key_req_words_o   (),
      .key_in_valid_i    (key_in_valid_i),
      .key_in_ready_o    (),
      .key_in_id_i       (key_in_id_i),
      .key_in_data_i     ('0),
      .key_in_last_i     (key_in_last_i),
      .key_in_error_i    (key_in_error_i),
      .key_out_valid_o   (key_out_valid),
      .key_out_ready_i   (key_out_ready_i),
      .key_out_id_o      (key_out_id),
      .key_out_data_o    (key_out_data),
      .key_out_last_o    (key_out_last),
      .key_out_status_o  (key_out_status)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // RESULT SOURCE
  typedef struct packed {
    logic key_valid;
    logic [KeyIdBits-1:0] id;
    logic [63:0] data;
    logic last;
    logic [7:0] status;
  } res_word_t;

  res_word_t res_word;
  res_word_t held_word_q;
  logic res_pop;
  logic held_q;  // word offered last cycle and not taken
  logic inside_q;  // between the first and the final word of a packet
  logic [TakenBits-1:0] taken_q;
  logic packet_key_q;
  logic [KeyIdBits-1:0] packet_id_q;

  assign res_word = '{
          key_valid: res_key_valid_i,
          id: res_id_i,
          data: res_data_i,
          last: res_last_i,
          status: res_status_i
      };
  assign res_pop = res_valid_i && res_ready;

  always_ff @(posedge clk_i) begin
    held_word_q <= res_word;
    if (!rst_ni) begin
      held_q   <= 1'b0;
      inside_q <= 1'b0;
      taken_q  <= '0;
    end else begin
      held_q <= res_valid_i && !res_ready;
      if (res_pop) begin
        inside_q <= !res_last_i;
        taken_q <= res_last_i ? '0 : taken_q + 1'b1;
        packet_key_q <= res_key_valid_i;
        packet_id_q <= res_id_i;
      end
    end
  end

  // ACCEPTED REQUESTS
  // An ID is kept from the handshake of its request to the final word of its packet.
  logic [KeyIds-1:0] accepted_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      accepted_q <= '0;
    end else begin
      if (key_req_valid && key_req_ready_i) accepted_q[key_req_id] <= 1'b1;
      if (res_pop && res_last_i && res_key_valid_i) accepted_q[res_id_i] <= 1'b0;
    end
  end

  // SOURCE RULES
  // A packet only carries an ID in use whose request has left key_req, either
  // accepted or withdrawn, because its job has ended by then.
  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (held_q) assume (res_valid_i && res_word == held_word_q);
      if (inside_q && res_valid_i) begin
        assume (res_key_valid_i == packet_key_q);
        if (packet_key_q) assume (res_id_i == packet_id_q);
      end
      if (32'(taken_q) == PacketMax - 1 && res_valid_i) assume (res_last_i);
      if (res_valid_i && res_key_valid_i) begin
        assume (u_key.id_used_q[res_id_i]);
        assume (!(key_req_valid && key_req_id == res_id_i));
      end
    end
  end

  // PACKET DEADLINE
  // The deadline counter starts from KEY_TIMEOUT, at least 1, in the first cycle f
  // that a kept packet is offered and is zero from the deadline d on. The credit adds one for
  // every word taken and every cycle without a word, and it may never run out.
  logic kept;
  logic open_q;  // kept packet offered and its final word not yet taken
  logic [31:0] left_q;
  logic [31:0] left;
  logic [31:0] timeout;
  logic [31:0] credit_q;
  logic [31:0] credit;
  logic cut;
  logic past_q;  // the deadline lies in an earlier cycle
  logic out_wait_q;
  logic discarded_final_q;

  assign kept = res_key_valid_i && accepted_q[res_id_i];
  assign timeout = (key_timeout_i == '0) ? 32'd1 : key_timeout_i;
  assign left = open_q ? left_q : timeout;
  assign credit = open_q ? credit_q : timeout;
  assign cut = (left == '0);

  always_ff @(posedge clk_i) begin
    left_q   <= cut ? '0 : left - 1'b1;
    credit_q <= credit + 32'(res_pop) + 32'(!res_valid_i) - 1'b1;
    if (!rst_ni) begin
      open_q <= 1'b0;
      past_q <= 1'b0;
      out_wait_q <= 1'b0;
      discarded_final_q <= 1'b0;
    end else begin
      if (res_pop && res_last_i && kept) begin
        open_q <= 1'b0;
        past_q <= 1'b0;
      end else if (open_q || (res_valid_i && kept)) begin
        open_q <= 1'b1;
        past_q <= cut;
      end
      out_wait_q <= key_out_valid && !key_out_ready_i;
      discarded_final_q <= res_valid_i && kept && cut && res_last_i;
    end
  end

  // PROPERTIES
  always @(posedge clk_i) begin
    if (rst_ni) begin
      // valid falls before ready only in cycle d, and stays low after it
      if (out_wait_q && !key_out_valid) assert (open_q && left_q == '0 && !past_q);
      if (open_q && left_q == '0) assert (!key_out_valid);

      // sent whole before the deadline, each word discarded after it
      assert (res_drop == (res_valid_i && kept && cut));
      if (res_valid_i && kept && cut) assert (res_ready);
      assert (abandoned == discarded_final_q);

      // final word within KEY_TIMEOUT, words and gaps
      if ((open_q || kept) && credit == '0 && res_valid_i) assert (res_pop);

      // result word passed through
      assert (key_out_valid == (res_valid_i && kept && !cut));
      if (res_valid_i && kept && !cut) assert (res_ready == key_out_ready_i);
      if (res_valid_i && !kept) assert (res_ready);
      assert (key_out_id == res_id_i && key_out_data == (cut ? '0 : res_data_i));
      assert (key_out_last == res_last_i && key_out_status == res_status_i);
    end
  end

  // INDUCTION INVARIANTS
  always @(posedge clk_i) begin
    if (rst_ni) begin
      assert (accepted_q == u_key.id_sent_q);
      assert (u_key.out_open_q == open_q);
      if (open_q) begin
        assert (u_key.out_timer_q == left_q);
        assert (credit_q >= left_q);
        assert (inside_q || held_q);
        if (inside_q) assert (packet_key_q && accepted_q[packet_id_q]);
        if (held_q) assert (held_word_q.key_valid && accepted_q[held_word_q.id]);
      end
      if (inside_q && packet_key_q) begin
        assert (u_key.id_used_q[packet_id_q]);
        assert (!(key_req_valid && key_req_id == packet_id_q));
      end
    end
  end

  // REACHED CASES
  always @(posedge clk_i) begin
    if (rst_ni) begin
      cover (res_pop && kept && res_last_i && !cut && taken_q == 2'd2 && open_q);
      cover (out_wait_q && !key_out_valid && taken_q == 2'd1);
      cover (abandoned && !res_valid_i);
      cover (res_valid_i && kept && !open_q && key_timeout_i == '0 && !res_pop);
      cover (res_drop && res_last_i && 32'(taken_q) == PacketMax - 1);
      cover (open_q && !res_valid_i && cut);
      cover (res_pop && res_last_i && res_key_valid_i && !kept);
    end
  end

endmodule
