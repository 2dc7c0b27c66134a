// Key port: request IDs, operand word routing, timeouts and result packets.
`include "slx_assert.svh"

module slx_key
  import slx_pkg::*;
#(
    parameter int unsigned NUM_CORES = 2,
    parameter int unsigned NUM_CTX = 8,
    localparam int unsigned NC = NUM_CORES
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic [NUM_CTX-1:0] abort_i,
    input  logic [       31:0] key_timeout_i,
    output logic               dropped_o,
    output logic               abandoned_o,

    // staging slots
    input  logic [       NC-1:0]                   stage_req_valid_i,
    input  logic [       NC-1:0]                   stage_req_slot_i,
    input  logic [       NC-1:0][     CtxBits-1:0] stage_req_ctx_i,
    input  logic [       NC-1:0][            31:0] stage_req_handle_i,
    input  logic [       NC-1:0][KeyWordsBits-1:0] stage_req_words_i,
    output logic [       NC-1:0]                   stage_grant_o,
    output logic [KeyIdBits-1:0]                   stage_grant_id_o,

    output logic [          NC-1:0]      word_valid_o,
    input  logic [          NC-1:0]      word_ready_i,
    output logic                         word_slot_o,
    output logic                         word_operand_o,
    output logic [KeyWordsBits-1:0]      word_index_o,
    output logic [    WordBits-1:0]      word_data_o,
    output logic                         word_last_o,
    output logic [          NC-1:0][1:0] fail_o,

    // result words from the result slots
    input  logic                        res_valid_i,
    output logic                        res_ready_o,
    input  logic                        res_key_valid_i,
    input  logic        [KeyIdBits-1:0] res_id_i,
    input  logic        [         63:0] res_data_i,
    input  logic                        res_last_i,
    input  slx_status_e                 res_status_i,
    output logic                        res_drop_o,       // word discarded after the deadline

    // key port
    output logic                    key_req_valid_o,
    input  logic                    key_req_ready_i,
    output logic [   KeyIdBits-1:0] key_req_id_o,
    output logic [            31:0] key_req_handle_o,
    output logic [KeyWordsBits-1:0] key_req_words_o,
    input  logic                    key_in_valid_i,
    output logic                    key_in_ready_o,
    input  logic [   KeyIdBits-1:0] key_in_id_i,
    input  logic [            63:0] key_in_data_i,
    input  logic                    key_in_last_i,
    input  logic                    key_in_error_i,
    output logic                    key_out_valid_o,
    input  logic                    key_out_ready_i,
    output logic [   KeyIdBits-1:0] key_out_id_o,
    output logic [            63:0] key_out_data_o,
    output logic                    key_out_last_o,
    output logic [             7:0] key_out_status_o
);

  localparam int unsigned Entries = 2 * NC;  // one per staging slot
  localparam int unsigned EntryBits = $clog2(Entries);
  localparam int unsigned CoreBits = (NC > 1) ? $clog2(NC) : 1;
  localparam int unsigned CountBits = KeyWordsBits + 1;

  if (NC < 1 || NC > CoresMax) begin : gen_core_check
    $fatal(1, "slx_key: NUM_CORES %0d out of range", NC);
  end
  if (2 * Entries > KeyIds) begin : gen_id_check
    $fatal(1, "slx_key: %0d staging slots need more IDs than the port has", Entries);
  end

  typedef struct packed {
    logic [KeyIdBits-1:0] id;
    logic [63:0] data;
    logic last;
    logic error;
    logic open;  // its request was open on arrival
    logic epoch;
  } key_word_t;

  // ENTRY AND ID TABLES
  logic [Entries-1:0] busy_q;  // request issued and not yet ended
  logic [KeyIdBits-1:0] entry_id_q[Entries];
  logic [CtxBits-1:0] entry_ctx_q[Entries];
  logic [KeyWordsBits-1:0] entry_words_q[Entries];
  logic [CountBits-1:0] entry_count_q[Entries];
  logic [31:0] entry_timer_q[Entries];

  logic [KeyIds-1:0] id_used_q;  // held until the result packet is sent
  logic [KeyIds-1:0] id_sent_q;  // accepted by the key manager
  logic [KeyIds-1:0] id_open_q;  // words expected
  logic [KeyIds-1:0] id_epoch_q;  // flips each time the ID is issued
  logic [EntryBits-1:0] id_entry_q[KeyIds];

  logic [Entries-1:0] entry_aborted;
  logic [Entries-1:0] entry_expired;
  logic [Entries-1:0] entry_cut;  // ended by abort or timeout this cycle

  logic [CtxMax-1:0] abort_all;

  assign abort_all = CtxMax'(abort_i);

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      entry_aborted[e] = abort_all[entry_ctx_q[e]];
      entry_expired[e] = (entry_timer_q[e] == '0);
      entry_cut[e] = busy_q[e] && (entry_aborted[e] || entry_expired[e]);
    end
  end

  // FREE ID
  // A word on key_in may belong to an ended request whose ID has just been freed.
  // Its ID is not issued while the word waits, so the word is dropped, never taken
  // as the first word of the next request with that ID.
  logic id_found;
  logic [KeyIdBits-1:0] id_free;
  logic [KeyIds-1:0] id_on_port;

  always_comb begin
    id_on_port = '0;
    id_on_port[key_in_id_i] = key_in_valid_i;
  end

  always_comb begin
    id_found = 1'b0;
    id_free  = '0;
    for (int i = KeyIds - 1; i >= 0; i--) begin
      if (!id_used_q[i] && !id_on_port[i]) begin
        id_found = 1'b1;
        id_free  = KeyIdBits'(i);
      end
    end
  end

  // REQUEST ISSUE
  // A request withdrawn by abort or timeout leaves its ID in use, so the
  // job's status-only result finds it and frees it without a packet.
  logic req_valid_q;
  logic [KeyIdBits-1:0] req_id_q;
  logic [31:0] req_handle_q;
  logic [KeyWordsBits-1:0] req_words_q;
  logic [EntryBits-1:0] req_entry_q;
  logic [CoreBits-1:0] pick_last_q;
  logic [CoreBits-1:0] pick_core;
  logic pick_found;
  logic [EntryBits-1:0] pick_entry;
  logic req_accept;
  logic req_withdraw;
  logic req_load;

  slx_rr_pick #(
      .N(NC)
  ) u_pick (
      .request_i(stage_req_valid_i),
      .last_i   (pick_last_q),
      .found_o  (pick_found),
      .index_o  (pick_core)
  );

  assign pick_entry = EntryBits'({pick_core, stage_req_slot_i[pick_core]});
  assign req_accept = req_valid_q && key_req_ready_i;
  assign req_withdraw = req_valid_q && !key_req_ready_i && entry_cut[req_entry_q];
  assign req_load = pick_found && id_found && (!req_valid_q || key_req_ready_i);

  always_comb begin
    stage_grant_o = '0;
    stage_grant_o[pick_core] = req_load;
  end

  assign stage_grant_id_o = id_free;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      pick_last_q <= CoreBits'(NC - 1);
    end else begin
      if (req_load) begin
        req_valid_q <= 1'b1;
        pick_last_q <= pick_core;
      end else if (req_accept || req_withdraw) begin
        req_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_load) begin
      req_id_q <= id_free;
      req_handle_q <= stage_req_handle_i[pick_core];
      req_words_q <= stage_req_words_i[pick_core];
      req_entry_q <= pick_entry;
    end
  end

  assign key_req_valid_o  = req_valid_q;
  assign key_req_id_o     = req_id_q;
  assign key_req_handle_o = req_handle_q;
  assign key_req_words_o  = req_words_q;

  // OPERAND INTAKE
  key_word_t in_word;
  key_word_t head;
  logic head_valid;
  logic head_pop;

  assign in_word = '{
          id: key_in_id_i,
          data: key_in_data_i,
          last: key_in_last_i,
          error: key_in_error_i,
          open: id_open_q[key_in_id_i],
          epoch: id_epoch_q[key_in_id_i]
      };

  /* verilator lint_off PINCONNECTEMPTY */
  slx_fifo #(
      .Depth    (2),
      .T        (key_word_t),
      .ZeroOnPop(1'b1)
  ) u_in (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(key_in_valid_i),
      .push_ready_o(key_in_ready_o),
      .push_data_i (in_word),
      .pop_valid_o (head_valid),
      .pop_ready_i (head_pop),
      .pop_data_o  (head),
      .count_o     (),
      .full_o      (),
      .empty_o     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // OPERAND ROUTING
  logic [EntryBits-1:0] head_entry;
  logic [CoreBits-1:0] head_core;
  logic head_open;
  logic [CountBits-1:0] head_count;
  logic [CountBits-1:0] head_words;
  logic head_final;
  logic head_bad;
  logic head_forward;
  logic head_drop;
  logic head_fail;
  logic head_done;

  assign head_entry = id_entry_q[head.id];
  if (NC > 1) begin : gen_head_core
    assign head_core = head_entry[EntryBits-1:1];
  end else begin : gen_head_core_single
    assign head_core = '0;
  end
  // A word waits in the FIFO while its ID may close and be issued again, so
  // it also has to have been open on arrival and in the same issue of the ID.
  assign head_open = head.open && (head.epoch == id_epoch_q[head.id]) && id_open_q[head.id] &&
                     !entry_cut[head_entry];
  assign head_count = entry_count_q[head_entry];
  assign head_words = CountBits'(entry_words_q[head_entry]);
  assign head_final = (head_count + 1'b1 == (head_words << 1));
  assign head_bad = head.error || (head.last != head_final);

  assign head_drop = head_valid && !head_open;
  assign head_fail = head_valid && head_open && head_bad;
  assign head_forward = head_valid && head_open && !head_bad;
  assign head_pop = head_drop || head_fail || (head_forward && word_ready_i[head_core]);
  assign head_done = head_forward && word_ready_i[head_core] && head_final;

  always_comb begin
    word_valid_o = '0;
    word_valid_o[head_core] = head_forward;
  end

  assign word_slot_o = head_entry[0];
  assign word_operand_o = (head_count >= head_words);
  assign word_index_o = KeyWordsBits'(word_operand_o ? head_count - head_words : head_count);
  assign word_data_o = head.data;
  assign word_last_o = (CountBits'(word_index_o) == head_words - 1'b1);

  always_comb begin
    fail_o = '0;
    for (int e = 0; e < Entries; e++) begin
      if (busy_q[e] && entry_expired[e] && !entry_aborted[e]) fail_o[e>>1][e&1] = 1'b1;
    end
    if (head_fail) fail_o[head_core][head_entry[0]] = 1'b1;
  end

  logic dropped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dropped_q <= 1'b0;
    end else begin
      dropped_q <= head_drop;
    end
  end

  assign dropped_o = dropped_q;

  // RESULT PACKETS
  // Packets of withdrawn requests and of jobs that never got an ID are read
  // and discarded. A packet whose final word has not been taken KEY_TIMEOUT
  // cycles after its first word was offered is abandoned: key_out_valid_o
  // falls and the rest of the packet is read and discarded, so the slot is
  // cleared and the ID freed as after a sent packet. The first word is always
  // offered for a cycle, because that offer tells the key manager to stop
  // sending words for the request before its ID can be issued again.
  logic res_keep;
  logic res_pop;
  logic out_open_q;  // first word of the packet offered
  logic [31:0] out_timer_q;
  logic out_expired;
  logic abandoned_q;

  assign res_keep = res_key_valid_i && id_sent_q[res_id_i];
  assign out_expired = out_open_q && (out_timer_q == '0);
  assign key_out_valid_o = res_valid_i && res_keep && !out_expired;
  assign res_ready_o = (res_keep && !out_expired) ? key_out_ready_i : 1'b1;
  assign res_pop = res_valid_i && res_ready_o;
  assign res_drop_o = res_valid_i && res_keep && out_expired;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_open_q  <= 1'b0;
      out_timer_q <= '0;
      abandoned_q <= 1'b0;
    end else begin
      abandoned_q <= res_pop && res_last_i && res_keep && out_expired;
      if (res_pop && res_last_i && res_keep) begin
        out_open_q <= 1'b0;
      end else if (res_valid_i && res_keep) begin
        out_open_q <= 1'b1;
      end
      if (!out_open_q) begin
        out_timer_q <= (key_timeout_i == '0) ? '0 : key_timeout_i - 32'd1;
      end else if (out_timer_q != '0) begin
        out_timer_q <= out_timer_q - 32'd1;
      end
    end
  end

  assign abandoned_o = abandoned_q;

  assign key_out_id_o = res_id_i;
  assign key_out_data_o = out_expired ? '0 : res_data_i;
  assign key_out_last_o = res_last_i;
  assign key_out_status_o = res_status_i;

  // TABLE UPDATE
  logic [Entries-1:0] entry_end;

  always_comb begin
    entry_end = entry_cut;
    if (head_fail || head_done) entry_end[head_entry] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      id_used_q <= '0;
      id_sent_q <= '0;
      id_open_q <= '0;
      id_epoch_q <= '0;
    end else begin
      for (int e = 0; e < Entries; e++) begin
        if (entry_end[e]) begin
          busy_q[e] <= 1'b0;
          id_open_q[entry_id_q[e]] <= 1'b0;
        end
      end
      if (req_accept && busy_q[req_entry_q] && !entry_end[req_entry_q]) begin
        id_sent_q[req_id_q] <= 1'b1;
        id_open_q[req_id_q] <= 1'b1;
      end else if (req_accept) begin
        id_sent_q[req_id_q] <= 1'b1;
      end
      if (res_pop && res_last_i && res_key_valid_i) begin
        id_used_q[res_id_i] <= 1'b0;
        id_sent_q[res_id_i] <= 1'b0;
      end
      if (req_load) begin
        busy_q[pick_entry]  <= 1'b1;
        id_used_q[id_free]  <= 1'b1;
        id_epoch_q[id_free] <= !id_epoch_q[id_free];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int e = 0; e < Entries; e++) begin
      if (req_load && pick_entry == EntryBits'(e)) begin
        entry_id_q[e] <= id_free;
        entry_ctx_q[e] <= stage_req_ctx_i[pick_core];
        entry_words_q[e] <= stage_req_words_i[pick_core];
        entry_count_q[e] <= '0;
        entry_timer_q[e] <= key_timeout_i;
      end else begin
        if (head_forward && word_ready_i[head_core] && head_entry == EntryBits'(e)) begin
          entry_count_q[e] <= entry_count_q[e] + 1'b1;
        end
        if (busy_q[e] && !entry_expired[e]) entry_timer_q[e] <= entry_timer_q[e] - 1'b1;
      end
    end
    if (req_load) id_entry_q[id_free] <= pick_entry;
  end

  // ASSERTIONS
  logic [31:0] ids_in_use;

  always_comb begin
    ids_in_use = '0;
    for (int i = 0; i < KeyIds; i++) ids_in_use += 32'(id_used_q[i]);
  end

  `SLX_ASSERT_KNOWN(ReqValidKnown, key_req_valid_o, clk_i, rst_ni)
  `SLX_ASSERT_KNOWN(InValidKnown, key_in_valid_i, clk_i, rst_ni)
  `SLX_ASSERT_KNOWN(OutValidKnown, key_out_valid_o, clk_i, rst_ni)
  `SLX_ASSERT_KNOWN(ResValidKnown, res_valid_i, clk_i, rst_ni)
  `SLX_ASSERT(ReqStable,
              key_req_valid_o && !key_req_ready_i && !req_withdraw |=> key_req_valid_o && $stable
              ({key_req_id_o, key_req_handle_o, key_req_words_o}), clk_i, rst_ni)
  // The result stream holds its word until it is taken or the packet's deadline.
  `SLX_ASSERT(OutStable,
              key_out_valid_o && !key_out_ready_i |=> out_expired || (key_out_valid_o && $stable
              ({key_out_id_o, key_out_data_o, key_out_last_o, key_out_status_o})), clk_i, rst_ni)
  `SLX_ASSERT(ExpiredStaysLow, out_open_q && out_expired |=> out_expired || !out_open_q, clk_i,
              rst_ni)
  `SLX_ASSERT(IssueNotOnPort, req_load |-> !(key_in_valid_i && key_in_id_i == id_free), clk_i,
              rst_ni)
  `SLX_ASSERT(PacketAfterClose, res_pop && res_last_i && res_key_valid_i |-> !id_open_q[res_id_i],
              clk_i, rst_ni)
  `SLX_ASSERT(GrantNotAborted, req_load |-> !abort_all[stage_req_ctx_i[pick_core]], clk_i, rst_ni)
  `SLX_ASSERT(GrantToFreeEntry, req_load |-> !busy_q[pick_entry], clk_i, rst_ni)
  `SLX_ASSERT(OpenIsUsed, (id_open_q & ~id_used_q) == '0, clk_i, rst_ni)
  `SLX_ASSERT(SentIsUsed, (id_sent_q & ~id_used_q) == '0, clk_i, rst_ni)
  `SLX_ASSERT(ResultForUsedId, res_valid_i && res_key_valid_i |-> id_used_q[res_id_i], clk_i,
              rst_ni)
  `SLX_COVER(Withdraw, req_withdraw, clk_i, rst_ni)
  `SLX_COVER(Dropped, head_drop, clk_i, rst_ni)
  `SLX_COVER(Framing, head_fail && !head.error, clk_i, rst_ni)
  `SLX_COVER(Expired, |(busy_q & entry_expired & ~entry_aborted), clk_i, rst_ni)
  `SLX_COVER(OutAbandoned, abandoned_q, clk_i, rst_ni)
  `SLX_COVER(OutCutMidPacket, res_drop_o && !res_last_i, clk_i, rst_ni)
  `SLX_COVER(TwoOpen, !$onehot0(busy_q), clk_i, rst_ni)
  // Status-only packets of aborted jobs hold IDs without a slot, so a stalled
  // result stream can leave a pick waiting for an ID.
  `SLX_COVER(IdsExhausted, pick_found && !id_found, clk_i, rst_ni)
  `SLX_COVER(IdsPastSlots, ids_in_use > 32'(2 * Entries), clk_i, rst_ni)

`ifndef SYNTHESIS
  // A word forwarded to a request was presented under the same issue of its ID.
  logic in_wait_q;  // word on key_in in the previous cycle and not taken
  logic in_epoch_q;
  logic in_epoch;

  assign in_epoch = in_wait_q ? in_epoch_q : id_epoch_q[key_in_id_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_wait_q  <= 1'b0;
      in_epoch_q <= 1'b0;
    end else begin
      in_wait_q  <= key_in_valid_i && !key_in_ready_o;
      in_epoch_q <= in_epoch;
    end
  end

  `SLX_ASSERT(
      NoStaleWordTaken,
      key_in_valid_i && key_in_ready_o && id_open_q[key_in_id_i] |-> in_epoch == id_epoch_q[key_in_id_i],
      clk_i, rst_ni)
  `SLX_COVER(StaleWordWaits, in_wait_q && !id_used_q[key_in_id_i], clk_i, rst_ni)
`endif

  for (genvar i = 0; i < KeyIds; i++) begin : gen_id_checks
    `SLX_ASSERT(
        OpenHasEntry,
        id_open_q[i] |-> busy_q[id_entry_q[i]] && entry_id_q[id_entry_q[i]] == KeyIdBits'(i), clk_i,
        rst_ni)
  end

  for (genvar e = 0; e < Entries; e++) begin : gen_entry_checks
    `SLX_ASSERT(
        BusyIdOwned,
        busy_q[e] |-> id_used_q[entry_id_q[e]] && id_entry_q[entry_id_q[e]] == EntryBits'(e), clk_i,
        rst_ni)
    `SLX_ASSERT(CountInRange, busy_q[e] |-> entry_count_q[e] < CountBits'(entry_words_q[e]) << 1,
                clk_i, rst_ni)
  end

endmodule
