// Secret result packets, read word by word from the head slots to the key port.
`include "slx_assert.svh"

module slx_cpl_key #(
    parameter int unsigned W = 1024,
    parameter int unsigned NUM_CORES = 2,
    localparam int unsigned FW = 2 * ((W + 2 + 127) / 128),  // words per result field
    localparam int unsigned RA = $clog2(3 * FW),
    localparam int unsigned SlotBeatBits = RA - 1,
    localparam int unsigned CoreIdxBits = (NUM_CORES > 1) ? $clog2(NUM_CORES) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // slots with a packet to send, and status-only packets without a slot
    input  logic                    [NUM_CORES-1:0] slot_valid_i,
    input  logic                    [NUM_CORES-1:0] slot_slot_i,
    input  slx_cpl_pkg::slot_info_t [NUM_CORES-1:0] slot_info_i,
    input  logic                    [NUM_CORES-1:0] packet_valid_i,
    input  slx_cpl_pkg::slot_info_t [NUM_CORES-1:0] packet_info_i,
    output logic                    [NUM_CORES-1:0] packet_take_o,
    input  logic                                    cancel_valid_i,  // cancelled staged job
    input  slx_cpl_pkg::slot_info_t                 cancel_info_i,
    output logic                                    cancel_take_o,

    // slot moves and RAM reads
    output logic                                                    start_o,
    output logic [ CoreIdxBits-1:0]                                 pick_o,
    output logic                                                    end_o,
    output logic [ CoreIdxBits-1:0]                                 core_o,
    output logic                                                    slot_o,
    output logic                                                    read_o,
    output logic                                                    bank_o,
    output logic [SlotBeatBits-1:0]                                 row_o,
    input  logic [   NUM_CORES-1:0][1:0][slx_axi_pkg::DataBits-1:0] ram_beat_i,

    // secret results for the key port
    output logic key_valid_o,
    input logic key_ready_i,
    output logic key_id_valid_o,
    output logic [slx_pkg::KeyIdBits-1:0] key_id_o,
    output logic [63:0] key_data_o,
    output logic key_last_o,
    output slx_pkg::slx_status_e key_status_o,
    input logic key_drop_i,  // word cut at the deadline
    output logic cut_o,
    output logic end_expired_o
);

  import slx_pkg::*;
  import slx_cpl_pkg::*;

  localparam int unsigned KeyDepth = 4;
  localparam int unsigned FieldStride = FW / 2;  // beats from one field to the next

  typedef struct packed {
    logic id_valid;
    logic [KeyIdBits-1:0] id;
    logic [63:0] data;
    logic last;
    slx_status_e status;
  } key_word_t;

  typedef struct packed {
    logic [KeyIdBits-1:0] id;
    slx_status_e status;
    logic [PacketBits-1:0] words;
  } status_packet_t;

  // STATUS PACKETS
  // Packets of ABORTED jobs hold no slot and wait here. Each carries a key ID
  // that slx_key keeps in use until the packet has passed, so the queue never
  // holds more than KeyIds of them. The last source is a job cancelled from
  // staging after its key request was granted.
  localparam int unsigned Sources = NUM_CORES + 1;
  localparam int unsigned SourceBits = $clog2(Sources);

  logic [Sources-1:0] packet_request;
  slot_info_t [Sources-1:0] packet_source;
  logic [SourceBits-1:0] packet_last_q;
  logic [SourceBits-1:0] packet_pick;
  logic packet_found;
  logic [Sources-1:0] packet_take;
  logic queue_push;
  logic queue_ready;
  logic queue_valid;
  logic queue_pop;
  status_packet_t queue_in;
  status_packet_t queue_head;
  // Only the key fields of a bypassed result are queued.
  /* verilator lint_off UNUSEDSIGNAL */
  slot_info_t packet_info;
  /* verilator lint_on UNUSEDSIGNAL */

  assign packet_request = {cancel_valid_i, packet_valid_i};
  assign packet_source  = {cancel_info_i, packet_info_i};

  slx_rr_pick #(
      .N(Sources)
  ) u_packet_pick (
      .request_i(packet_request),
      .last_i   (packet_last_q),
      .found_o  (packet_found),
      .index_o  (packet_pick)
  );

  assign packet_info = packet_source[packet_pick];
  assign queue_push = packet_found && queue_ready;
  assign queue_in = '{
          id: packet_info.key_id,
          status: packet_info.key_status,
          words: packet_info.key_words
      };

  always_comb begin
    packet_take = '0;
    packet_take[packet_pick] = queue_push;
  end

  assign packet_take_o = packet_take[NUM_CORES-1:0];
  assign cancel_take_o = packet_take[NUM_CORES];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) packet_last_q <= SourceBits'(Sources - 1);
    else if (queue_push) packet_last_q <= packet_pick;
  end

  /* verilator lint_off PINCONNECTEMPTY */
  slx_fifo #(
      .Depth(KeyIds),
      .T    (status_packet_t)
  ) u_status_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(queue_push),
      .push_ready_o(queue_ready),
      .push_data_i (queue_in),
      .pop_valid_o (queue_valid),
      .pop_ready_i (queue_pop),
      .pop_data_o  (queue_head),
      .count_o     (),
      .full_o      (),
      .empty_o     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // KEY PACKETS
  // One packet at a time. The slot is cleared once its last word has left
  // the word FIFO, which clears its own entries as they go.
  logic [CoreIdxBits-1:0] key_last_q;
  logic [CoreIdxBits-1:0] key_pick;
  logic key_found;
  logic key_start;
  logic use_queue;
  logic prefer_queue_q;
  logic from_queue_q;
  slot_info_t start_info;
  logic key_active_q;
  logic [CoreIdxBits-1:0] key_core_q;
  logic key_slot_q;
  // Only the key fields of the slot are read here.
  /* verilator lint_off UNUSEDSIGNAL */
  slot_info_t key_info_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [1:0] key_field_q;
  logic [FieldBeatBits:0] key_word_q;  // word within the field
  logic [PacketBits-1:0] key_left_q;
  logic key_issue;
  logic key_end;
  logic key_pend_q;
  logic key_pend_last_q;
  logic key_pend_bank_q;
  logic [$clog2(KeyDepth + 1)-1:0] key_count;
  logic key_fifo_ready;
  logic key_fifo_empty;
  key_word_t key_in;
  key_word_t key_out;
  logic [SlotBeatBits-1:0] key_row;
  logic [63:0] key_ram_word;

  slx_rr_pick #(
      .N(NUM_CORES)
  ) u_key_pick (
      .request_i(slot_valid_i),
      .last_i   (key_last_q),
      .found_o  (key_found),
      .index_o  (key_pick)
  );

  // The queue and the slots take turns when both wait.
  assign use_queue = queue_valid && (prefer_queue_q || !key_found);
  assign key_start = !key_active_q && (key_found || queue_valid);
  assign queue_pop = key_start && use_queue;

  always_comb begin
    start_info = slot_info_i[key_pick];
    if (use_queue) begin
      start_info = '0;
      start_info.key_id_valid = 1'b1;
      start_info.key_id = queue_head.id;
      start_info.key_status = queue_head.status;
      start_info.key_words = queue_head.words;
    end
  end

  assign key_issue = key_active_q && (key_left_q != '0) &&
                     (32'(key_count) + 32'(key_pend_q) < KeyDepth);
  assign key_end = key_active_q && (key_left_q == '0) && !key_pend_q && key_fifo_empty;
  assign key_row = SlotBeatBits'(key_field_q) * SlotBeatBits'(FieldStride) +
                   SlotBeatBits'(key_word_q >> 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_last_q <= CoreIdxBits'(NUM_CORES - 1);
      prefer_queue_q <= 1'b0;
      from_queue_q <= 1'b0;
      key_active_q <= 1'b0;
      key_left_q <= '0;
      key_pend_q <= 1'b0;
    end else begin
      key_pend_q <= key_issue;
      if (key_start) begin
        if (!use_queue) key_last_q <= key_pick;
        prefer_queue_q <= !use_queue;
        from_queue_q <= use_queue;
        key_active_q <= 1'b1;
        key_left_q <= start_info.key_words;
      end else if (key_end) begin
        key_active_q <= 1'b0;
      end else if (key_issue) begin
        key_left_q <= key_left_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (key_start) begin
      key_core_q  <= key_pick;
      key_slot_q  <= slot_slot_i[key_pick];
      key_info_q  <= start_info;
      key_field_q <= '0;
      key_word_q  <= '0;
    end else if (key_issue) begin
      if (key_word_q == {key_info_q.field_beats, 1'b0} - 1'b1) begin
        key_field_q <= key_field_q + 1'b1;
        key_word_q  <= '0;
      end else begin
        key_word_q <= key_word_q + 1'b1;
      end
    end
    key_pend_last_q <= key_left_q == PacketBits'(1);
    key_pend_bank_q <= key_word_q[0];
  end

  // A packet with one word cut at its deadline ends as KEY_ERROR.
  logic key_expired_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) key_expired_q <= 1'b0;
    else if (key_start) key_expired_q <= 1'b0;
    else if (key_valid_o && key_drop_i) key_expired_q <= 1'b1;
  end

  // The cut is taken from the flag, a cycle after the first drop, to keep
  // key_drop_i off the post and error-path readies.
  assign end_expired_o = key_expired_q;
  assign cut_o = key_active_q && key_expired_q;

  assign start_o = key_start && !use_queue;
  assign pick_o = key_pick;
  assign end_o = key_end && !from_queue_q;
  assign core_o = key_core_q;
  assign slot_o = key_slot_q;
  assign read_o = key_issue && key_info_q.key_data;
  assign bank_o = key_word_q[0];
  assign row_o = key_row;

  // WORD FIFO
  assign key_ram_word = ram_beat_i[key_core_q][key_slot_q][64*key_pend_bank_q+:64];

  assign key_in = '{
          id_valid: key_info_q.key_id_valid,
          id: key_info_q.key_id,
          data: key_info_q.key_data ? key_ram_word : 64'd0,
          last: key_pend_last_q,
          status: key_info_q.key_status
      };

  /* verilator lint_off PINCONNECTEMPTY */
  slx_fifo #(
      .Depth    (KeyDepth),
      .T        (key_word_t),
      .ZeroOnPop(1'b1)
  ) u_key_words (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(key_pend_q),
      .push_ready_o(key_fifo_ready),
      .push_data_i (key_in),
      .pop_valid_o (key_valid_o),
      .pop_ready_i (key_ready_i),
      .pop_data_o  (key_out),
      .count_o     (key_count),
      .full_o      (),
      .empty_o     (key_fifo_empty)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign key_id_valid_o = key_out.id_valid;
  assign key_id_o = key_out.id;
  assign key_data_o = key_out.data;
  assign key_last_o = key_out.last;
  assign key_status_o = key_out.status;

  // ASSERTIONS
  `SLX_ASSERT(KeyWordFits, !key_pend_q || key_fifo_ready, clk_i, rst_ni)
  `SLX_ASSERT(QueueFits, !packet_found || queue_ready, clk_i, rst_ni)
  `SLX_ASSERT(QueueHasNoData, !from_queue_q || !key_info_q.key_data, clk_i, rst_ni)
  `SLX_ASSERT_HANDSHAKE(KeyWordStable, key_valid_o, key_ready_i, key_out, clk_i, rst_ni)
  `SLX_ASSERT(DropTakes, key_valid_o && key_drop_i |-> key_ready_i, clk_i, rst_ni)
  `SLX_ASSERT(DropInPacket, key_valid_o && key_drop_i |-> key_active_q, clk_i, rst_ni)

endmodule
