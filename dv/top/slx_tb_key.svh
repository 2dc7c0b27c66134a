// Key manager model, its plans and the secrecy watch on the bus ports

typedef class slx_tb_key_tests;
typedef class slx_tb_zero_tests;
typedef class slx_tb_key_request;

typedef enum {
  KEY_SERVE,       // every word, last on the final one
  KEY_ERROR_STOP,  // error and last on word at, nothing after
  KEY_ERROR_ON,    // error on word at, the remaining words follow
  KEY_EARLY_STOP,  // last on word at, before the final word
  KEY_EARLY_ON,    // last on word at, the remaining words follow
  KEY_NO_LAST,     // final word without last, then one more word with last
  KEY_PARTIAL,     // words below at, then silence
  KEY_SILENT       // no word at all
} slx_tb_key_mode_e;

typedef enum {
  STALE_NONE,
  STALE_AT_FREE,  // presented in the cycle the final result word is taken, with key_in_ready_o low
  STALE_BEFORE_FREE  // presented while the final result word is held, and still waiting when it is taken
} slx_tb_stale_hold_e;

typedef struct {
  int id;  // negative: any ID that is not open when the word is sent
  bit [63:0] data;
  bit last;
  bit error;
  bit drop;  // the engine must accept and drop this word
  bit stale;  // presented for a request the engine has ended, held until taken
} slx_tb_key_word_t;

// What the key manager does for one request and what it must get back.
class slx_tb_key_plan;
  slx_tb_job job;
  slx_tb_key_mode_e mode = KEY_SERVE;
  int unsigned at;
  int unsigned late;  // words sent with the ID after its result packet
  int unsigned status;  // status the result packet must carry
  bit may_abort;  // ABORTED is accepted in place of status
  bit optional;  // the job may end before its request is sent
  int latency = -1;  // cycles to the first word, drawn from the model's range when negative
  bit stale;  // present one more word in the cycle the result packet ends
  bit may_key_error;  // KEY_ERROR is accepted in place of status
  slx_tb_stale_hold_e stale_hold = STALE_NONE;  // final result word held for a stale word behind a low ready
  int unsigned tail_words;  // final words held back until tail_edge
  int unsigned tail_edge;  // edge, counted from the rise of the request, from which the held-back words can be taken
  slx_tb_key_request request;
endclass

class slx_tb_key_request;
  int unsigned id;
  bit [31:0] handle;
  int unsigned words;
  slx_tb_key_plan plan;
  longint unsigned raised;  // edge at which key_req_valid_o rose for it
  longint unsigned accepted;  // edge of the request handshake
  longint unsigned due;  // first edge at which a word may be sent
  slx_tb_key_word_t stream[$];
  int unsigned sent;
  longint unsigned in_cycles[$];
  bit [63:0] packet[$];
  int unsigned status;
  longint unsigned first_out;
  longint unsigned last_out;
  bit closed;
  bit stale_sent;
  longint unsigned hold_start;  // edge from which the final result word was held
  int unsigned stale_waited_edges;  // edges that word had been on the stream by then
  longint unsigned offered;  // f, first edge with key_out_valid_o high for the packet
  longint unsigned deadline;  // d, f plus KEY_TIMEOUT as it was at f
  bit abandoned;  // packet cut at its deadline
  int unsigned left;  // words of the cut packet discarded inside the engine
  int unsigned record_before;  // status the record was expected to carry before the cut
endclass

class slx_tb_key;

  virtual slx_tb_key_if vif;
  virtual slx_tb_axi_if axi;
  virtual slx_tb_axil_if axil;
  slx_tb_rng rng;

  // BEHAVIOUR
  int unsigned latency_min = 5;
  int unsigned latency_max = 60;
  int unsigned req_stall = 20;  // percent of cycles with a ready low or a word held back
  int unsigned in_gap = 20;
  int unsigned out_stall = 20;
  int unsigned timeout = 32'h0010_0000;  // KEY_TIMEOUT as the tests set it, for requests and result packets
  bit aborting;  // a context abort is under way
  bit out_hold;  // result stream held with ready low
  bit hold_armed;  // hold the stream once the next result word is taken
  int unsigned hold_after;  // hold the stream once this many more result words are taken
  int req_edge = -1;  // edge, counted from the rise of a request, at which it is taken, when not negative

  // PLANS AND REQUESTS
  slx_tb_key_plan plans[bit [31:0]][$];  // by handle, in request order
  slx_tb_key_request open[16];
  longint unsigned freed[16];  // edge that took the final word of the ID's last packet
  slx_tb_key_request requests[$];  // accepted since the last reset
  slx_tb_key_word_t extra[$];  // words for IDs that are not open
  int unsigned dropped;  // words sent since reset that the engine must drop
  int unsigned cut;  // requests open when reset came
  int unsigned withdrawn;
  longint unsigned withdrawn_raised;  // edge at which the last withdrawn request rose
  longint unsigned withdrawn_at;  // first edge with key_req_valid_o low after it
  int unsigned most_open;
  int unsigned stale_sent;  // stale words presented
  int unsigned stale_waited;  // stale words that stayed on the stream for a cycle or more
  int unsigned stale_beside;  // requests issued while a stale word waited
  int stale_id = -1;  // ID of the stale word on the stream in the cycle just ended
  int unsigned hold_limit = 400;  // edges a final result word is held for a low key_in_ready_o
  int unsigned stale_over_free;  // stale words still waiting at the edge that freed their ID
  int unsigned stale_over_free_early;  // of these, words presented before that edge
  int unsigned stale_hold_missed;  // holds that ended without a low key_in_ready_o
  int unsigned in_word_edges;  // edges the word on the stream has been presented
  bit check_reissue;  // no request may appear with the ID of the word presented an edge before
  int last_word_id = -1;  // ID on key_in at the edge before the one just sampled
  int unsigned reissued_after_stale;  // requests issued later with the ID of a stale word
  bit stale_ids[int unsigned];  // IDs of stale words taken, until a request carries one again
  longint unsigned stale_taken_at;  // edge at which the last stale word was taken
  int unsigned stale_taken_edges;  // edges that word had been on the stream

  // RESULT DEADLINE
  slx_tb_key_request out_request;  // packet on key_out, from its first edge to its end
  int out_packet_id = -1;  // ID of that packet, also when it has no open request
  longint unsigned out_first;  // f of that packet
  longint unsigned out_deadline;  // d of that packet
  bit [7:0] out_status;  // status offered at f
  bit out_gap;  // a low valid before d has been reported for that packet
  int unsigned abandoned;  // packets cut since reset, as KEY_ABANDONED counts them
  slx_tb_key_request cut_requests[$];  // requests whose packet was cut, since reset
  int unsigned late_records;  // cut slot packets whose record was posted ahead and kept its status

  // IN FLIGHT
  bit in_driven;
  slx_tb_key_word_t in_word;
  slx_tb_key_request in_owner;  // null for a word of extra
  bit req_held;
  bit out_held;
  bit [41:0] req_last;
  longint unsigned req_raised;
  bit [76:0] out_last;

  // SECRECY WATCH
  bit watch64[bit [63:0]];
  bit watch32[bit [31:0]];
  int unsigned beats_checked;
  int unsigned reads_checked;

  function new(virtual slx_tb_key_if vif, virtual slx_tb_axi_if axi, virtual slx_tb_axil_if axil, int unsigned seed);
    this.vif = vif;
    this.axi = axi;
    this.axil = axil;
    rng = new(seed);
  endfunction

  function void set_stalls(int unsigned percent);
    req_stall = percent;
    in_gap = percent;
    out_stall = percent;
  endfunction

  function void set_latency(int unsigned low, int unsigned high);
    latency_min = low;
    latency_max = high;
  endfunction

  // EXPECTED RESULTS
  static function int unsigned words_per_operand(slx_tb_job job);
    return (job.width + 63) / 64;
  endfunction

  static function bit [63:0] result_word(slx_tb_job job, int unsigned index);
    int unsigned size = job.field_bytes();
    bit [63:0] word;
    for (int unsigned i = 0; i < 8; i++) begin
      int unsigned offset = 8 * index + i;
      int unsigned lane = offset / size;
      int unsigned position = offset % size;
      slx_tb_big_t value;
      if (job.opcode == OP_INV) value = job.inv;
      else if (lane == 0) value = job.g;
      else if (lane == 1) value = job.field(job.sign_a, job.mag_a);
      else value = job.field(job.sign_b, job.mag_b);
      word[8*i+:8] = value[8*position+:8];
    end
    return word;
  endfunction

  // Words a result packet carries: the result fields, or zeros when the job failed.
  static function int unsigned packet_words(slx_tb_job job, int unsigned status);
    if (status inside {ST_DONE, ST_NOT_INVERTIBLE} || job.ct) return job.result_bytes() / 8;
    return 1;
  endfunction

  // PLANS
  function slx_tb_key_plan expect_job(slx_tb_job job, slx_tb_key_mode_e mode = KEY_SERVE, int unsigned at = 0,
                                      int unsigned late = 0);
    slx_tb_key_plan plan = new();
    plan.job = job;
    plan.mode = mode;
    plan.at = at;
    plan.late = late;
    plan.status = mode == KEY_SERVE ? job.status : ST_KEY_ERROR;
    plans[job.key_handle].push_back(plan);
    add_watch(job);
    return plan;
  endfunction

  function void inject_unknown(int unsigned count);
    repeat (count) extra.push_back('{-1, {rng.next32(), rng.next32()}, rng.chance(50), 1'b0, 1'b1, 1'b0});
  endfunction

  function int unsigned open_count();
    int unsigned count = 0;
    foreach (open[i]) if (open[i] != null) count++;
    return count;
  endfunction

  function bit quiet();
    return open_count() == 0 && extra.size() == 0 && !in_driven;
  endfunction

  // Every request answered and every plan used.
  function void finish();
    foreach (open[i])
    if (open[i] != null)
      slx_tb_error($sformatf("key request ID %0d (handle %h) has no result packet", i, open[i].handle));
    foreach (plans[handle])
    foreach (plans[handle][i])
    if (!plans[handle][i].optional)
      slx_tb_error($sformatf("no key request for handle %h (%s)", handle, plans[handle][i].job.describe()));
    if (stale_sent != 0)
      slx_tb_note($sformatf(
                  "key port: %0d stale words, %0d waited a cycle or more, %0d requests issued while one waited",
                  stale_sent,
                  stale_waited,
                  stale_beside
                  ));
    if (abandoned != 0)
      slx_tb_note($sformatf("key port: %0d result packets abandoned, %0d records posted ahead", abandoned,
                            late_records));
    slx_tb_note($sformatf(
                "key port: %0d requests, %0d withdrawn, at most %0d open, %0d words dropped, %0d AXI write beats and %0d register reads watched for %0d secret words",
                requests.size(),
                withdrawn,
                most_open,
                dropped,
                beats_checked,
                reads_checked,
                watch64.size()
                ));
  endfunction

  // SECRECY WATCH
  function void add_word(bit [63:0] word);
    if ($countones(word) < 12 || $countones(word) > 52) return;
    watch64[word] = 1'b1;
    if ($countones(word[31:0]) >= 6 && $countones(word[31:0]) <= 26) watch32[word[31:0]] = 1'b1;
    if ($countones(word[63:32]) >= 6 && $countones(word[63:32]) <= 26) watch32[word[63:32]] = 1'b1;
  endfunction

  // Operand words as sent, as staged after the strip and swap, and the result words.
  function void add_watch(slx_tb_job job);
    int unsigned words = words_per_operand(job);
    slx_tb_big_t a_staged = job.a >> job.power;
    slx_tb_big_t b_staged = job.b >> job.power;
    for (int unsigned i = 0; i < words; i++) begin
      add_word(job.a[64*i+:64]);
      add_word(job.b[64*i+:64]);
      add_word(a_staged[64*i+:64]);
      add_word(b_staged[64*i+:64]);
    end
    if (job.status inside {ST_DONE, ST_NOT_INVERTIBLE})
      for (int unsigned i = 0; i < job.result_bytes() / 8; i++) add_word(result_word(job, i));
  endfunction

  function void watch_buses();
    if (axi.w_valid_q && axi.w_ready_q) begin
      bit [127:0] data = axi.w_q.data;
      beats_checked++;
      for (int unsigned offset = 0; offset <= 64; offset += 32)
      if (watch64.exists(data[offset+:64]))
        slx_tb_error($sformatf("AXI write beat carries the secret word %h", data[offset+:64]));
    end
    if (axil.r_fire_q) begin
      reads_checked++;
      if (watch32.exists(axil.rdata_q))
        slx_tb_error($sformatf("register read returns %h, half of a secret word", axil.rdata_q));
    end
  endfunction

  // RESET
  function void clear();
    foreach (open[i]) begin
      if (open[i] != null) cut++;
      open[i] = null;
    end
    plans.delete();
    requests.delete();
    foreach (freed[i]) freed[i] = 0;
    extra.delete();
    dropped   = 0;
    in_driven = 0;
    in_owner  = null;
    req_held  = 0;
    out_held  = 0;
    stale_id  = -1;

    last_word_id  = -1;
    in_word_edges = 0;
    stale_ids.delete();

    out_request = null;
    out_packet_id = -1;
    abandoned = 0;
    cut_requests.delete();
    late_records = 0;
  endfunction

  function void drive_idle();
    vif.req_ready  = 1'b0;
    vif.in_valid   = 1'b0;
    vif.in_id      = '0;
    vif.in_data    = '0;
    vif.in_last    = 1'b0;
    vif.in_error   = 1'b0;
    vif.out_ready  = 1'b0;
  endfunction

  // REQUESTS
  function void accept(bit [41:0] fields);
    slx_tb_key_request request = new();
    slx_tb_key_plan plan;
    int unsigned total;
    bit [63:0] data[$];
    request.id = fields[41:38];
    request.handle = fields[37:6];
    request.words = fields[5:0];
    request.raised = req_raised;
    request.accepted = slx_tb_cycle;
    if (open[request.id] != null) slx_tb_error($sformatf("key request ID %0d reused while open", request.id));
    if (stale_id >= 0) stale_beside++;
    if (stale_ids.exists(request.id)) begin
      reissued_after_stale++;
      stale_ids.delete(request.id);
    end
    if (!plans.exists(request.handle) || plans[request.handle].size() == 0) begin
      slx_tb_error($sformatf("key request ID %0d for handle %h without a secret job", request.id, request.handle));
      plan = new();
      plan.mode = KEY_SILENT;
    end else begin
      plan = plans[request.handle].pop_front();
      if (plans[request.handle].size() == 0) plans.delete(request.handle);
      if (request.words != words_per_operand(plan.job))
        slx_tb_error($sformatf("%s: key request asks for %0d words per operand", plan.job.describe(), request.words));
      total = 2 * words_per_operand(plan.job);
      for (int unsigned i = 0; i < total / 2; i++) data.push_back(plan.job.a[64*i+:64]);
      for (int unsigned i = 0; i < total / 2; i++) data.push_back(plan.job.b[64*i+:64]);
    end
    request.plan = plan;
    plan.request = request;

    // operand stream of the plan
    case (plan.mode)
      KEY_SERVE: foreach (data[i]) request.stream.push_back('{request.id, data[i], i == total - 1, 1'b0, 1'b0, 1'b0});
      KEY_ERROR_STOP, KEY_ERROR_ON, KEY_EARLY_STOP, KEY_EARLY_ON: begin
        bit error = plan.mode inside {KEY_ERROR_STOP, KEY_ERROR_ON};
        bit goes_on = plan.mode inside {KEY_ERROR_ON, KEY_EARLY_ON};
        for (int unsigned i = 0; i < plan.at; i++)
        request.stream.push_back('{request.id, data[i], 1'b0, 1'b0, 1'b0, 1'b0});
        request.stream.push_back('{request.id, data[plan.at], !goes_on || !error, error, 1'b0, 1'b0});
        if (goes_on)
          for (int unsigned i = plan.at + 1; i < total; i++)
          request.stream.push_back('{request.id, data[i], i == total - 1, 1'b0, 1'b1, 1'b0});
      end
      KEY_NO_LAST: begin
        foreach (data[i]) request.stream.push_back('{request.id, data[i], 1'b0, 1'b0, 1'b0, 1'b0});
        request.stream.push_back('{request.id, {rng.next32(), rng.next32()}, 1'b1, 1'b0, 1'b1, 1'b0});
      end
      KEY_PARTIAL:
      for (int unsigned i = 0; i < plan.at; i++)
      request.stream.push_back('{request.id, data[i], 1'b0, 1'b0, 1'b0, 1'b0});
      default: ;
    endcase
    request.due = slx_tb_cycle +
        (plan.latency >= 0 ? plan.latency : latency_min + rng.below(latency_max - latency_min + 1));
    open[request.id] = request;
    requests.push_back(request);
    if (open_count() > most_open) most_open = open_count();
  endfunction

  // RESULT PACKETS
  // A cut packet is checked only for its status and the words it had sent.
  function void check_packet(slx_tb_key_request request, bit cut = 0);
    slx_tb_key_plan plan = request.plan;
    slx_tb_job job = plan.job;
    int unsigned expected;
    int unsigned length;
    string where;
    if (job == null) return;
    where = $sformatf("%s: key result ID %0d", job.describe(), request.id);
    expected = plan.may_abort && request.status == ST_ABORTED ? ST_ABORTED :
        plan.may_key_error && request.status == ST_KEY_ERROR ? ST_KEY_ERROR : plan.status;
    if (request.status != expected) begin
      slx_tb_error($sformatf("%s status %h, expected %h", where, request.status, expected));
      return;
    end
    length = packet_words(job, expected);
    if (cut ? request.packet.size() >= length : request.packet.size() != length) begin
      slx_tb_error($sformatf("%s has %0d words%s, expected %0d", where, request.packet.size(), cut ? " when cut" : "",
                             length));
      return;
    end
    foreach (request.packet[i]) begin
      bit [63:0] word = expected inside {ST_DONE, ST_NOT_INVERTIBLE} ? result_word(job, i) : '0;
      if (request.packet[i] != word) begin
        slx_tb_error($sformatf("%s word %0d is %h, expected %h", where, i, request.packet[i], word));
        break;
      end
    end
  endfunction

  function void close(slx_tb_key_request request);
    request.last_out = slx_tb_cycle;
    request.closed   = 1;
    freed[request.id] = slx_tb_cycle;
    open[request.id] = null;
    check_packet(request);
    if (request.plan.job != null)
      slx_tb_cover_note(COVER_KEY_PACKET, request.plan.mode, request.status, request.plan.job.control,
                        request.packet.size() == 1);
    retire(request);
  endfunction

  // Words still to come for an ended request become words of a closed ID.
  function void retire(slx_tb_key_request request);
    if (in_driven && in_owner == request) begin
      void'(request.stream.pop_front());
      in_owner = null;
      in_word.drop = 1'b1;
    end
    foreach (request.stream[i]) begin
      slx_tb_key_word_t word = request.stream[i];
      word.drop = 1'b1;
      extra.push_back(word);
    end
    request.stream.delete();
    for (int unsigned i = 0; i < request.plan.late; i++)
    extra.push_back('{request.id, {rng.next32(), rng.next32()}, i + 1 == request.plan.late, 1'b0, 1'b1, 1'b0});
  endfunction

  // ABANDONED PACKETS
  // The words not taken by d - 1 are discarded one per cycle from d, and the
  // ID is free in the cycle of the last discard, as at a final handshake.
  function void abandon(slx_tb_key_request request, longint unsigned cut_edge);
    slx_tb_job job = request.plan.job;
    int unsigned total;
    if (request.packet.size() == 0) request.status = out_status;
    total = job != null ? packet_words(job, request.status) : request.packet.size() + 1;
    request.abandoned = 1;
    request.deadline = cut_edge;
    request.left = total > request.packet.size() ? total - request.packet.size() : 1;
    request.last_out = cut_edge + request.left - 1;
    request.closed = 1;
    freed[request.id] = request.last_out;
    open[request.id] = null;
    abandoned++;
    cut_requests.push_back(request);
    check_packet(request, 1);
    expect_cut_record(request);
    retire(request);
  endfunction

  // A slot packet turns its record into KEY_ERROR. The status-only packet of
  // an aborted or cancelled job, and a record posted ahead while its context
  // was aborting, keep the record as it was. While an abort is under way the
  // record may still be posted ahead after d, so either status is taken then.
  function void expect_cut_record(slx_tb_key_request request);
    slx_tb_job job = request.plan.job;
    if (job == null) return;
    request.record_before = job.exp_status;
    if (request.status == ST_ABORTED) return;
    if (job.record_cycle != 0) begin
      late_records++;
      return;
    end
    if (aborting) job.may_key_error = 1;
    else job.exp_status = ST_KEY_ERROR;
  endfunction

  // Edge e shows key_out as it was in cycle e. A packet starts at the first
  // edge with valid high. Valid stays high through d - 1 until the final word
  // is taken, and is low at d unless the final word went at d - 1 or earlier.
  function bit track_packet();
    bit cut = 0;
    if (out_packet_id >= 0 && slx_tb_cycle == out_deadline) begin
      if (vif.out_valid_q) begin
        if (vif.out_fire_q && vif.out_q[8])
          slx_tb_error($sformatf("key result ID %0d: final word taken at its deadline f + %0d (f %0d)", out_packet_id,
                                 out_deadline - out_first, out_first));
        else
          slx_tb_error($sformatf("key result ID %0d still offered at its deadline f + %0d (f %0d)", out_packet_id,
                                 out_deadline - out_first, out_first));
        out_deadline = '1;
      end else begin
        cut = 1;
        if (out_request != null) abandon(out_request, slx_tb_cycle);
        else abandoned++;
        out_request   = null;
        out_packet_id = -1;
      end
    end else if (out_packet_id >= 0 && !vif.out_valid_q && !out_gap) begin
      slx_tb_error($sformatf("key result ID %0d: key_out_valid_o low at f + %0d, before its final word and d", out_packet_id,
                             slx_tb_cycle - out_first));
      out_gap = 1;
    end

    if (out_packet_id < 0 && vif.out_valid_q) begin
      out_packet_id = vif.out_q[76:73];
      out_request = open[out_packet_id];
      out_first = slx_tb_cycle;
      out_deadline = slx_tb_cycle + (timeout == 0 ? 1 : timeout);
      out_status = vif.out_q[7:0];
      out_gap = 0;
      if (out_request != null) begin
        out_request.offered  = out_first;
        out_request.deadline = out_deadline;
      end
    end else if (out_packet_id >= 0 && vif.out_valid_q && vif.out_q[76:73] != out_packet_id) begin
      slx_tb_error($sformatf("key result ID %0d offered inside the packet of ID %0d", vif.out_q[76:73], out_packet_id));
    end
    if (out_packet_id >= 0 && vif.out_fire_q && vif.out_q[8]) begin
      out_request   = null;
      out_packet_id = -1;
    end
    return cut;
  endfunction

  function void take_result(bit [76:0] fields);
    int unsigned id = fields[76:73];
    slx_tb_key_request request = open[id];
    if (request == null) begin
      slx_tb_error($sformatf("key result word with ID %0d, which has no open request", id));
      return;
    end
    if (request.packet.size() == 0) begin
      request.status = fields[7:0];
      request.first_out = slx_tb_cycle;
    end else if (fields[7:0] != request.status) begin
      slx_tb_error($sformatf("key result ID %0d changes status from %h to %h", id, request.status, fields[7:0]));
    end
    request.packet.push_back(fields[72:9]);
    if (fields[8]) close(request);
  endfunction

  // EDGE PROCESSING
  function void sample ();
    bit appears = vif.req_valid_q && !req_held;
    if (in_driven) in_word_edges++;
    if (check_reissue && appears && last_word_id >= 0 && vif.req_q[41:38] == last_word_id)
      slx_tb_error($sformatf("key request with ID %0d appears an edge after a word with that ID", last_word_id));

    // an ID is issued again from the second cycle after its packet ended
    if (appears && open[vif.req_q[41:38]] != null)
      slx_tb_error($sformatf("key request with ID %0d issued while its result packet is not sent", vif.req_q[41:38]));
    else if (appears && freed[vif.req_q[41:38]] != 0 && slx_tb_cycle < freed[vif.req_q[41:38]] + 2)
      slx_tb_error($sformatf("key request with ID %0d issued before the second cycle after its ID was freed",
                             vif.req_q[41:38]));

    last_word_id = in_driven ? in_word.id : -1;
    if (vif.out_fire_q && vif.out_q[8] && open[vif.out_q[76:73]] != null &&
        open[vif.out_q[76:73]].plan.stale_hold != STALE_NONE) begin
      slx_tb_key_request request = open[vif.out_q[76:73]];
      if (in_driven && in_word.stale && in_word.id == request.id && !vif.in_fire_q) begin
        request.stale_waited_edges = in_word_edges;
        stale_over_free++;
        if (in_word_edges > 1) stale_over_free_early++;
      end
    end
    // an ID is never issued while a word of its ended request waits on the stream
    stale_id = in_driven && in_word.stale ? in_word.id : -1;
    if (stale_id >= 0 && vif.req_valid_q && vif.req_q[41:38] == stale_id)
      slx_tb_error($sformatf("key request with ID %0d issued while a stale word with that ID waits", stale_id));
    if (stale_id >= 0 && !vif.in_fire_q) stale_waited++;
    if (!track_packet() && out_held && (!vif.out_valid_q || vif.out_q != out_last))
      slx_tb_error("key result word changed or dropped before ready");
    // a request may be withdrawn only by an abort or a timeout
    if (req_held && vif.req_valid_q && vif.req_q != req_last) slx_tb_error("key request changed before ready");
    if (req_held && !vif.req_valid_q) begin
      withdrawn++;
      withdrawn_raised = req_raised;
      withdrawn_at = slx_tb_cycle;
      slx_tb_cover_note(COVER_KEY_WITHDRAW, aborting);
      if (!aborting && slx_tb_cycle - req_raised < timeout)
        slx_tb_error($sformatf("key request withdrawn after %0d cycles without an abort", slx_tb_cycle - req_raised));
    end
    if (vif.req_valid_q && !req_held) req_raised = slx_tb_cycle;
    out_held = vif.out_valid_q && !vif.out_fire_q;
    req_held = vif.req_valid_q && !vif.req_fire_q;
    out_last = vif.out_q;
    req_last = vif.req_q;

    // word, result, request, so an ID freed at this edge may be requested at the same edge
    if (vif.in_fire_q) begin
      if (in_owner != null) begin
        void'(in_owner.stream.pop_front());
        in_owner.sent++;
        in_owner.in_cycles.push_back(slx_tb_cycle);
      end
      if (in_word.stale) begin
        stale_ids[in_word.id] = 1'b1;
        stale_taken_at = slx_tb_cycle;
        stale_taken_edges = in_word_edges;
      end
      if (in_word.drop) begin
        dropped++;
        slx_tb_cover_note(COVER_KEY_DROP, in_word.last, in_word.error, open_count());
      end
      in_driven     = 0;
      in_owner      = null;
      in_word_edges = 0;
    end
    if (vif.out_fire_q) take_result(vif.out_q);
    if (vif.out_fire_q && hold_armed) begin
      out_hold   = 1'b1;
      hold_armed = 1'b0;
    end
    if (vif.out_fire_q && hold_after != 0) begin
      hold_after--;
      if (hold_after == 0) out_hold = 1'b1;
    end
    if (vif.req_fire_q) accept(vif.req_q);
  endfunction

  function bit held_back(slx_tb_key_request request);
    slx_tb_key_plan plan = request.plan;
    return plan.tail_words != 0 && request.stream.size() <= plan.tail_words &&
        slx_tb_cycle + 1 < request.raised + plan.tail_edge;
  endfunction

  function void choose_word();
    int choices[$];
    foreach (open[i])
    if (open[i] != null && open[i].stream.size() != 0 && open[i].due <= slx_tb_cycle && !held_back(open[i]))
      choices.push_back(i);
    if (extra.size() != 0) choices.push_back(-1);
    if (choices.size() == 0 || rng.chance(in_gap)) return;
    begin
      int choice = choices[rng.below(choices.size())];
      if (choice >= 0) begin
        in_owner = open[choice];
        in_word  = in_owner.stream[0];
      end else begin
        in_owner = null;
        in_word  = extra.pop_front();
        if (in_word.id < 0) begin
          int free[$];
          foreach (open[i]) if (open[i] == null) free.push_back(i);
          if (free.size() == 0) begin
            extra.push_front(in_word);
            return;
          end
          in_word.id = free[rng.below(free.size())];
        end else if (open[in_word.id] != null) begin
          // the ID is in use again, so the word can no longer be told apart
          return;
        end
      end
      in_driven = 1;
    end
  endfunction

  // The stale word goes on the stream in the cycle that the final word of the
  // request's result packet is taken, the latest cycle the rule allows.
  function void present_stale();
    slx_tb_key_request request;
    if (in_driven || !vif.out_valid || !vif.out_last || !vif.out_ready) return;
    request = open[vif.out_id];
    if (request == null || !request.plan.stale || request.stale_sent) return;
    request.stale_sent = 1;
    in_owner  = null;
    in_word   = stale_word(request);
    in_driven = 1;
  endfunction

  function slx_tb_key_word_t stale_word(slx_tb_key_request request);
    stale_sent++;
    return '{request.id, {rng.next32(), rng.next32()}, 1'b0, 1'b0, 1'b1, 1'b1};
  endfunction

  // The final word of a packet with a stale hold waits until key_in_ready_o
  // is low with the operand stream free. The ready is read half a cycle before
  // the edge, so the counts in sample() take only what the edge showed.
  function void hold_final();
    slx_tb_key_request request;
    bit stream_low;
    bit waiting;
    if (!vif.out_valid || !vif.out_last) return;
    request = open[vif.out_id];
    if (request == null || request.plan.stale_hold == STALE_NONE || request.stale_sent) return;
    if (request.hold_start == 0) request.hold_start = slx_tb_cycle;
    stream_low = !vif.in_ready;
    waiting = in_driven && in_owner == null && in_word.stale && in_word.id == request.id;
    if (request.plan.stale_hold == STALE_AT_FREE && !in_driven && stream_low) begin
      in_owner = null;
      in_word = stale_word(request);
      in_driven = 1;
      request.stale_sent = 1;
      vif.out_ready = 1'b1;
    end else if (request.plan.stale_hold == STALE_BEFORE_FREE && waiting && stream_low) begin
      request.stale_sent = 1;
      vif.out_ready = 1'b1;
    end else if (request.plan.stale_hold == STALE_BEFORE_FREE && !in_driven && stream_low) begin
      in_owner = null;
      in_word = stale_word(request);
      in_driven = 1;
      vif.out_ready = 1'b0;
    end else if (slx_tb_cycle - request.hold_start >= hold_limit) begin
      // give up and present the word in the final cycle as a plain stale word
      stale_hold_missed++;
      request.plan.stale = !waiting;
      request.stale_sent = waiting;
      vif.out_ready = 1'b1;
    end else begin
      vif.out_ready = 1'b0;
    end
  endfunction

  function void drive();
    vif.out_ready = !out_hold && !rng.chance(out_stall);
    hold_final();
    present_stale();
    if (!in_driven) choose_word();
    vif.in_valid = in_driven;
    vif.in_id    = in_driven ? 4'(in_word.id) : '0;
    vif.in_data  = in_driven ? in_word.data : '0;
    vif.in_last  = in_driven && in_word.last;
    vif.in_error = in_driven && in_word.error;

    // No request is taken while a word for a closed ID is on the stream, except
    // a stale word, which tests that the engine keeps the ID out of use.
    vif.req_ready = !(in_driven && in_owner == null && !in_word.stale) && extra.size() == 0 &&
        (req_edge >= 0 ? req_held && slx_tb_cycle + 1 >= req_raised + req_edge : !rng.chance(req_stall));
  endfunction

  task run();
    drive_idle();
    forever begin
      @(negedge vif.clk);
      watch_buses();
      if (!vif.rst_n) begin
        clear();
        drive_idle();
      end else if (!vif.rst_q) begin
        drive_idle();
      end else begin
        sample ();
        drive();
      end
    end
  endtask

endclass
