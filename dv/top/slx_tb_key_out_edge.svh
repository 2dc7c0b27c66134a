// Key result deadline edges and constant-time counts beside abandoned packets

class slx_tb_key_out_edge_tests extends slx_tb_key_race_tests;

  localparam int unsigned EdgeLimit = 24;  // KEY_TIMEOUT of the deadline sweeps
  localparam int unsigned ReuseLimit = 300;  // KEY_TIMEOUT while every ID is held
  localparam int unsigned CtLimit = 40;  // KEY_TIMEOUT of the constant-time run with cuts
  localparam int unsigned CtJobs = 4;  // measured jobs per opcode and run
  localparam int unsigned CtRunLimit = 150;  // KEY_TIMEOUT that puts the second cut inside the measured run

  typedef enum {
    PACKET_XGCD,  // fast XGCD with its result fields
    PACKET_INV,  // fast INV with its result field
    PACKET_FAST_STATUS,  // fast zero operand, one word
    PACKET_CT_STATUS  // constant-time zero operand, full length of zeros
  } packet_kind_e;

  typedef struct {
    int unsigned id;
    bit [7:0] status;  // status offered at f
    longint unsigned first;  // f
    int unsigned limit;  // KEY_TIMEOUT at f
    longint unsigned ended;  // final handshake, or d when cut
    int unsigned taken;
    bit cut;
  } out_packet_t;

  // KEY_OUT WATCH
  out_packet_t out_packets[$];
  out_packet_t out_now;
  bit out_open;
  int unsigned out_limit = 32'h0010_0000;  // KEY_TIMEOUT as last written
  int unsigned discard_edges;  // edges with key_out_data_o checked during a discard

  // READY PLAN
  // The ready of the cycle closed by edge e is decided at the negedge before
  // edge e - 1 and handed to the model through out_hold at edge e - 1, so the
  // model and the plan never meet on one negedge.
  bit ready_always = 1;
  longint unsigned ready_from = '1;
  longint unsigned ready_to;

  int unsigned read_lag;  // edges from a read call to its AR handshake

  function new(slx_tb_env env, virtual slx_tb_ctl_if ctl, int unsigned seed);
    super.new(env, ctl, seed);
  endfunction

  task run(string name);
    fork
      watch_out();
      drive_ready();
    join_none
    case (name)
      "key_out_edge": test_key_out_edge();
      "key_out_ct": test_key_out_ct();
      default: slx_tb_error($sformatf("unknown key result test %s", name));
    endcase
    check_reuse();
    check_spans();
    key.finish();
  endtask

  // MONITOR AND READY
  function longint unsigned deadline_of(out_packet_t packet);
    return packet.first + (packet.limit == 0 ? 1 : packet.limit);
  endfunction

  task watch_out();
    longint unsigned discard_end = 0;  // edge of the last discard of the packet cut last
    forever begin
      @(negedge ctl.clk);
      if (!key.vif.rst_n || !key.vif.rst_q) begin
        out_open = 0;
        discard_end = 0;
        continue;
      end

      // valid may fall before the final handshake only at d
      if (out_open && !key.vif.out_valid_q) begin
        if (slx_tb_cycle != deadline_of(out_now))
          slx_tb_error($sformatf("key result ID %0d: key_out_valid_o fell at f + %0d with %0d words taken, KEY_TIMEOUT %0d",
                                 out_now.id, slx_tb_cycle - out_now.first, out_now.taken, out_now.limit));
        out_now.cut = 1;
        out_now.ended = slx_tb_cycle;
        out_packets.push_back(out_now);
        out_open = 0;
        if (packet_length(out_now) > out_now.taken) discard_end = slx_tb_cycle + packet_length(out_now) - out_now.taken - 1;
      end else if (out_open && slx_tb_cycle == deadline_of(out_now)) begin
        slx_tb_error($sformatf("key result ID %0d still offered at d = f + %0d", out_now.id, slx_tb_cycle - out_now.first));
      end else if (out_open && key.vif.out_q[76:73] != out_now.id) begin
        slx_tb_error($sformatf("key result ID %0d offered inside the packet of ID %0d", key.vif.out_q[76:73], out_now.id
                     ));
      end

      // data reads zero while the rest of a cut packet is discarded
      if (!out_open && !key.vif.out_valid_q && slx_tb_cycle <= discard_end) begin
        discard_edges++;
        if (key.vif.out_q[72:9] != 0)
          slx_tb_error($sformatf("key_out_data_o reads %h while a cut packet is discarded, %0d edges before its end",
                                 key.vif.out_q[72:9], discard_end - slx_tb_cycle));
      end

      if (!out_open && key.vif.out_valid_q) begin
        out_now = '{key.vif.out_q[76:73], key.vif.out_q[7:0], slx_tb_cycle, out_limit, 0, 0, 0};
        out_open = 1;
      end
      if (out_open && key.vif.out_fire_q) begin
        out_now.taken++;
        if (key.vif.out_q[8]) begin
          out_now.ended = slx_tb_cycle;
          out_packets.push_back(out_now);
          out_open = 0;
        end
      end
    end
  endtask

  task drive_ready();
    forever begin
      bit want;
      @(negedge ctl.clk);
      want = ready_always || (slx_tb_cycle + 2 >= ready_from && slx_tb_cycle + 2 <= ready_to);
      @(posedge ctl.clk);
      key.out_hold = !want;
    end
  endtask

  function void ready_window(longint unsigned from, longint unsigned to);
    ready_always = 0;
    ready_from = from;
    ready_to = to;
  endfunction

  function void ready_low();
    ready_window('1, 0);
  endfunction

  task set_limit(int unsigned value);
    lite.write_ok(REG_KEY_TIMEOUT, value);
    key.timeout = value;
    out_limit = value;
  endtask

  // Waits for the first packet offered with the given ID from edge since on.
  // A packet taken whole at f is seen in the list only.
  task wait_offered(int unsigned id, longint unsigned since, int unsigned timeout, output bit seen);
    longint unsigned start = slx_tb_cycle;
    seen = 0;
    while (!seen && slx_tb_cycle - start < timeout) begin
      if ((out_open && out_now.id == id && out_now.first >= since) || find_packet(id, since) >= 0) seen = 1;
      else cycles(1);
    end
  endtask

  function int find_packet(int unsigned id, longint unsigned since);
    foreach (out_packets[i]) if (out_packets[i].id == id && out_packets[i].first >= since) return i;
    return -1;
  endfunction

  // Words of a packet, from the request that owned its ID at f.
  function int unsigned packet_length(out_packet_t packet);
    slx_tb_key_request owner;
    foreach (key.requests[i])
    if (key.requests[i].id == packet.id && key.requests[i].accepted < packet.first) owner = key.requests[i];
    if (owner == null || owner.plan.job == null) return 0;
    return slx_tb_key::packet_words(owner.plan.job, packet.status);
  endfunction

  // A request may carry the ID of a cut packet from d + n + 1 on.
  function void check_reuse();
    int unsigned checked = 0;
    foreach (out_packets[i]) begin
      int unsigned length = packet_length(out_packets[i]);
      int unsigned left;
      longint unsigned free_from;
      if (!out_packets[i].cut || length == 0) continue;
      left = length - out_packets[i].taken;
      free_from = out_packets[i].ended + left + 1;
      foreach (key.requests[j])
      if (key.requests[j].id == out_packets[i].id && key.requests[j].raised > out_packets[i].first &&
          key.requests[j].raised < free_from)
        slx_tb_error($sformatf(
                     "key request with ID %0d at %0d, the cut packet of that ID frees it for %0d (d %0d, %0d words left)",
                     out_packets[i].id,
                     key.requests[j].raised,
                     free_from,
                     out_packets[i].ended,
                     left
                     ));
      checked++;
    end
    if (checked == 0) slx_tb_error("key result watch: no cut packet was checked for ID reuse");
    slx_tb_note($sformatf("key result watch: %0d packets, %0d cut packets checked for ID reuse, data zero in %0d discard cycles",
                          out_packets.size(), checked, discard_edges));
  endfunction

  // REGISTERS
  task measure_read_lag();
    bit [31:0] value;
    longint unsigned start;
    cycles(1);
    start = slx_tb_cycle;
    lite.read_ok(REG_KEY_ABANDONED, value);
    read_lag = lite.read_cycle - start;
  endtask

  // Value of KEY_ABANDONED in the cycle closed by edge target, read with its AR at target - 1.
  task abandoned_at(longint unsigned target, output bit [31:0] value, output bit on_time);
    on_time = slx_tb_cycle + read_lag < target;
    if (!on_time) return;
    cycles(target - 1 - read_lag - slx_tb_cycle);
    lite.read_ok(REG_KEY_ABANDONED, value);
    on_time = lite.read_cycle == target - 1;
  endtask

  // Records of every context, with the consumer loop off.
  task wait_records(int unsigned timeout);
    longint unsigned start = slx_tb_cycle;
    while (env.outstanding() != 0 && slx_tb_cycle - start < timeout) begin
      foreach (env.ctx[c]) if (env.ctx[c].active && env.ctx[c].pending.size() != 0) env.ctx[c].consume();
      cycles(20);
    end
    if (env.outstanding() != 0) slx_tb_error($sformatf("records still missing after %0d cycles", timeout));
  endtask

  // VECTORS
  function bit kind_of(slx_tb_job job, packet_kind_e kind);
    case (kind)
      PACKET_XGCD: return job.opcode == OP_XGCD && !job.ct && job.a != 0;
      PACKET_INV: return job.opcode == OP_INV && !job.ct && job.a != 0;
      PACKET_FAST_STATUS: return !job.ct && job.a == 0;
      default: return job.ct && job.a == 0;
    endcase
  endfunction

  function slx_tb_key_plan secret_kind(packet_kind_e kind, string name);
    foreach (env.vectors[i])
    if (kind_of(env.vectors[i], kind)) begin
      slx_tb_job job = env.vectors[i];
      env.vectors.delete(i);
      env.vectors.push_front(job);
      return secret(name);
    end
    slx_tb_error($sformatf("no %s vector left for %s", kind.name(), name));
    return secret(name);
  endfunction

  function slx_tb_key_plan secret_ct(int unsigned opcode, string name);
    foreach (env.vectors[i])
    if (env.vectors[i].ct && env.vectors[i].opcode == opcode && env.vectors[i].a != 0) begin
      slx_tb_job job = env.vectors[i];
      env.vectors.delete(i);
      env.vectors.push_front(job);
      return secret(name);
    end
    slx_tb_error($sformatf("no constant-time vector of opcode %0d left for %s", opcode, name));
    return secret(name);
  endfunction

  // DEADLINE SWEEP
  // The packet is offered with ready low. Ready then rises for as many cycles
  // as the packet has words, the last of them offset cycles after d - 1, and
  // stays high through d when the packet is cut.
  task edge_trial(packet_kind_e kind, int offset, int probe);
    slx_tb_key_plan plan = secret_kind(kind, $sformatf("%s at d - 1 + %0d", kind.name(), offset));
    int unsigned length = slx_tb_key::packet_words(plan.job, plan.status);
    bit cut = offset > 0;
    int unsigned left = cut ? (offset < length ? offset : length) : 0;
    longint unsigned first;
    longint unsigned deadline;
    longint unsigned last;
    longint unsigned target;
    bit [31:0] count_start;
    bit [31:0] count_end;
    bit [31:0] probed;
    bit on_time;
    bit seen;
    int index;
    string where;

    ready_low();
    lite.read_ok(REG_KEY_ABANDONED, count_start);
    plan.latency = 2;
    if (cut) plan.job.expect_rejected(ST_KEY_ERROR);
    env.submit(0, plan.job);
    where = plan.job.describe();
    wait_request(plan);
    if (plan.request == null) return;
    wait_offered(plan.request.id, plan.request.accepted, 20000, seen);
    if (!seen) begin
      slx_tb_error($sformatf("%s: result packet never offered", where));
      ready_always = 1;
      wait_records(100000);
      return;
    end
    first = out_now.first;
    deadline = deadline_of(out_now);
    last = longint'(deadline) - 1 + longint'(offset);
    ready_window(last - length + 1, cut && last < deadline ? deadline : last);

    // KEY_ABANDONED around the cycle after the last discard
    target = longint'(deadline + left) + probe;
    probed = count_start;
    if (cut) begin
      abandoned_at(target, probed, on_time);
      if (!on_time) slx_tb_error($sformatf("%s: KEY_ABANDONED probe missed edge %0d", where, target));
      else if (probed != count_start + (probe >= 1 ? 1 : 0))
        slx_tb_error($sformatf("%s: KEY_ABANDONED %0d in cycle d + n + %0d (n %0d), expected %0d", where, probed,
                               probe, left, count_start + (probe >= 1 ? 1 : 0)));
    end
    while (slx_tb_cycle < deadline + length + 4) cycles(1);
    ready_always = 1;
    wait_records(100000);
    lite.read_ok(REG_KEY_ABANDONED, count_end);

    // outcome at the port
    index = find_packet(plan.request.id, first);
    if (index < 0) begin
      slx_tb_error($sformatf("%s: no end seen for the packet offered at %0d", where, first));
    end else if (!cut) begin
      if (out_packets[index].cut || out_packets[index].ended != last || out_packets[index].taken != length)
        slx_tb_error($sformatf("%s: packet %s at f + %0d with %0d of %0d words, final word planned at f + %0d", where,
                               out_packets[index].cut ? "cut" : "ended", out_packets[index].ended - first,
                               out_packets[index].taken, length, last - first));
    end else if (!out_packets[index].cut || out_packets[index].ended != deadline ||
                 out_packets[index].taken != length - left) begin
      slx_tb_error($sformatf("%s: packet %s at f + %0d with %0d words taken, expected a cut at f + %0d after %0d",
                             where, out_packets[index].cut ? "cut" : "ended", out_packets[index].ended - first,
                             out_packets[index].taken, out_limit, length - left));
    end
    if (count_end != count_start + cut)
      slx_tb_error($sformatf("%s: KEY_ABANDONED rose by %0d, expected %0d", where, count_end - count_start, cut));
    if (plan.job.seen_status != (cut ? ST_KEY_ERROR : ST_DONE))
      slx_tb_error($sformatf("%s: record status %h", where, plan.job.seen_status));
    slx_tb_note($sformatf(
                "key_out_edge: %s, %0d words, final word at d - 1 + %0d: %s, record %h, KEY_ABANDONED +%0d",
                kind.name(),
                length,
                offset,
                cut ? $sformatf("cut with %0d left, KEY_ABANDONED +%0d at %0d cycles from d + n", left, probed - count_start,
                                probe) : "sent",
                plan.job.seen_status,
                count_end - count_start
                ));
  endtask

  // EVERY ID HELD
  // Aborted secret jobs hold every ID with their packets while ready is low.
  // The packet on key_out is taken, a served job takes its ID back, and a
  // second served job waits for the ID of the next packet, which is cut.
  task reuse_trial(packet_kind_e kind);
    int unsigned ids = 16;
    int unsigned slots = 2 * env.num_cores;
    int unsigned fills = 0;
    slx_tb_key_plan first_job;
    slx_tb_key_plan second_job;
    slx_tb_key_plan waiting;
    longint unsigned start;
    int index;
    int unsigned length;
    longint unsigned free_from;
    out_packet_t held;

    ready_low();
    set_limit(32'h0010_0000);
    while (key.open_count() < ids && fills < ids) begin
      slx_tb_key_plan silent[$];
      bit ended;
      fills++;
      for (int unsigned i = 0; i < slots; i++) begin
        slx_tb_key_plan plan = secret_kind(kind, $sformatf("hold %0d.%0d", fills, i));
        plan.mode = KEY_SILENT;
        expect_aborted(plan);
        plan.optional = 1;
        silent.push_back(plan);
        env.submit(0, plan.job, 0);
      end
      env.ctx[0].ring();
      start = slx_tb_cycle;
      foreach (silent[i]) begin
        while (silent[i].request == null && key.open_count() < ids && slx_tb_cycle - start < 2000) cycles(1);
        wait_until_fetched(silent[i].job);
      end
      cycles(100);
      abort_start(0, $sformatf("key_out_edge hold %0d", fills));
      abort_wait(abort_timeout(), ended);
      if (!ended) break;
    end
    wait_records(100000);
    if (key.open_count() < ids) begin
      slx_tb_error($sformatf("key_out_edge: %0d of %0d IDs held after %0d aborts", key.open_count(), ids, fills));
      ready_always = 1;
      return;
    end

    // the packet on key_out keeps the deadline of its own f, so exactly its words are taken
    start = slx_tb_cycle;
    while (!out_open && slx_tb_cycle - start < 2000) cycles(1);
    if (!out_open) begin
      slx_tb_error("key_out_edge: no packet offered while every ID is held");
      ready_always = 1;
      return;
    end
    held = out_now;
    set_limit(ReuseLimit);
    cycles(ReuseLimit + 20);
    if (!out_open || out_now.first != held.first)
      slx_tb_error($sformatf("key_out_edge: packet of ID %0d offered at %0d ended after KEY_TIMEOUT was lowered",
                             held.id, held.first));
    length = packet_length(out_now) - out_now.taken;
    ready_window(slx_tb_cycle + 3, slx_tb_cycle + 2 + length);
    while (key.open_count() == ids && slx_tb_cycle - start < 4000) cycles(1);
    first_job = secret_kind(PACKET_XGCD, "takes the freed ID");
    second_job = secret_kind(PACKET_XGCD, "waits for the cut ID");
    // these packets may meet a cut of their own before ready rises again
    first_job.may_key_error = 1;
    first_job.job.may_key_error = 1;
    second_job.may_key_error = 1;
    second_job.job.may_key_error = 1;
    env.submit(0, first_job.job, 0);
    env.submit(0, second_job.job, 0);
    env.ctx[0].ring();
    start = slx_tb_cycle;
    while (first_job.request == null && second_job.request == null && slx_tb_cycle - start < 4000) cycles(1);
    waiting = first_job.request == null ? first_job : second_job;
    wait_request(waiting, 8 * ReuseLimit);
    ready_always = 1;
    wait_records(100000);
    if (waiting.request == null) return;

    index = -1;
    foreach (out_packets[i])
    if (out_packets[i].cut && out_packets[i].id == waiting.request.id && out_packets[i].ended < waiting.request.raised)
      index = i;
    if (index < 0) begin
      slx_tb_error($sformatf("%s: request with ID %0d, which no cut packet freed", waiting.job.describe(),
                             waiting.request.id));
      return;
    end
    length = packet_length(out_packets[index]);
    free_from = out_packets[index].ended + length - out_packets[index].taken + 1;
    slx_tb_note($sformatf("key_out_edge: every ID held by %s packets, the waiting request took ID %0d at d + n + %0d (n %0d)",
                          kind.name(), waiting.request.id, longint'(waiting.request.raised) - longint'(free_from) + 1,
                          length - out_packets[index].taken));
    if (waiting.request.raised < free_from)
      slx_tb_error($sformatf("%s: request at %0d before d + n + 1 = %0d", waiting.job.describe(),
                             waiting.request.raised, free_from));
    else if (waiting.request.raised != free_from)
      slx_tb_note("key_out_edge: the freed ID was taken later than the first cycle allowed");
  endtask

  // KEY_TIMEOUT 0 AND 1
  // Both give d = f + 1. The limit drops after the last operand word, before
  // the packet is ready, so the job has run. With ready high at f the first
  // word is taken and a one-word packet is sent, and every longer packet is
  // cut at f + 1.
  task short_limit_trial(packet_kind_e kind, int unsigned limit, bit ready_at_first);
    slx_tb_key_plan plan = secret_kind(kind, $sformatf("%s, KEY_TIMEOUT %0d, ready %0d at f", kind.name(), limit,
                                                       ready_at_first));
    int unsigned length = slx_tb_key::packet_words(plan.job, plan.status);
    int unsigned taken = ready_at_first ? 1 : 0;
    bit cut = length > taken;
    bit [31:0] count_start;
    bit [31:0] count_end;
    bit seen;
    int index;
    string where;

    ready_always = 1;
    set_limit(EdgeLimit);
    lite.read_ok(REG_KEY_ABANDONED, count_start);
    plan.latency = 2;
    if (cut) plan.job.expect_rejected(ST_KEY_ERROR);
    env.submit(0, plan.job);
    where = plan.job.describe();
    wait_sent(plan, total_words(plan));
    if (!ready_at_first) ready_low();
    set_limit(limit);
    lite.expect_read(REG_KEY_TIMEOUT, limit);
    if (plan.request == null) return;
    if (plan.request.packet.size() != 0 || (out_open && out_now.id == plan.request.id))
      slx_tb_error($sformatf("%s: packet offered before KEY_TIMEOUT was %0d", where, limit));
    wait_offered(plan.request.id, plan.request.accepted, 20000, seen);
    if (!seen) slx_tb_error($sformatf("%s: result packet never offered", where));
    cycles(length + 4);
    ready_always = 1;
    wait_records(100000);
    lite.read_ok(REG_KEY_ABANDONED, count_end);

    index = find_packet(plan.request.id, plan.request.accepted);
    if (index < 0)
      slx_tb_error($sformatf("%s: no end seen for the packet", where));
    else if (out_packets[index].cut != cut || out_packets[index].taken != taken ||
             out_packets[index].ended != out_packets[index].first + (cut ? 1 : 0))
      slx_tb_error($sformatf("%s: packet %s at f + %0d with %0d of %0d words taken, expected %s at f + %0d with %0d",
                             where, out_packets[index].cut ? "cut" : "ended",
                             out_packets[index].ended - out_packets[index].first, out_packets[index].taken, length,
                             cut ? "a cut" : "the end", cut ? 1 : 0, taken));
    if (count_end != count_start + cut)
      slx_tb_error($sformatf("%s: KEY_ABANDONED rose by %0d, expected %0d", where, count_end - count_start, cut));
    if (plan.job.seen_status != (cut ? ST_KEY_ERROR : ST_DONE))
      slx_tb_error($sformatf("%s: record status %h", where, plan.job.seen_status));
    slx_tb_note($sformatf("key_out_edge: %s, %0d words, KEY_TIMEOUT %0d, ready %0d at f: %s, record %h, KEY_ABANDONED +%0d",
                          kind.name(), length, limit, ready_at_first,
                          cut ? $sformatf("cut at f + 1 with %0d left", length - taken) : "sent at f",
                          plan.job.seen_status, count_end - count_start));
  endtask

  task test_key_out_edge();
    int offsets[$] = '{-3, -2, -1, 0, 1, 2, 3, 6, 7};
    packet_kind_e kinds[$] = '{PACKET_FAST_STATUS, PACKET_INV, PACKET_XGCD, PACKET_CT_STATUS};
    int unsigned trials = 0;
    mem.set_latency(20, 40);
    key.set_stalls(0);
    key.set_latency(5, 20);
    lite.max_delay = 0;
    wait_ready();
    env.setup(0);
    env.consumer_on = 0;
    measure_read_lag();
    set_limit(EdgeLimit);

    foreach (kinds[k])
    foreach (offsets[i]) begin
      edge_trial(kinds[k], offsets[i], int'(trials % 4) - 1);
      trials++;
    end

    reuse_trial(PACKET_XGCD);
    reuse_trial(PACKET_CT_STATUS);

    foreach (kinds[k])
    for (int unsigned limit = 0; limit <= 1; limit++) begin
      short_limit_trial(kinds[k], limit, 1);
      short_limit_trial(kinds[k], limit, 0);
    end
    env.consumer_on = 1;
    env.finish();
  endtask

  // CONSTANT TIME BESIDE CUT PACKETS
  // Run a has no timeout. In run b two packets of ctx 1 are cut around every
  // measured job of ctx 0, either before it is submitted or, for the second
  // of them, while it runs. Ready rises only once both are cut, so the
  // measured packet is taken without a stall.
  task submit_cutters(int unsigned round, output slx_tb_key_plan cutters[$]);
    cutters.delete();
    ready_low();
    for (int unsigned i = 0; i < 2; i++) begin
      slx_tb_key_plan plan = secret_kind(PACKET_XGCD, $sformatf("cut %0d.%0d", round, i));
      plan.latency = 2;
      plan.job.expect_rejected(ST_KEY_ERROR);
      cutters.push_back(plan);
      env.submit(1, plan.job, 0);
    end
    env.ctx[1].ring();
  endtask

  function int unsigned cut_count(slx_tb_key_plan cutters[$]);
    int unsigned count = 0;
    foreach (cutters[i])
    if (cutters[i].request != null && find_packet(cutters[i].request.id, cutters[i].request.accepted) >= 0)
      count += out_packets[find_packet(cutters[i].request.id, cutters[i].request.accepted)].cut;
    return count;
  endfunction

  function bit on_key_out(slx_tb_key_plan cutters[$]);
    foreach (cutters[i]) if (cutters[i].request != null && out_now.id == cutters[i].request.id) return 1;
    return 0;
  endfunction

  task measure_ct(int unsigned opcode, string name, int unsigned round, int mode,
                  output longint unsigned events[$]);
    slx_tb_key_plan plan;
    slx_tb_key_plan cutters[$];
    slx_tb_ctx context_model = env.ctx[0];
    bit [63:0] slot = context_model.cq_base + 16 * (context_model.on_bus % context_model.cq_size());
    int unsigned log_start;
    longint unsigned doorbell;
    longint unsigned record = 0;
    longint unsigned released = 0;
    bit [31:0] count_start;
    bit [31:0] count_end;
    events.delete();
    lite.read_ok(REG_KEY_ABANDONED, count_start);

    // cuts first, or cuts under way when the job is submitted
    if (mode != 0) begin
      longint unsigned start = slx_tb_cycle;
      if (mode == 2) set_limit(CtRunLimit);
      submit_cutters(round, cutters);
      if (mode == 1) begin
        wait_records(100000);
        cycles(100);
        released = slx_tb_cycle;
        ready_always = 1;
      end else begin
        // both cutters must have left the core, so the measured job waits for nothing
        // the cutters may leave in either order on two cores, so wait for the second packet
        while (!(cut_count(cutters) == 1 && out_open && on_key_out(cutters)) && slx_tb_cycle - start < 4000) cycles(1);
      end
    end
    plan = secret_ct(opcode, name);
    plan.latency = 30;
    if (mode != 2) cycles(50);
    log_start = mem.log.size();
    env.submit(0, plan.job);
    doorbell = lite.write_cycle;
    while (record == 0 && slx_tb_cycle - doorbell < 100000) begin
      for (int unsigned i = log_start; i < mem.log.size(); i++)
      if (mem.log[i].kind == ACC_B && mem.log[i].addr == slot) record = mem.log[i].cycle;
      if (mode == 2 && released == 0 && cut_count(cutters) == 2) begin
        released = slx_tb_cycle;
        ready_always = 1;
      end
      cycles(1);
    end
    cycles(100);
    ready_always = 1;
    wait_records(100000);
    if (mode == 2) set_limit(CtLimit);
    lite.read_ok(REG_KEY_ABANDONED, count_end);
    if (count_end != count_start + cutters.size())
      slx_tb_error($sformatf("%s: KEY_ABANDONED rose by %0d, expected %0d", plan.job.describe(), count_end - count_start,
                             cutters.size()));
    if (record == 0 || plan.request == null || !plan.request.closed) begin
      slx_tb_error($sformatf("%s: no record or no key result", plan.job.describe()));
      return;
    end
    if (mode == 2 && (released == 0 || released + 2 >= plan.request.first_out))
      slx_tb_error($sformatf("%s: ready rose at %0d, too late for the packet offered at %0d", plan.job.describe(),
                             released, plan.request.first_out));
    if (mode == 2 && (plan.request.in_cycles.size() == 0 || released <= plan.request.in_cycles[$]))
      slx_tb_error($sformatf("%s: cuts ended at %0d, before its last key word was taken", plan.job.describe(), released));
    if (mode == 2)
      slx_tb_note($sformatf("key_out_ct: cuts of round %0d ended at +%0d, measured record at +%0d", round,
                            released - doorbell, record - doorbell));
    events.push_back(record - doorbell);
    events.push_back(plan.request.accepted - doorbell);
    foreach (plan.request.in_cycles[i]) events.push_back(plan.request.in_cycles[i] - doorbell);
    events.push_back(plan.request.first_out - doorbell);
    events.push_back(plan.request.last_out - doorbell);
    events.push_back(plan.request.packet.size());
  endtask

  function bit same_events(longint unsigned seen[$], longint unsigned expected[$]);
    if (seen.size() != expected.size()) return 0;
    foreach (seen[i]) if (seen[i] != expected[i]) return 0;
    return 1;
  endfunction

  task test_key_out_ct();
    int unsigned opcodes[$] = '{OP_XGCD, OP_INV};
    longint unsigned baseline[$][$];  // run a, by opcode
    bit [31:0] faults;
    bit [31:0] reruns;
    bit [31:0] value;
    mem.set_latency(40, 40);
    mem.set_stalls(0);
    key.set_stalls(0);
    lite.max_delay = 0;

    for (int unsigned run_index = 0; run_index < 2; run_index++) begin
      bit with_cuts = run_index == 1;
      reset_engine(4);
      wait_ready();
      env.consumer_on = 0;
      env.setup(0);
      env.setup(1);
      if (with_cuts) set_limit(CtLimit);
      else out_limit = 32'h0010_0000;
      lite.read_ok(REG_FAULTS, faults);
      lite.read_ok(REG_RERUNS, reruns);
      foreach (opcodes[k])
      for (int unsigned i = 0; i < CtJobs; i++) begin
        longint unsigned events[$];
        measure_ct(opcodes[k], $sformatf("measured %s %0d", with_cuts ? "beside cuts" : "alone", i), k * CtJobs + i,
                   with_cuts ? 1 + i % 2 : 0, events);
        if (events.size() == 0) continue;
        if (!with_cuts && i == 0) begin
          baseline.push_back(events);
          slx_tb_note($sformatf("key_out_ct: op %0d, record at +%0d", opcodes[k], events[0]));
          continue;
        end
        if (k >= baseline.size()) begin
          slx_tb_error($sformatf("key_out_ct: no baseline for op %0d", opcodes[k]));
          continue;
        end
        if (!same_events(events, baseline[k]))
          slx_tb_error($sformatf("key_out_ct: op %0d job %0d %s, record at +%0d, first word out at +%0d, baseline +%0d and +%0d",
                                 opcodes[k], i, with_cuts ? "beside cuts" : "alone", events[0],
                                 events[events.size()-3], baseline[k][0], baseline[k][baseline[k].size()-3]));
      end
      lite.read_ok(REG_FAULTS, value);
      if (value != faults) slx_tb_error($sformatf("key_out_ct: FAULTS went from %0d to %0d", faults, value));
      faults = value;
      lite.read_ok(REG_RERUNS, value);
      if (value != reruns) slx_tb_error($sformatf("key_out_ct: RERUNS went from %0d to %0d", reruns, value));
      reruns = value;
      if (faults != 0 || reruns != 0) slx_tb_error("key_out_ct: FAULTS or RERUNS not zero");
      slx_tb_note($sformatf("key_out_ct: run %s done, FAULTS %0d, RERUNS %0d, KEY_ABANDONED %0d",
                            with_cuts ? "with cuts" : "without timeouts", faults, reruns, key.abandoned));
    end
    if (baseline.size() != opcodes.size()) slx_tb_error("key_out_ct: not every opcode was measured");
    env.consumer_on = 1;
    env.check_counters = 0;
    env.finish();
  endtask

endclass
