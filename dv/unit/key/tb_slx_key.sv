// Unit testbench of slx_key with stand-in staging slots, result slots and key manager.
module tb_slx_key;

  import slx_pkg::*;

  localparam int unsigned NC = 2;
  localparam int unsigned NumCtx = 4;
  localparam int unsigned Slots = 2 * NC;
  localparam int unsigned Timeout = 3000;
  localparam int unsigned Jobs = 2000;

  typedef enum int {
    SLOT_IDLE,
    SLOT_WANT,    // asking for a request
    SLOT_OPEN,    // granted, words expected
    SLOT_CLOSED,  // complete, failed or aborted, result not yet sent
    SLOT_SENDING
  } slot_state_e;

  typedef enum int {
    MODE_NORMAL,
    MODE_ERROR,
    MODE_EARLY_LAST,
    MODE_NO_LAST,
    MODE_SILENT
  } mode_e;

  typedef struct {
    int slot;
    int words;  // per operand
    int sent;
    int bad_at;
    mode_e mode;
    bit done;
    bit late_sent;  // the word after a broken one
  } request_t;

  // CLOCK AND DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  logic [NumCtx-1:0] abort = '0;
  logic dropped;
  logic abandoned;
  logic res_drop;
  logic [NC-1:0] req_valid;
  logic [NC-1:0] req_want;
  logic [NC-1:0] req_slot;
  logic [NC-1:0][CtxBits-1:0] req_ctx;
  logic [NC-1:0][31:0] req_handle;
  logic [NC-1:0][KeyWordsBits-1:0] req_words;
  logic [NC-1:0] grant;
  logic [KeyIdBits-1:0] grant_id;
  logic [NC-1:0] word_valid;
  logic [NC-1:0] word_ready;
  logic word_slot;
  logic word_operand;
  logic [KeyWordsBits-1:0] word_index;
  logic [63:0] word_data;
  logic word_last;
  logic [NC-1:0][1:0] fail;
  logic res_valid = 1'b0;
  logic res_ready;
  logic res_key_valid;
  logic [KeyIdBits-1:0] res_id;
  logic [63:0] res_data;
  logic res_last;
  slx_status_e res_status;
  logic key_req_valid;
  logic key_req_ready = 1'b0;
  logic [KeyIdBits-1:0] key_req_id;
  logic [31:0] key_req_handle;
  logic [KeyWordsBits-1:0] key_req_words;
  logic key_in_valid = 1'b0;
  logic key_in_ready;
  logic [KeyIdBits-1:0] key_in_id;
  logic [63:0] key_in_data;
  logic key_in_last;
  logic key_in_error;
  logic key_out_valid;
  logic key_out_ready = 1'b0;
  logic [KeyIdBits-1:0] key_out_id;
  logic [63:0] key_out_data;
  logic key_out_last;
  logic [7:0] key_out_status;
  logic [31:0] key_timeout;

  slx_key #(
      .NUM_CORES(NC),
      .NUM_CTX  (NumCtx)
  ) dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .abort_i           (abort),
      .key_timeout_i     (key_timeout),
      .dropped_o         (dropped),
      .abandoned_o       (abandoned),
      .stage_req_valid_i (req_valid),
      .stage_req_slot_i  (req_slot),
      .stage_req_ctx_i   (req_ctx),
      .stage_req_handle_i(req_handle),
      .stage_req_words_i (req_words),
      .stage_grant_o     (grant),
      .stage_grant_id_o  (grant_id),
      .word_valid_o      (word_valid),
      .word_ready_i      (word_ready),
      .word_slot_o       (word_slot),
      .word_operand_o    (word_operand),
      .word_index_o      (word_index),
      .word_data_o       (word_data),
      .word_last_o       (word_last),
      .fail_o            (fail),
      .res_valid_i       (res_valid),
      .res_ready_o       (res_ready),
      .res_key_valid_i   (res_key_valid),
      .res_id_i          (res_id),
      .res_data_i        (res_data),
      .res_last_i        (res_last),
      .res_status_i      (res_status),
      .res_drop_o        (res_drop),
      .key_req_valid_o   (key_req_valid),
      .key_req_ready_i   (key_req_ready),
      .key_req_id_o      (key_req_id),
      .key_req_handle_o  (key_req_handle),
      .key_req_words_o   (key_req_words),
      .key_in_valid_i    (key_in_valid),
      .key_in_ready_o    (key_in_ready),
      .key_in_id_i       (key_in_id),
      .key_in_data_i     (key_in_data),
      .key_in_last_i     (key_in_last),
      .key_in_error_i    (key_in_error),
      .key_out_valid_o   (key_out_valid),
      .key_out_ready_i   (key_out_ready),
      .key_out_id_o      (key_out_id),
      .key_out_data_o    (key_out_data),
      .key_out_last_o    (key_out_last),
      .key_out_status_o  (key_out_status)
  );

  // RESULT COUNTS
  import tb_util_pkg::passed;
  import tb_util_pkg::failed;
  import tb_util_pkg::check;

  function automatic bit chance(input int percent);
    return $urandom_range(99) < percent;
  endfunction

  // The data of word k of a request is fixed by its handle.
  function automatic logic [63:0] word_value(input logic [31:0] handle, input int index);
    return {handle, 32'(index) ^ 32'h5A5A_0000};
  endfunction

  // SLOT MODEL
  slot_state_e state[Slots];
  int slot_ctx[Slots];
  int slot_words[Slots];
  logic [31:0] slot_handle[Slots];
  int slot_id[Slots];
  bit slot_granted[Slots];
  int slot_received[Slots];
  int slot_wait[Slots];
  bit slot_failed[Slots];
  bit slot_aborted[Slots];

  // KEY MANAGER MODEL
  request_t request[KeyIds];
  bit open_id[KeyIds];  // request accepted and words still to come
  bit sent_id[KeyIds];  // accepted, result packet owed
  bit used_id[KeyIds];  // held by a slot

  int jobs_started = 0;
  int jobs_complete = 0;
  int jobs_failed = 0;
  int jobs_aborted = 0;
  int words_sent = 0;
  int words_forwarded = 0;
  int word_fails = 0;
  int drops = 0;
  int stray_words = 0;
  int packets_out = 0;
  int packets_discarded = 0;
  int withdrawn = 0;
  bit silent_phase = 0;
  bit generating = 1;
  bit directed = 0;  // the random model stands still and the directed case drives

  // Inputs set by the directed case and applied by the clocked model block
  typedef struct {
    logic [NC-1:0] req_want;
    logic [NC-1:0] req_slot;
    logic [NC-1:0][CtxBits-1:0] req_ctx;
    logic [NC-1:0][31:0] req_handle;
    logic [NC-1:0][KeyWordsBits-1:0] req_words;
    logic [NC-1:0] word_ready;
    logic key_req_ready;
    logic key_out_ready;
    logic key_in_valid;
    logic [KeyIdBits-1:0] key_in_id;
    logic [63:0] key_in_data;
    logic key_in_last;
    logic res_valid;
    logic [KeyIdBits-1:0] res_id;
    logic [31:0] key_timeout;
  } drive_t;

  drive_t drive;

  function automatic void drive_idle(input logic [NC-1:0] word_ready, input logic key_req_ready,
                                     input logic key_out_ready);
    drive.req_want = '0;
    drive.req_slot = '0;
    drive.req_ctx = '0;
    drive.req_handle = '0;
    drive.req_words = '0;
    drive.word_ready = word_ready;
    drive.key_req_ready = key_req_ready;
    drive.key_out_ready = key_out_ready;
    drive.key_in_valid = 1'b0;
    drive.key_in_id = '0;
    drive.key_in_data = '0;
    drive.key_in_last = 1'b0;
    drive.res_valid = 1'b0;
    drive.res_id = '0;
  endfunction

  // Requests are driven through nonblocking assignments, like every other
  // input, so the DUT never sees the model change within a cycle.
  task automatic drive_requests();
    for (int c = 0; c < NC; c++) begin
      int pick;
      pick = (state[2*c] == SLOT_WANT) ? 0 : 1;
      req_want[c] <= (state[2*c] == SLOT_WANT) || (state[2*c+1] == SLOT_WANT);
      req_slot[c] <= 1'(pick);
      req_ctx[c] <= CtxBits'(slot_ctx[2*c+pick]);
      req_handle[c] <= slot_handle[2*c+pick];
      req_words[c] <= KeyWordsBits'(slot_words[2*c+pick]);
    end
  endtask

  // A staging slot withdraws its request in the cycle its context is aborted.
  for (genvar c = 0; c < NC; c++) begin : gen_request
    assign req_valid[c] = req_want[c] && !abort[req_ctx[c]];
  end

  // Result words queued by the directed cases, presented back to back
  typedef struct {
    logic key_valid;
    logic [KeyIdBits-1:0] id;
    logic [63:0] data;
    logic last;
    slx_status_e status;
  } feed_word_t;

  feed_word_t feed[$];
  bit feed_on = 0;

  // result stream, one packet at a time
  int res_slot = -1;
  int res_index;
  int res_length;
  logic [63:0] expect_out[$];
  int expect_out_id[$];
  bit expect_out_last[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < Slots; s++) state[s] = SLOT_IDLE;
      req_want <= '0;
      word_ready <= '0;
      key_req_ready <= 1'b0;
      key_in_valid <= 1'b0;
      key_out_ready <= 1'b0;
      key_timeout <= 32'(Timeout);
      res_valid <= 1'b0;
      res_slot = -1;
    end else if (!directed) begin
      // grants
      for (int c = 0; c < NC; c++) begin
        if (grant[c]) begin
          int s;
          s = 2 * c + int'(req_slot[c]);
          check(req_valid[c], "grant without a request");
          check(!used_id[grant_id], $sformatf("ID %0d granted while in use", grant_id));
          used_id[grant_id] = 1;
          slot_id[s] = grant_id;
          slot_granted[s] = 1;
          request[grant_id] = '{
              slot: s,
              words: slot_words[s],
              sent: 0,
              bad_at: -1,
              mode: MODE_NORMAL,
              done: 0,
              late_sent: 0
          };
          state[s] = SLOT_OPEN;
        end
      end

      // requests on the port
      if (key_req_valid && key_req_ready) begin
        int id;
        int s;
        id = key_req_id;
        s  = request[id].slot;
        check(used_id[id] && !sent_id[id], $sformatf("request with ID %0d not granted", id));
        check(key_req_handle == slot_handle[s] && 32'(key_req_words) == slot_words[s],
              "request fields");
        sent_id[id] = 1;
        if (state[s] == SLOT_OPEN && slot_id[s] == id) begin
          int pick;
          open_id[id] = 1;
          pick = $urandom_range(99);
          if (silent_phase || pick < 4) request[id].mode = MODE_SILENT;
          else if (pick < 10) request[id].mode = MODE_ERROR;
          else if (pick < 15) request[id].mode = MODE_EARLY_LAST;
          else if (pick < 20) request[id].mode = MODE_NO_LAST;
          if (request[id].mode != MODE_NORMAL && request[id].mode != MODE_SILENT) begin
            request[id].bad_at = $urandom_range(2 * request[id].words - 1);
            if (request[id].mode == MODE_EARLY_LAST && request[id].bad_at ==
                2 * request[id].words - 1) begin
              request[id].bad_at--;
            end
            if (request[id].mode == MODE_NO_LAST) request[id].bad_at = 2 * request[id].words - 1;
            if (request[id].bad_at < 0) request[id].mode = MODE_ERROR;
            if (request[id].bad_at < 0) request[id].bad_at = 0;
          end
        end
      end

      // operand words into slots
      for (int c = 0; c < NC; c++) begin
        if (word_valid[c] && word_ready[c]) begin
          int s;
          int index;
          s = 2 * c + int'(word_slot);
          index = int'(word_operand) * slot_words[s] + int'(word_index);
          words_forwarded++;
          check(state[s] == SLOT_OPEN, $sformatf("word for slot %0d in state %0d", s, state[s]));
          check(index == slot_received[s] && word_data == word_value(slot_handle[s], index
                ) && word_last == (int'(word_index) == slot_words[s] - 1), $sformatf(
                "slot %0d word %0d: index %0d data %h last %0d",
                s,
                slot_received[s],
                index,
                word_data,
                word_last
                ));
          slot_received[s]++;
          if (slot_received[s] == 2 * slot_words[s]) begin
            state[s] = SLOT_CLOSED;
            slot_wait[s] = $urandom_range(40);
            jobs_complete++;
          end
        end
      end

      // failures
      for (int s = 0; s < Slots; s++) begin
        if (fail[s/2][s%2]) begin
          check(state[s] == SLOT_OPEN, $sformatf("fail of slot %0d in state %0d", s, state[s]));
          if (state[s] == SLOT_OPEN && request[slot_id[s]].done &&
              request[slot_id[s]].mode != MODE_NORMAL) begin
            word_fails++;
          end
          if (state[s] == SLOT_OPEN) begin
            state[s] = SLOT_CLOSED;
            slot_failed[s] = 1;
            slot_wait[s] = $urandom_range(40);
            jobs_failed++;
          end
        end
      end

      // aborts end waiting and open slots of the context
      for (int s = 0; s < Slots; s++) begin
        if (abort[slot_ctx[s]] && (state[s] == SLOT_WANT || state[s] == SLOT_OPEN)) begin
          state[s] = SLOT_CLOSED;
          slot_aborted[s] = 1;
          slot_wait[s] = $urandom_range(40);
          jobs_aborted++;
        end
      end

      if (dropped) drops++;

      // key manager words
      if (key_in_valid && key_in_ready) begin
        words_sent++;
      end
      if (!key_in_valid || key_in_ready) begin
        int candidates[$];
        candidates.delete();
        key_in_valid <= 1'b0;
        for (int i = 0; i < KeyIds; i++) begin
          if (open_id[i] && request[i].mode != MODE_SILENT &&
              (!request[i].done || (request[i].mode != MODE_NORMAL && !request[i].late_sent))) begin
            candidates.push_back(i);
          end
        end
        if (generating && chance(2)) begin
          // Two cores never hold more than eight IDs, and the lowest free one is
          // issued, so IDs 8 to 15 stay unknown while a word waits.
          int id;
          id = $urandom_range(KeyIds / 2, KeyIds - 1);
          if (!used_id[id]) begin
            key_in_valid <= 1'b1;
            key_in_id <= KeyIdBits'(id);
            key_in_data <= 64'hDEAD_0000_0000_0000 | 64'(id);
            key_in_last <= chance(50);
            key_in_error <= chance(10);
            stray_words++;
          end
        end else if (candidates.size() > 0 && chance(80)) begin
          int id;
          int index;
          bit final_word;
          id = candidates[$urandom_range(candidates.size()-1)];
          if (request[id].done) request[id].late_sent = 1;
          index = request[id].sent;
          final_word = (index == 2 * request[id].words - 1);
          key_in_valid <= 1'b1;
          key_in_id <= KeyIdBits'(id);
          key_in_data <= word_value(slot_handle[request[id].slot], index);
          key_in_last <= final_word;
          key_in_error <= 1'b0;
          request[id].sent++;
          if (request[id].late_sent) begin
            stray_words++;
          end else if (index == request[id].bad_at) begin
            case (request[id].mode)
              MODE_ERROR: key_in_error <= 1'b1;
              MODE_EARLY_LAST: key_in_last <= 1'b1;
              MODE_NO_LAST: key_in_last <= 1'b0;
              default: ;
            endcase
            request[id].done = 1;
          end else if (final_word) begin
            request[id].done = 1;
          end
        end
      end

      // result packets, one slot at a time
      if (res_valid && res_ready) begin
        res_index++;
        if (res_index == res_length) begin
          res_valid <= 1'b0;
          if (slot_granted[res_slot]) used_id[slot_id[res_slot]] = 0;
          if (slot_granted[res_slot]) sent_id[slot_id[res_slot]] = 0;
          if (slot_granted[res_slot]) open_id[slot_id[res_slot]] = 0;
          state[res_slot] = SLOT_IDLE;
          res_slot = -1;
        end else begin
          res_data <= {32'hC0DE_0000, 32'(res_index)};
          res_last <= (res_index + 1 == res_length);
        end
      end
      if (res_slot < 0) begin
        for (int s = 0; s < Slots && res_slot < 0; s++) begin
          if (state[s] == SLOT_CLOSED && slot_wait[s] == 0) begin
            bit owed;
            res_slot   = s;
            res_index  = 0;
            res_length = $urandom_range(1, 6);
            state[s]   = SLOT_SENDING;
            if (slot_granted[s]) open_id[slot_id[s]] = 0;
            owed = slot_granted[s] && sent_id[slot_id[s]];
            if (slot_granted[s] && !sent_id[slot_id[s]]) withdrawn++;
            res_valid <= 1'b1;
            res_key_valid <= slot_granted[s];
            res_id <= KeyIdBits'(slot_granted[s] ? slot_id[s] : 0);
            res_data <= {32'hC0DE_0000, 32'd0};
            res_last <= (res_length == 1);
            res_status <= slot_failed[s] ? ST_KEY_ERROR : slot_aborted[s] ? ST_ABORTED : ST_DONE;
            for (int k = 0; k < res_length; k++) begin
              if (owed) begin
                expect_out.push_back({32'hC0DE_0000, 32'(k)});
                expect_out_id.push_back(slot_id[s]);
                expect_out_last.push_back(k + 1 == res_length);
              end
            end
            if (owed) packets_out++;
            else packets_discarded++;
          end
        end
      end
      for (int s = 0; s < Slots; s++) if (slot_wait[s] > 0) slot_wait[s]--;

      // result words on the port
      if (key_out_valid && key_out_ready) begin
        check(expect_out.size() > 0, "result word not expected");
        if (expect_out.size() > 0) begin
          check(
              key_out_data == expect_out[0] && 32'(key_out_id) == expect_out_id[0] &&
                key_out_last == expect_out_last[0],
              $sformatf(
              "result word %h id %0d, expected %h id %0d",
              key_out_data,
              key_out_id,
              expect_out[0],
              expect_out_id[0]
              ));
          void'(expect_out.pop_front());
          void'(expect_out_id.pop_front());
          void'(expect_out_last.pop_front());
        end
      end

      // new jobs
      for (int s = 0; s < Slots; s++) begin
        if (state[s] == SLOT_IDLE && generating && jobs_started < Jobs && chance(10)) begin
          state[s] = SLOT_WANT;
          slot_ctx[s] = $urandom_range(NumCtx - 1);
          slot_words[s] = $urandom_range(1, 32);
          slot_handle[s] = $urandom;
          slot_granted[s] = 0;
          slot_received[s] = 0;
          slot_failed[s] = 0;
          slot_aborted[s] = 0;
          jobs_started++;
        end
      end

      drive_requests();
      word_ready <= NC'($urandom);
      key_req_ready <= silent_phase ? chance(2) : chance(60);
      key_out_ready <= chance(70);
    end else begin
      req_want <= drive.req_want;
      req_slot <= drive.req_slot;
      req_ctx <= drive.req_ctx;
      req_handle <= drive.req_handle;
      req_words <= drive.req_words;
      word_ready <= drive.word_ready;
      key_req_ready <= drive.key_req_ready;
      key_out_ready <= drive.key_out_ready;
      key_in_valid <= drive.key_in_valid;
      key_in_id <= drive.key_in_id;
      key_in_data <= drive.key_in_data;
      key_in_last <= drive.key_in_last;
      key_in_error <= 1'b0;
      key_timeout <= drive.key_timeout;
      if (feed_on) begin
        if (res_valid && res_ready) void'(feed.pop_front());
        res_valid <= feed.size() > 0;
        if (feed.size() > 0) begin
          res_key_valid <= feed[0].key_valid;
          res_id <= feed[0].id;
          res_data <= feed[0].data;
          res_last <= feed[0].last;
          res_status <= feed[0].status;
        end
      end else begin
        res_valid <= drive.res_valid;
        res_key_valid <= 1'b1;
        res_id <= drive.res_id;
        res_data <= '0;
        res_last <= 1'b1;
        res_status <= ST_ABORTED;
      end
    end
  end

  // DIRECTED CASE: A STALE WORD MEETS A REISSUED ID
  // A word of an aborted request waits on key_in behind a full intake while the
  // request's result packet frees its ID. A new request must not take that ID until
  // the word has been taken and dropped.
  int directed_drops = 0;
  int seen_core[$];
  int seen_slot[$];
  int seen_index[$];
  logic [63:0] seen_data[$];

  int directed_requests[$];  // IDs taken on key_req
  int directed_out[$];  // IDs of result words sent
  int directed_fails[$];  // slots of fail_o pulses

  always @(posedge clk) begin
    if (rst_n && directed) begin
      if (dropped) directed_drops++;
      if (key_req_valid && key_req_ready) directed_requests.push_back(int'(key_req_id));
      if (key_out_valid && key_out_ready) directed_out.push_back(int'(key_out_id));
      for (int s = 0; s < Slots; s++) if (fail[s/2][s%2]) directed_fails.push_back(s);
      for (int c = 0; c < NC; c++) begin
        if (word_valid[c] && word_ready[c]) begin
          seen_core.push_back(c);
          seen_slot.push_back(int'(word_slot));
          seen_index.push_back(int'(word_operand) * 1000 + int'(word_index));
          seen_data.push_back(word_data);
        end
      end
    end
  end

  // The directed case sets its inputs at the falling edge, so they take effect at
  // the next rising edge, and it samples outputs there too.
  task automatic directed_request(input int core, input int slot, input int ctx,
                                  input logic [31:0] handle, input int words, output int id);
    drive.req_want[core] = 1'b1;
    drive.req_slot[core] = 1'(slot);
    drive.req_ctx[core] = CtxBits'(ctx);
    drive.req_handle[core] = handle;
    drive.req_words[core] = KeyWordsBits'(words);
    do @(negedge clk); while (!grant[core]);
    id = int'(grant_id);
    drive.req_want[core] = 1'b0;
    do @(negedge clk); while (!(key_req_valid && key_req_ready && int'(key_req_id) == id));
  endtask

  task automatic present_word(input int id, input logic [63:0] data, input bit last);
    drive.key_in_valid = 1'b1;
    drive.key_in_id = KeyIdBits'(id);
    drive.key_in_data = data;
    drive.key_in_last = last;
  endtask

  task automatic directed_word(input int id, input logic [63:0] data, input bit last);
    present_word(id, data, last);
    do @(negedge clk); while (!(key_in_valid && key_in_ready));
    drive.key_in_valid = 1'b0;
  endtask

  task automatic directed_stale_word();
    int id_a;
    int id_b;
    int id_c;
    int id_d;
    logic [31:0] handle_a;
    logic [31:0] handle_b;
    logic [31:0] handle_c;
    handle_a = 32'hA0A0_0001;
    handle_b = 32'hB0B0_0002;
    handle_c = 32'hC0C0_0003;
    directed_drops = 0;
    seen_core.delete();
    seen_slot.delete();
    seen_index.delete();
    seen_data.delete();
    drive_idle('0, 1'b1, 1'b1);
    @(negedge clk);
    directed = 1;
    abort <= '0;
    repeat (5) @(negedge clk);

    // request A on core 0, request B on core 1 with its words stuck in the intake
    directed_request(0, 0, 0, handle_a, 2, id_a);
    directed_request(1, 0, 1, handle_b, 2, id_b);
    directed_word(id_b, word_value(handle_b, 0), 1'b0);
    directed_word(id_b, word_value(handle_b, 1), 1'b0);

    // the first word of A waits on the port while A is aborted and its packet sent
    present_word(id_a, word_value(handle_a, 0), 1'b0);
    repeat (3) @(negedge clk);
    check(key_in_valid && !key_in_ready, "intake full while the stale word waits");
    abort[0] <= 1'b1;
    @(negedge clk);
    abort[0] <= 1'b0;
    drive.res_valid = 1'b1;
    drive.res_id = KeyIdBits'(id_a);
    do @(negedge clk); while (!(res_valid && res_ready));
    drive.res_valid = 1'b0;
    repeat (3) @(negedge clk);

    // a new request must not get the ID of the waiting word
    check(key_in_valid && !key_in_ready, "stale word still waiting");
    directed_request(0, 1, 2, handle_c, 1, id_c);
    check(id_c != id_a, $sformatf("ID %0d issued while a word with it waits", id_c));

    // release the intake, then the key manager answers C
    drive.word_ready = '1;
    do @(negedge clk); while (!(key_in_valid && key_in_ready));
    drive.key_in_valid = 1'b0;
    directed_word(id_c, word_value(handle_c, 0), 1'b0);
    directed_word(id_c, word_value(handle_c, 1), 1'b1);
    repeat (10) @(negedge clk);

    check(directed_drops == 1, $sformatf("%0d words dropped, expected 1", directed_drops));
    check(seen_core.size() == 4, $sformatf("%0d words forwarded, expected 4", seen_core.size()));
    if (seen_core.size() == 4) begin
      bit b_correct;
      bit c_correct;
      b_correct = seen_core[0] == 1 && seen_slot[0] == 0 && seen_index[0] == 0;
      b_correct &= seen_data[0] == word_value(handle_b, 0);
      b_correct &= seen_core[1] == 1 && seen_index[1] == 1;
      b_correct &= seen_data[1] == word_value(handle_b, 1);
      c_correct = seen_core[2] == 0 && seen_slot[2] == 1 && seen_index[2] == 0;
      c_correct &= seen_data[2] == word_value(handle_c, 0);
      c_correct &= seen_core[3] == 0 && seen_slot[3] == 1 && seen_index[3] == 1000;
      c_correct &= seen_data[3] == word_value(handle_c, 1);
      check(b_correct, "words of B");
      check(c_correct, "words of C, with nothing of A");
    end

    // once the stale word is gone its ID is issued again
    directed_request(1, 1, 3, 32'hD0D0_0004, 1, id_d);
    check(id_d == id_a, $sformatf("ID %0d issued, expected the freed ID %0d", id_d, id_a));
    $display("stale word case: IDs A %0d, B %0d, C %0d, D %0d", id_a, id_b, id_c, id_d);
  endtask

  // DIRECTED CASE: WITHDRAWN REQUESTS
  // A granted request waits on key_req with ready low until an abort or the
  // timeout ends it. It must fall without a handshake, keep its ID until its
  // status-only result has passed, and send nothing to the key manager.
  task automatic directed_grant(input int core, input int slot, input int ctx,
                                input logic [31:0] handle, input int words, output int id);
    drive.req_want[core] = 1'b1;
    drive.req_slot[core] = 1'(slot);
    drive.req_ctx[core] = CtxBits'(ctx);
    drive.req_handle[core] = handle;
    drive.req_words[core] = KeyWordsBits'(words);
    do @(negedge clk); while (!grant[core]);
    id = int'(grant_id);
    drive.req_want[core] = 1'b0;
  endtask

  // Waits for key_req to show the request, and returns the edge count until then.
  task automatic await_request(input int id, input logic [31:0] handle, output int waited);
    waited = 0;
    while (!(key_req_valid && int'(key_req_id) == id) && waited < 20) begin
      @(negedge clk);
      waited++;
    end
    check(key_req_valid && int'(key_req_id) == id && key_req_handle == handle, $sformatf(
          "request with ID %0d not on key_req", id));
  endtask

  task automatic pass_result(input int id);
    drive.res_valid = 1'b1;
    drive.res_id = KeyIdBits'(id);
    do @(negedge clk); while (!(res_valid && res_ready));
    drive.res_valid = 1'b0;
    repeat (5) @(negedge clk);
  endtask

  task automatic directed_withdrawn();
    int id_w;
    int id_x;
    int id_y;
    int id_z;
    int waited;
    int held;
    logic [31:0] handle_w;
    logic [31:0] handle_x;
    logic [31:0] handle_y;
    logic [31:0] handle_z;
    handle_w = 32'hE0E0_0001;
    handle_x = 32'hE1E1_0002;
    handle_y = 32'hE2E2_0003;
    handle_z = 32'hE3E3_0004;
    drive_idle('1, 1'b0, 1'b1);
    @(negedge clk);
    directed = 1;
    abort <= '0;
    repeat (5) @(negedge clk);

    // W waits unaccepted, then its context is aborted
    directed_grant(0, 0, 0, handle_w, 2, id_w);
    await_request(id_w, handle_w, waited);
    repeat (20) @(negedge clk);
    check(key_req_valid && int'(key_req_id) == id_w, "W still waiting on key_req");
    abort[0] <= 1'b1;
    @(negedge clk);
    abort[0] <= 1'b0;
    held = 0;
    while (key_req_valid && held < 8) begin
      @(negedge clk);
      held++;
    end
    check(!key_req_valid, $sformatf("W still on key_req %0d cycles after the abort", held));
    repeat (5) @(negedge clk);

    // X may not take the ID of W while W's result is owed
    drive.key_req_ready = 1'b1;
    directed_grant(1, 0, 1, handle_x, 1, id_x);
    check(id_x != id_w, $sformatf(
          "ID %0d of the withdrawn request issued again before its result", id_w));
    do @(negedge clk); while (!(key_req_valid && key_req_ready && int'(key_req_id) == id_x));
    directed_word(id_x, word_value(handle_x, 0), 1'b0);
    directed_word(id_x, word_value(handle_x, 1), 1'b1);
    repeat (5) @(negedge clk);

    // the status-only result of W is discarded, X's result is sent
    pass_result(id_w);
    check(directed_out.size() == 0, $sformatf(
          "%0d result words sent for the withdrawn request", directed_out.size()));
    pass_result(id_x);
    check(directed_out.size() == 1 && directed_out[0] == id_x, "one result word for X");

    // Y times out before it is taken, and its ID is free again after its result
    drive.key_req_ready = 1'b0;
    directed_grant(0, 1, 2, handle_y, 3, id_y);
    check(id_y == id_w, $sformatf("ID %0d issued, expected the freed ID %0d", id_y, id_w));
    await_request(id_y, handle_y, waited);
    held = 0;
    while (key_req_valid && held < Timeout + 20) begin
      @(negedge clk);
      held++;
    end
    check(!key_req_valid && held >= Timeout && held <= Timeout + 4, $sformatf(
          "Y left key_req after %0d cycles, timeout %0d", held, Timeout));
    repeat (5) @(negedge clk);
    check(directed_fails.size() == 1 && directed_fails[0] == 1, $sformatf(
          "%0d fail pulses, expected one for slot 1 only", directed_fails.size()));
    pass_result(id_y);
    check(directed_out.size() == 1, "no result word for the request that timed out");

    // Z gets the ID and is served as usual
    drive.key_req_ready = 1'b1;
    directed_grant(1, 1, 3, handle_z, 1, id_z);
    check(id_z == id_y, $sformatf("ID %0d issued, expected the freed ID %0d", id_z, id_y));
    do @(negedge clk); while (!(key_req_valid && key_req_ready && int'(key_req_id) == id_z));
    directed_word(id_z, word_value(handle_z, 0), 1'b0);
    directed_word(id_z, word_value(handle_z, 1), 1'b1);
    repeat (5) @(negedge clk);
    pass_result(id_z);

    check(
        directed_requests.size() == 2 && directed_requests[0] == id_x && directed_requests[1] == id_z,
        $sformatf("%0d requests taken, expected X and Z only", directed_requests.size()));
    check(directed_out.size() == 2 && directed_out[1] == id_z, "one result word for Z");
    check(directed_fails.size() == 1, "no fail pulse after Y");
    check(
        seen_core.size() == 4 && seen_core[0] == 1 && seen_slot[0] == 0 && seen_core[2] == 1 &&
            seen_slot[2] == 1,
        $sformatf("%0d words forwarded, expected two for X and two for Z", seen_core.size()));
    check(directed_drops == 0, $sformatf("%0d words dropped", directed_drops));
    $display("withdrawn case: IDs W %0d, X %0d, Y %0d (timeout after %0d cycles), Z %0d", id_w,
             id_x, id_y, held, id_z);
  endtask

  // RESULT TIMEOUT MONITOR
  // Every cycle of the port is kept by cycle number while a directed case runs.
  // The checks that hold at all times run from reset on.
  int cycle = 0;
  int drops_total = 0;
  int abandons_total = 0;
  int drops_expected = 0;
  int abandons_expected = 0;
  bit out_valid_at[int];
  bit out_ready_at[int];
  int out_id_at[int];
  logic [63:0] out_data_at[int];
  bit out_last_at[int];
  bit drop_at[int];
  bit drop_ready_at[int];
  int drop_id_at[int];
  bit drop_last_at[int];
  bit abandon_at[int];
  int grant_id_at[int];
  int request_id_at[int];  // key_req_valid high
  bit fail_at[int];
  logic out_valid_q = 1'b0;
  logic out_ready_q = 1'b0;
  logic [KeyIdBits-1:0] out_id_q;
  logic [63:0] out_data_q;
  logic out_last_q;
  logic [7:0] out_status_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else begin
      if (res_drop) begin
        drops_total++;
        check(res_valid && res_ready && !key_out_valid && key_out_data == '0, $sformatf(
              "res_drop_o with res_valid %0b res_ready_o %0b key_out_valid_o %0b data %h",
              res_valid,
              res_ready,
              key_out_valid,
              key_out_data
              ));
      end
      if (abandoned) abandons_total++;

      // a held word stays unchanged unless the packet is cut in this cycle
      if (out_valid_q && !out_ready_q) begin
        if (key_out_valid) begin
          check(
              key_out_id == out_id_q && key_out_data == out_data_q &&
                key_out_last == out_last_q && key_out_status == out_status_q,
              "result word changed while held");
        end else begin
          check(res_drop, "key_out_valid_o fell without ready and without a cut");
        end
      end
      // Words of a packet follow at one per cycle while the feed has them.
      if (feed_on && out_valid_q && out_ready_q && !out_last_q) begin
        check(key_out_valid || res_drop, "packet short of a word before its deadline");
      end
      out_valid_q <= key_out_valid;
      out_ready_q <= key_out_ready;
      out_id_q <= key_out_id;
      out_data_q <= key_out_data;
      out_last_q <= key_out_last;
      out_status_q <= key_out_status;

      if (directed) begin
        out_valid_at[cycle] = key_out_valid;
        out_ready_at[cycle] = key_out_ready;
        out_id_at[cycle] = int'(key_out_id);
        out_data_at[cycle] = key_out_data;
        out_last_at[cycle] = key_out_last;
        drop_at[cycle] = res_drop;
        drop_ready_at[cycle] = res_valid && res_ready;
        drop_id_at[cycle] = int'(res_id);
        drop_last_at[cycle] = res_last;
        abandon_at[cycle] = abandoned;
        fail_at[cycle] = |fail;
        if (|grant) grant_id_at[cycle] = int'(grant_id);
        if (key_req_valid) request_id_at[cycle] = int'(key_req_id);
      end
    end
    cycle <= cycle + 1;
  end

  // DIRECTED CASES: RESULT TIMEOUT
  function automatic logic [63:0] packet_word(input int id, input int tag, input int index);
    return {8'hA5, 4'(id), 20'(tag), 32'(index)};
  endfunction

  function automatic void queue_packet(input int id, input int tag, input int words,
                                       input slx_status_e status, input bit key_valid = 1'b1);
    for (int k = 0; k < words; k++) begin
      feed.push_back('{key_valid: key_valid, id: KeyIdBits'(id), data: packet_word(id, tag, k),
                     last: k == words - 1, status: status});
    end
  endfunction

  task automatic wait_cycle(input int stop);
    while (cycle < stop) @(negedge clk);
  endtask

  // Sets key_out_ready_i for cycles from the given one on.
  task automatic ready_from(input int from, input bit value);
    wait_cycle(from - 1);
    drive.key_out_ready = value;
  endtask

  // A served request on one of the four staging slots. Its ID stays in use
  // stop its result packet has passed.
  task automatic open_request(input int slot, input logic [31:0] handle, output int id);
    directed_request(slot / 2, slot % 2, slot, handle, 1, id);
    directed_word(id, word_value(handle, 0), 1'b0);
    directed_word(id, word_value(handle, 1), 1'b1);
    repeat (3) @(negedge clk);
  endtask

  // First cycle with key_out_valid_o high for the ID, seen live at the falling edge
  task automatic await_first(input int id, output int first);
    first = -1;
    for (int t = 0; t < 200 && first < 0; t++) begin
      if (key_out_valid && int'(key_out_id) == id) first = cycle;
      else @(negedge clk);
    end
    check(first >= 0, $sformatf("no result word offered for ID %0d", id));
  endtask

  // Words of the packet taken on key_out in [from, stop), checked in order.
  function automatic int taken_words(input int id, input int tag, input int from, input int stop,
                                     output int last_cycle);
    int count;
    count = 0;
    last_cycle = -1;
    for (int c = from; c < stop; c++) begin
      if (out_valid_at.exists(c) && out_valid_at[c] && out_ready_at[c] && out_id_at[c] == id) begin
        check(out_data_at[c] == packet_word(id, tag, count), $sformatf(
              "ID %0d word %0d in cycle %0d: data %h", id, count, c, out_data_at[c]));
        count++;
        last_cycle = c;
      end
    end
    return count;
  endfunction

  function automatic int count_in(ref bit log[int], input int from, input int stop);
    int count;
    count = 0;
    for (int c = from; c < stop; c++) if (log.exists(c) && log[c]) count++;
    return count;
  endfunction

  // A packet sent whole, its final word taken in cycle final_cycle.
  function automatic void expect_sent(input string name, input int id, input int tag,
                                      input int words, input int first, input int final_cycle);
    int last_cycle;
    int count;
    count = taken_words(id, tag, first, final_cycle + 20, last_cycle);
    check(count == words && last_cycle == final_cycle && out_last_at[last_cycle], $sformatf(
          "%s: %0d of %0d words sent, final in cycle %0d, expected %0d",
          name,
          count,
          words,
          last_cycle,
          final_cycle
          ));
    for (int c = first; c < final_cycle + 20; c++) begin
      check(!(drop_at[c] && drop_id_at[c] == id), $sformatf(
            "%s: word discarded in cycle %0d of a packet sent in time", name, c));
    end
    check(count_in(abandon_at, first + 1, final_cycle + 3) == 0, $sformatf(
          "%s: abandoned_o after a packet sent in time", name));
  endfunction

  // A packet cut at the deadline after sent words, with the rest discarded
  // one per cycle from the deadline on and one abandon pulse after the final.
  function automatic void expect_cut(input string name, input int id, input int tag,
                                     input int words, input int sent, input int first,
                                     input int deadline);
    int last_cycle;
    int count;
    int left;
    int drain_end;
    left = words - sent;
    drain_end = deadline + left - 1;
    count = taken_words(id, tag, first, drain_end + 10, last_cycle);
    check(count == sent && (sent == 0 || last_cycle < deadline), $sformatf(
          "%s: %0d words sent, expected %0d before cycle %0d", name, count, sent, deadline));
    for (int c = first; c < deadline; c++) begin
      check(out_valid_at[c] && out_id_at[c] == id, $sformatf(
            "%s: key_out_valid_o low in cycle %0d before the deadline %0d", name, c, deadline));
    end
    for (int c = deadline; c <= drain_end; c++) begin
      check(
          !out_valid_at[c] && drop_at[c] && drop_ready_at[c] && drop_id_at[c] == id &&
            drop_last_at[c] == (c == drain_end),
          $sformatf(
          "%s: cycle %0d of the drain: valid %0b drop %0b ready %0b id %0d last %0b",
          name,
          c,
          out_valid_at[c],
          drop_at[c],
          drop_ready_at[c],
          drop_id_at[c],
          drop_last_at[c]
          ));
    end
    check(count_in(drop_at, first, deadline) == 0 && !drop_at[drain_end+1], $sformatf(
          "%s: drop outside cycles %0d to %0d", name, deadline, drain_end));
    check(count_in(abandon_at, first, drain_end + 10) == 1 && abandon_at[drain_end+1], $sformatf(
          "%s: abandoned_o not a single pulse in cycle %0d", name, drain_end + 1));
    drops_expected += left;
    abandons_expected++;
  endfunction

  // first grant and first request cycle of an ID in a window
  function automatic int first_grant(input int id, input int from, input int stop);
    for (int c = from; c < stop; c++) if (grant_id_at.exists(c) && grant_id_at[c] == id) return c;
    return -1;
  endfunction

  function automatic int first_request(input int id, input int from, input int stop);
    for (int c = from; c < stop; c++) begin
      if (request_id_at.exists(c) && request_id_at[c] == id) return c;
    end
    return -1;
  endfunction

  task automatic directed_result_timeout();
    int id;
    int id_next;
    int id_third;
    int held[$];
    int first;
    int first_next;
    int deadline;
    int drain_end;
    int request_cycle;
    int grant_cycle;
    int last_cycle;
    bit on_port;
    drive_idle('1, 1'b1, 1'b0);
    drive.key_timeout = 32'(Timeout);
    feed.delete();
    @(negedge clk);
    directed = 1;
    feed_on  = 1;
    abort <= '0;
    repeat (5) @(negedge clk);

    // The stale word case leaves B and D open and the packets of B, C and D
    // owed, so their contexts are aborted and the packets sent.
    abort[1] <= 1'b1;
    abort[3] <= 1'b1;
    @(negedge clk);
    abort <= '0;
    drive.key_out_ready = 1'b1;
    for (int i = 0; i < 3; i++) queue_packet(i, 90 + i, 1, ST_ABORTED);
    repeat (20) @(negedge clk);
    check(feed.size() == 0, "packets left from the stale word case not taken");
    drive.key_out_ready = 1'b0;

    // Requests are served with the long timeout, and the short one is set
    // just before the packet, so that only the packet can time out.

    // final word taken in cycle d - 1
    open_request(0, 32'hF000_0001, id);
    drive.key_timeout = 32'd6;
    queue_packet(id, 1, 3, ST_DONE);
    await_first(id, first);
    ready_from(first + 3, 1'b1);
    wait_cycle(first + 12);
    expect_sent("final word at d - 1", id, 1, 3, first, first + 5);
    drive.key_out_ready = 1'b0;
    drive.key_timeout   = 32'(Timeout);
    repeat (3) @(negedge clk);

    // final word due in cycle d
    open_request(1, 32'hF000_0002, id);
    drive.key_timeout = 32'd6;
    queue_packet(id, 2, 3, ST_DONE);
    await_first(id, first);
    ready_from(first + 4, 1'b1);
    wait_cycle(first + 14);
    expect_cut("final word at d", id, 2, 3, 2, first, first + 6);
    drive.key_out_ready = 1'b0;
    drive.key_timeout   = 32'(Timeout);
    repeat (3) @(negedge clk);

    // the key manager stops in mid-packet
    open_request(2, 32'hF000_0003, id);
    drive.key_timeout   = 32'd8;
    drive.key_out_ready = 1'b1;
    queue_packet(id, 3, 5, ST_DONE);
    await_first(id, first);
    ready_from(first + 2, 1'b0);
    wait_cycle(first + 18);
    expect_cut("stop in mid-packet", id, 3, 5, 2, first, first + 8);
    drive.key_timeout = 32'(Timeout);
    repeat (3) @(negedge clk);

    // one-word status packet
    open_request(3, 32'hF000_0004, id);
    drive.key_timeout = 32'd4;
    queue_packet(id, 4, 1, ST_KEY_ERROR);
    await_first(id, first);
    check(key_out_status == 8'(ST_KEY_ERROR) && key_out_last, "status word on key_out");
    wait_cycle(first + 10);
    expect_cut("one-word status packet", id, 4, 1, 0, first, first + 4);
    drive.key_timeout = 32'(Timeout);

    // KEY_TIMEOUT = 0 counts as 1, so the first word is offered in cycle f only
    open_request(0, 32'hF000_0005, id);
    drive.key_timeout = 32'd0;
    queue_packet(id, 5, 3, ST_DONE);
    await_first(id, first);
    wait_cycle(first + 10);
    expect_cut("KEY_TIMEOUT = 0, ready low", id, 5, 3, 0, first, first + 1);
    drive.key_timeout = 32'(Timeout);
    open_request(1, 32'hF000_0015, id);
    drive.key_timeout   = 32'd0;
    drive.key_out_ready = 1'b1;
    queue_packet(id, 15, 3, ST_DONE);
    await_first(id, first);
    wait_cycle(first + 10);
    expect_cut("KEY_TIMEOUT = 0, ready high", id, 15, 3, 1, first, first + 1);
    drive.key_timeout = 32'(Timeout);
    open_request(2, 32'hF000_0025, id);
    drive.key_timeout = 32'd0;
    queue_packet(id, 25, 1, ST_DONE);
    await_first(id, first);
    wait_cycle(first + 10);
    expect_sent("KEY_TIMEOUT = 0, one word", id, 25, 1, first, first);
    drive.key_out_ready = 1'b0;
    drive.key_timeout   = 32'(Timeout);
    repeat (3) @(negedge clk);

    // KEY_TIMEOUT changes from cycle f + 1 on, which must not move the deadline
    open_request(1, 32'hF000_0006, id);
    drive.key_timeout = 32'd5;
    queue_packet(id, 6, 2, ST_DONE);
    await_first(id, first);
    drive.key_timeout = 32'd100;
    wait_cycle(first + 12);
    expect_cut("KEY_TIMEOUT raised after f", id, 6, 2, 0, first, first + 5);
    drive.key_timeout = 32'(Timeout);
    open_request(2, 32'hF000_0007, id);
    drive.key_timeout = 32'd20;
    queue_packet(id, 7, 2, ST_DONE);
    await_first(id, first);
    drive.key_timeout = 32'd3;
    ready_from(first + 10, 1'b1);
    wait_cycle(first + 30);
    expect_sent("KEY_TIMEOUT lowered after f", id, 7, 2, first, first + 11);
    drive.key_out_ready = 1'b0;
    drive.key_timeout   = 32'(Timeout);
    repeat (3) @(negedge clk);

    // back to back: a cut packet, one sent in time, then one cut again
    open_request(0, 32'hF000_0008, id);
    open_request(1, 32'hF000_0009, id_next);
    open_request(2, 32'hF000_000A, id_third);
    drive.key_timeout = 32'd4;
    queue_packet(id, 8, 3, ST_DONE);
    queue_packet(id_next, 9, 2, ST_DONE);
    queue_packet(id_third, 10, 2, ST_NOT_INVERTIBLE);
    await_first(id, first);
    deadline  = first + 4;
    drain_end = deadline + 2;
    await_first(id_next, first_next);
    check(first_next > drain_end, $sformatf(
          "next packet offered in cycle %0d, the drain ends in cycle %0d", first_next, drain_end));
    ready_from(first_next + 1, 1'b1);
    ready_from(first_next + 3, 1'b0);
    await_first(id_third, first);
    wait_cycle(first + 12);
    expect_cut("back to back, first", id, 8, 3, 0, deadline - 4, deadline);
    expect_sent("back to back, second", id_next, 9, 2, first_next, first_next + 2);
    expect_cut("back to back, third", id_third, 10, 2, 0, first, first + 4);
    drive.key_timeout = 32'(Timeout);
    repeat (3) @(negedge clk);

    // ID reuse. With every other ID held, a waiting request can only take the
    // ID of the cut packet, and key_req may carry it from cycle d + n + 1.
    held.delete();
    for (int i = 0; i < KeyIds - 1; i++) begin
      open_request(i % Slots, 32'hF100_0000 + 32'(i), id);
      held.push_back(id);
    end
    open_request(0, 32'hF000_000B, id);
    drive.req_want[1] = 1'b1;
    drive.req_slot[1] = 1'b1;
    drive.req_ctx[1] = CtxBits'(3);
    drive.req_handle[1] = 32'hF000_000C;
    drive.req_words[1] = KeyWordsBits'(1);
    repeat (5) @(negedge clk);
    check(!grant[1] && !key_req_valid, "a request was granted with every ID in use");
    drive.key_timeout = 32'd5;
    queue_packet(id, 11, 2, ST_DONE);
    await_first(id, first);
    drive.key_timeout = 32'(Timeout);
    deadline = first + 5;
    drain_end = deadline + 1;
    while (!grant[1] && cycle < drain_end + 20) @(negedge clk);
    drive.req_want[1] = 1'b0;
    wait_cycle(drain_end + 20);
    expect_cut("ID reuse", id, 11, 2, 0, first, deadline);
    grant_cycle   = first_grant(id, first, drain_end + 20);
    request_cycle = first_request(id, first + 1, drain_end + 20);
    check(
        grant_cycle >= drain_end && request_cycle >= drain_end + 2 &&
          request_cycle <= drain_end + 5,
        $sformatf(
        "ID %0d freed in cycle %0d, granted in %0d, on key_req in %0d, allowed from %0d",
        id,
        drain_end,
        grant_cycle,
        request_cycle,
        drain_end + 2
        ));
    $display(
        "ID reuse: ID %0d freed in cycle d + n - 1, granted %0d and on key_req %0d cycles later",
        id, grant_cycle - drain_end, request_cycle - drain_end);

    // the request that took the freed ID is served and sends its packet
    seen_core.delete();
    seen_slot.delete();
    seen_index.delete();
    seen_data.delete();
    directed_word(id, word_value(32'hF000_000C, 0), 1'b0);
    directed_word(id, word_value(32'hF000_000C, 1), 1'b1);
    repeat (5) @(negedge clk);
    check(
        seen_core.size() == 2 && seen_core[0] == 1 && seen_slot[0] == 1 &&
          seen_data[0] == word_value(
        32'hF000_000C, 0) && seen_core[1] == 1 && seen_data[1] == word_value(32'hF000_000C, 1),
        "words of the request with the reused ID not routed to its slot");
    drive.key_out_ready = 1'b1;
    queue_packet(id, 12, 2, ST_DONE);
    await_first(id, first);
    wait_cycle(first + 10);
    expect_sent("reused ID", id, 12, 2, first, first + 1);

    // release the held IDs
    foreach (held[i]) queue_packet(held[i], 100 + i, 1, ST_DONE);
    first = cycle;
    wait_cycle(first + 200);
    foreach (held[i]) begin
      check(taken_words(held[i], 100 + i, first, cycle, last_cycle) == 1, $sformatf(
            "packet of held ID %0d", held[i]));
    end
    check(feed.size() == 0, "result words left in the feed");

    // Request timeout before the handshake. The request is withdrawn in cycle
    // r + KEY_TIMEOUT + 1 and its packet passes without a word on the port.
    drive.key_timeout   = 32'd10;
    drive.key_req_ready = 1'b0;
    directed_grant(0, 0, 0, 32'hF000_000D, 2, id);
    await_request(id, 32'hF000_000D, first);
    @(negedge clk);
    first = first_request(id, cycle - 40, cycle);
    wait_cycle(first + 20);
    on_port = 1;
    for (int c = first; c <= first + 10; c++) on_port &= request_id_at.exists(c);
    check(on_port && !request_id_at.exists(first + 11), $sformatf(
          "request with ID %0d on key_req from cycle %0d, expected stop cycle %0d only",
          id,
          first,
          first + 10
          ));
    check(count_in(fail_at, first, first + 20) == 1, "no fail pulse for the request timeout");
    queue_packet(id, 13, 1, ST_KEY_ERROR);
    wait_cycle(first + 40);
    check(count_in(out_valid_at, first, first + 40) == 0 && count_in(drop_at, first, first + 40
          ) == 0 && count_in(abandon_at, first, first + 40) == 0,
          "packet of a withdrawn request offered, dropped or abandoned");

    // request timeout after the handshake, with its packet still owed
    drive.key_req_ready = 1'b1;
    directed_request(1, 0, 1, 32'hF000_000E, 2, id);
    directed_word(id, word_value(32'hF000_000E, 0), 1'b0);
    first = cycle;
    wait_cycle(first + 20);
    check(count_in(fail_at, first, first + 20) == 1, "no fail pulse for an accepted request");
    drive.key_out_ready = 1'b1;
    queue_packet(id, 14, 1, ST_KEY_ERROR);
    await_first(id, first);
    wait_cycle(first + 10);
    expect_sent("packet of a timed-out request", id, 14, 1, first, first);

    check(drops_total == drops_expected && abandons_total == abandons_expected, $sformatf(
          "%0d drops and %0d abandon pulses, expected %0d and %0d",
          drops_total,
          abandons_total,
          drops_expected,
          abandons_expected
          ));
    drive.key_timeout = 32'(Timeout);
    feed_on = 0;
    $display("result timeout cases: %0d words discarded, %0d packets abandoned", drops_total,
             abandons_total);
  endtask

  // SEQUENCE
  // Aborts come in short pulses on one context. A stretch in which the key
  // manager takes few requests and sends no words makes requests time out.
  initial begin
    drive.key_timeout = 32'(Timeout);
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    fork
      begin
        while (generating) begin
          repeat ($urandom_range(200, 2000)) @(posedge clk);
          if (!generating) break;
          abort[$urandom_range(NumCtx-1)] <= 1'b1;
          repeat ($urandom_range(1, 20)) @(posedge clk);
          abort <= '0;
        end
      end
      begin
        repeat (20000) @(posedge clk);
        silent_phase = 1;
        repeat (3000) @(posedge clk);
        silent_phase = 0;
      end
    join_none
    wait (jobs_started == Jobs);
    generating = 0;
    for (int t = 0; t < 20000; t++) begin
      bit idle;
      idle = (res_slot < 0) && expect_out.size() == 0;
      for (int s = 0; s < Slots; s++) if (state[s] != SLOT_IDLE) idle = 0;
      if (idle) break;
      @(posedge clk);
    end
    repeat (10) @(posedge clk);
    for (int s = 0; s < Slots; s++) begin
      check(state[s] == SLOT_IDLE, $sformatf("slot %0d stuck in state %0d", s, state[s]));
    end
    check(expect_out.size() == 0, "result words missing");
    check(words_sent == words_forwarded + drops + word_fails, $sformatf(
          "%0d words sent, %0d forwarded, %0d dropped, %0d failing",
          words_sent,
          words_forwarded,
          drops,
          word_fails
          ));
    check(
        jobs_complete > 500 && jobs_failed > 50 && jobs_aborted > 10 && drops > 50 &&
          withdrawn > 0 && packets_discarded > 0,
        "cases not exercised");
    $display("jobs %0d: complete %0d, failed %0d, aborted %0d", jobs_started, jobs_complete,
             jobs_failed, jobs_aborted);
    $display("words sent %0d, forwarded %0d, dropped %0d, stray %0d", words_sent, words_forwarded,
             drops, stray_words);
    $display("packets %0d, discarded %0d, withdrawn requests %0d", packets_out, packets_discarded,
             withdrawn);
    repeat (30) @(posedge clk);
    directed_withdrawn();
    directed_stale_word();
    directed_result_timeout();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "TEST unit_key FAIL");
    $display("TEST unit_key PASS");
    $finish;
  end

  initial begin
    #50_000_000;
    check(0, "timeout");
    $fatal(1, "TEST unit_key FAIL, %0d passed, %0d failed", passed, failed);
  end

endmodule
