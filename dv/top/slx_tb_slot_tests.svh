class slx_tb_slot_tests extends slx_tb_key_race_tests;

  localparam int STATE_REFUSED = -1;  // debug window not permitted for core 0
  localparam int STATE_IDLE = 1;
  localparam int STATE_SLOT = 7;

  int unsigned hold_cycles = 3000;  // edges a stopped core is watched
  int unsigned next_ctx;
  int unsigned brief_slots;  // polls that saw SLOT end within 200 cycles

  function new(slx_tb_env env, virtual slx_tb_ctl_if ctl, int unsigned seed);
    super.new(env, ctl, seed);
  endfunction

  task run(string name);
    case (name)
      "result_slots": test_result_slots();
      default: slx_tb_error($sformatf("unknown result slot test %s", name));
    endcase
    check_spans();
    key.finish();
  endtask

  // CORE 0 IN THE DEBUG WINDOW
  task core_state(output int state);
    bit [31:0] value;
    int resp;
    state = STATE_REFUSED;
    lite.write(REG_DBG_CTRL, 32'h0, resp);
    if (resp != RESP_OKAY) return;
    lite.read(REG_DBG_STATUS, value, resp);
    if (resp == RESP_OKAY) state = value[7:4];
  endtask

  task read_busy(output bit [31:0] value, output longint unsigned cycle);
    lite.read_ok(REG_BUSY0, value);
    cycle = lite.read_cycle;
  endtask

  task wait_core_state(int target, string where, int unsigned timeout = 20000);
    int state;
    longint unsigned start = slx_tb_cycle;
    forever begin
      core_state(state);
      if (state == target) return;
      if (slx_tb_cycle - start > timeout) begin
        slx_tb_error($sformatf("%s: core 0 in state %0d, not %0d, after %0d cycles", where, state, target, timeout));
        return;
      end
      cycles(4);
    end
  endtask

  // The core has left IDLE for the job staged last and shows IDLE or SLOT again.
  task wait_settled(bit [31:0] busy_before, string where, output int state);
    bit [31:0] busy;
    longint unsigned cycle;
    longint unsigned start = slx_tb_cycle;
    forever begin
      read_busy(busy, cycle);
      core_state(state);
      if (busy != busy_before && state == STATE_SLOT) begin
        // SLOT is passed on the way to a free slot, so it counts only when it persists
        cycles(200);
        core_state(state);
        if (state == STATE_SLOT) return;
        brief_slots++;
      end
      if (busy != busy_before && state == STATE_IDLE) return;
      if (slx_tb_cycle - start > 20000) begin
        slx_tb_error($sformatf(
                     "%s: core 0 in state %0d, BUSY0 %0d from %0d, after 20000 cycles", where, state, busy, busy_before
                     ));
        return;
      end
      cycles(4);
    end
  endtask

  // Core 0 reads SLOT at every poll and BUSY0 counts every cycle between the two reads.
  task watch_held(string where, int unsigned length);
    bit [31:0] busy_first;
    bit [31:0] busy_last;
    longint unsigned first;
    longint unsigned last;
    int state;
    int unsigned wrong = 0;
    longint unsigned start;
    read_busy(busy_first, first);
    start = slx_tb_cycle;
    while (slx_tb_cycle - start < length) begin
      core_state(state);
      if (state != STATE_SLOT) wrong++;
      cycles(20);
    end
    read_busy(busy_last, last);
    if (wrong != 0) slx_tb_error($sformatf("%s: core 0 left SLOT at %0d polls", where, wrong));
    if (busy_last - busy_first != last - first)
      slx_tb_error($sformatf(
                   "%s: BUSY0 rose by %0d over %0d cycles in SLOT", where, busy_last - busy_first, last - first));
  endtask

  function bit untouched_operands(slx_tb_job job);
    return beats_read(job.a_addr, job.operand_bytes(), job.log_start) == 0 &&
        beats_read(job.b_addr, job.operand_bytes(), job.log_start) == 0;
  endfunction

  // Each public job goes to a context of its own in turn, so no credit runs out.
  task submit_public(slx_tb_job job);
    env.submit(next_ctx, job);
    next_ctx = (next_ctx + 1) % env.num_ctx;
  endtask

  function bit packet_presented(slx_tb_key_plan plan);
    return plan.request != null && key.vif.out_valid && key.vif.out_id == plan.request.id;
  endfunction

  task wait_presented(slx_tb_key_plan plan, string where);
    longint unsigned start = slx_tb_cycle;
    wait_request(plan);
    while (!packet_presented(plan) && slx_tb_cycle - start < 20000) cycles(1);
    if (!packet_presented(plan)) slx_tb_error($sformatf("%s: its result packet is not on key_out", where));
  endtask

  // Every key word taken and core 0 answering IDLE, so the result sits in a slot.
  task wait_secret_in_slot(slx_tb_key_plan plan, string where);
    wait_sent(plan, total_words(plan));
    wait_core_state(STATE_IDLE, where);
  endtask

  function void expect_unsent(slx_tb_key_plan plan, string where);
    if (plan.request != null && plan.request.packet.size() != 0)
      slx_tb_error($sformatf(
                   "%s: %0d words of its packet taken while the stream is held", where, plan.request.packet.size()));
    if (plan.job.record_cycle != 0) slx_tb_error($sformatf("%s: record posted before its packet", where));
  endfunction

  function void expect_waiting(slx_tb_job jobs[$], string where);
    foreach (jobs[i]) begin
      if (result_started(jobs[i])) slx_tb_error($sformatf("%s: %s result written", where, jobs[i].describe()));
      if (jobs[i].record_cycle != 0) slx_tb_error($sformatf("%s: %s record posted", where, jobs[i].describe()));
    end
  endfunction

  function void expect_record_after(slx_tb_key_plan plan);
    if (plan.request != null && plan.job.record_cycle <= plan.request.last_out)
      slx_tb_error($sformatf(
                   "%s: record at %0d, its packet ended at %0d",
                   plan.job.describe(),
                   plan.job.record_cycle,
                   plan.request.last_out
                   ));
  endfunction

  function void expect_before(slx_tb_key_plan first, slx_tb_key_plan second, string where);
    if (first.request == null || second.request == null || !first.request.closed || !second.request.closed) begin
      slx_tb_error($sformatf("%s: a packet was not sent", where));
      return;
    end
    slx_tb_note($sformatf(
                "%s: packets %0d to %0d and %0d to %0d",
                where,
                first.request.first_out,
                first.request.last_out,
                second.request.first_out,
                second.request.last_out
                ));
    if (second.request.first_out <= first.request.last_out)
      slx_tb_error($sformatf(
                   "%s: the younger packet started at %0d, the older ended at %0d",
                   where,
                   second.request.first_out,
                   first.request.last_out
                   ));
  endfunction

  // QUEUE BEHIND A HELD CORE
  // Three public jobs are queued behind core 0 while it is in SLOT. The held
  // job keeps its staging slot until its result is handed over, so exactly
  // the first is staged.
  task queue_behind(string where, int unsigned contexts[$], output slx_tb_job behind[$],
                    output int unsigned staged_count);
    behind.delete();
    foreach (contexts[i]) begin
      slx_tb_job job = pick(0, $sformatf("%s, queued %0d", where, i));
      env.submit(contexts[i], job);
      behind.push_back(job);
    end
    wait_until_staged(behind[0], 20000);
    wait_until_fetched(behind[2], 20000);
    watch_held($sformatf("%s, jobs queued", where), hold_cycles);
    staged_count = 0;
    foreach (behind[i]) if (staged(behind[i])) staged_count++;
    slx_tb_note($sformatf("result_slots %s: %0d of 3 queued jobs staged behind SLOT", where, staged_count));
    for (int unsigned i = staged_count; i < 3; i++)
      if (!untouched_operands(behind[i]))
        slx_tb_error($sformatf("%s: %s operands read out of order or in part", where, behind[i].describe()));
    if (staged_count != 1)
      slx_tb_error($sformatf("%s: %0d of 3 queued jobs staged behind SLOT, expected 1", where, staged_count));
  endtask

  // PUBLIC RESULTS BEHIND A HELD W CHANNEL
  // W is held from the start. Jobs go to core 0 one at a time until one of
  // them ends in SLOT instead of IDLE. How many results the write path takes
  // from the slots while W is held is not stated, so only the lower bound of
  // two is checked and the count is reported.
  task part_write_held();
    slx_tb_job jobs[$];
    slx_tb_job behind[$];
    int unsigned staged_count;
    int unsigned written = 0;
    bit [31:0] busy;
    longint unsigned cycle;
    int state = STATE_IDLE;
    int held = -1;

    mem.w_stall = 100;
    for (int unsigned k = 0; k < 12 && held < 0; k++) begin
      slx_tb_job job = pick(0, $sformatf("write held %0d", k));
      cycles(4);
      read_busy(busy, cycle);
      submit_public(job);
      jobs.push_back(job);
      wait_until_staged(job, 20000);
      wait_settled(busy, job.describe(), state);
      if (state == STATE_SLOT) held = k;
      else if (state != STATE_IDLE) break;
    end
    slx_tb_note(
        $sformatf(
        "result_slots write held: job %0d held in SLOT with W held, %0d brief SLOT readings before", held, brief_slots
        ));
    if (held < 0) slx_tb_error("result_slots write held: core 0 never reached SLOT with W held");
    else if (held < 2)
      slx_tb_error($sformatf(
                   "result_slots write held: SLOT after %0d finished results, before both slots were taken", held));

    // staging fills behind the held core
    if (held >= 0) begin
      int unsigned contexts[$];
      watch_held("write held, before staging", 1000);
      for (int unsigned i = 0; i < 3; i++) begin
        contexts.push_back(next_ctx);
        next_ctx = (next_ctx + 1) % env.num_ctx;
      end
      queue_behind("write held", contexts, behind, staged_count);
      foreach (behind[i]) jobs.push_back(behind[i]);
    end
    foreach (jobs[i]) if (result_started(jobs[i])) written++;
    slx_tb_note($sformatf("result_slots write held: %0d result write bursts issued with W held", written));

    // drain, older result first
    mem.w_stall = 0;
    env.wait_all(100000);
    for (int unsigned i = 1; i < jobs.size(); i++) begin
      longint unsigned older = result_cycle(jobs[i-1]);
      longint unsigned younger = result_cycle(jobs[i]);
      if (younger <= older)
        slx_tb_error($sformatf("%s: result write at %0d, the older job's at %0d", jobs[i].describe(), younger, older));
    end
  endtask

  // TWO SECRET RESULTS BEHIND A HELD KEY RESULT STREAM
  // The stream is held from the start. The first secret result presents its
  // packet. A public result in the other slot must still be written. A second
  // secret result then takes that slot, so core 0 stops with its next public
  // result in SLOT, and the public jobs of other contexts staged behind it wait.
  task part_key_held();
    slx_tb_key_plan first;
    slx_tb_key_plan second;
    slx_tb_job beside;
    slx_tb_job stopped;
    slx_tb_job behind[$];
    int unsigned contexts[$];
    int unsigned staged_count;
    slx_tb_job waiting[$];
    longint unsigned released;
    bit ended;

    key.out_hold = 1;
    first = secret_job("first secret result, ctx 1");
    env.submit(1, first.job);
    wait_presented(first, "first secret result");

    // a public result beside the held packet is written
    beside = pick(0, "public beside the held packet, ctx 2");
    env.submit(2, beside);
    wait_record(beside, 20000);
    if (beside.record_cycle == 0)
      slx_tb_error($sformatf("%s: no record while a secret result of its core waits", beside.describe()));
    expect_unsent(first, "first secret result");

    // second secret result fills the other slot
    second = secret_job("second secret result, ctx 3");
    env.submit(3, second.job);
    wait_secret_in_slot(second, "second secret result");
    if (!packet_presented(first)) slx_tb_error("result_slots key held: the first packet left key_out");
    expect_unsent(second, "second secret result");

    // the next public result stops the core, other contexts wait with it
    stopped = pick(0, "public behind two secret results, ctx 4");
    env.submit(4, stopped);
    wait_until_staged(stopped, 20000);
    wait_core_state(STATE_SLOT, stopped.describe());
    for (int unsigned c = 5; c < 8; c++) contexts.push_back(c);
    queue_behind("key held", contexts, behind, staged_count);
    waiting = behind;
    waiting.push_back(stopped);
    expect_waiting(waiting, "key held");
    expect_unsent(first, "first secret result");
    expect_unsent(second, "second secret result");

    // an aborted staged job is not held, and the oldest queued job takes its staging slot
    expect_aborted_job(behind[0], 1);
    abort_start(5, "result_slots staged job of a stopped core");
    abort_wait(abort_timeout(), ended);
    if (!ended) slx_tb_error("result_slots key held: ctx 5 stayed ABORTING behind the stopped core");
    wait_record(behind[0], 20000);
    if (behind[0].record_cycle == 0) slx_tb_error($sformatf("%s: no ABORTED record", behind[0].describe()));
    if (staged_count < 3) wait_until_staged(behind[staged_count], 20000);
    cycles(200);
    if (staged_count < 2 && !untouched_operands(behind[2]))
      slx_tb_error($sformatf("%s: operands read with both staging slots taken again", behind[2].describe()));
    waiting.delete();
    waiting.push_back(stopped);
    for (int unsigned i = 1; i < 3; i++) waiting.push_back(behind[i]);
    expect_waiting(waiting, "key held after the abort");
    if (!key.out_hold) slx_tb_error("result_slots key held: the stream was released early");

    // release, older secret packet first
    released = slx_tb_cycle;
    key.out_hold = 0;
    env.wait_all(100000);
    wait_quiet();
    expect_before(first, second, "result_slots key held");
    foreach (waiting[i])
      if (waiting[i].record_cycle < released)
        slx_tb_error(
            $sformatf(
            "%s: record at %0d, before the release at %0d", waiting[i].describe(), waiting[i].record_cycle, released));
    expect_record_after(first);
    expect_record_after(second);
  endtask

  task wait_record(slx_tb_job job, int unsigned timeout);
    longint unsigned start = slx_tb_cycle;
    while (job.record_cycle == 0 && slx_tb_cycle - start < timeout) cycles(4);
  endtask

  // BOTH SLOTS WAITING FOR THE PACKET EXIT
  // The ABORTED packet of ctx 0 holds the stream, so neither secret result of
  // core 0 has started its packet. The older must be sent first.
  task part_same_exit();
    slx_tb_key_plan aborted;
    slx_tb_key_plan older;
    slx_tb_key_plan younger;
    slx_tb_job stopped;
    slx_tb_job behind;
    slx_tb_job waiting[$];
    bit ended;

    key.out_hold = 1;
    aborted = secret_job("aborted, its packet holds the stream, ctx 0", KEY_SILENT);
    expect_aborted(aborted);
    env.submit(0, aborted.job);
    wait_request(aborted);
    cycles(50);
    abort_start(0, "result_slots aborted packet held");
    abort_wait(abort_timeout(), ended);
    if (!ended) slx_tb_error("result_slots same exit: ctx 0 stayed ABORTING while its packet was held");
    wait_presented(aborted, "ABORTED job of ctx 0");

    older = secret_job("older secret result, ctx 1");
    env.submit(1, older.job);
    wait_secret_in_slot(older, "older secret result");
    younger = secret_job("younger secret result, ctx 2");
    env.submit(2, younger.job);
    wait_secret_in_slot(younger, "younger secret result");
    expect_unsent(older, "older secret result");
    expect_unsent(younger, "younger secret result");

    // with another packet held the core stops as well
    stopped = pick(0, "public behind two waiting packets, ctx 3");
    env.submit(3, stopped);
    wait_until_staged(stopped, 20000);
    wait_core_state(STATE_SLOT, stopped.describe());
    behind = pick(0, "staged behind, ctx 4");
    env.submit(4, behind);
    wait_until_staged(behind, 20000);
    watch_held("same exit", hold_cycles);
    waiting.push_back(stopped);
    waiting.push_back(behind);
    expect_waiting(waiting, "same exit");

    key.out_hold = 0;
    env.wait_all(100000);
    wait_quiet();
    expect_before(aborted, older, "result_slots aborted then older");
    expect_before(older, younger, "result_slots older then younger");
    expect_record_after(older);
    expect_record_after(younger);
  endtask

  task test_result_slots();
    mem.set_latency(8, 16);
    mem.set_stalls(0);
    key.set_latency(5, 20);
    key.set_stalls(0);
    ctl.debug_en = 1'b1;
    if (env.num_ctx < 8) begin
      slx_tb_error("result_slots needs eight contexts");
      return;
    end
    wait_ready();
    for (int unsigned c = 0; c < 8; c++) env.setup(c);

    // every job on core 0
    halt_others(1);
    part_write_held();
    part_key_held();
    part_same_exit();
    halt_others(0);

    for (int unsigned c = 0; c < 3; c++) begin
      env.submit(c, secret_job("after the holds").job);
      env.submit(c, pick(0, "after the holds"));
    end
    env.finish();
  endtask

endclass
