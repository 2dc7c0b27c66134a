// Top-level tests where the key port meets a freed ID, a halt write or another context's abort

class slx_tb_key_race_tests extends slx_tb_abort_tests;

  function new(slx_tb_env env, virtual slx_tb_ctl_if ctl, int unsigned seed);
    super.new(env, ctl, seed);
  endfunction

  task run(string name);
    case (name)
      "key_stale_wait": test_stale_behind_ready(STALE_BEFORE_FREE);
      "key_stale_held": test_stale_behind_ready(STALE_AT_FREE);
      "key_halt_cycle": test_key_halt_cycle();
      "key_abort_held": test_key_abort_held();
      "key_stale_reuse": test_key_stale_reuse();
      default: slx_tb_error($sformatf("unknown key race test %s", name));
    endcase
    check_spans();
    key.finish();
  endtask

  task halt_others(bit value);
    for (int unsigned core = 1; core < env.num_cores; core++) halt_core(core, value);
  endtask

  task wait_closed(slx_tb_key_plan plan, int unsigned timeout);
    longint unsigned start = slx_tb_cycle;
    wait_request(plan, timeout);
    while (plan.request != null && !plan.request.closed && slx_tb_cycle - start < timeout) cycles(1);
    if (plan.request == null || !plan.request.closed)
      slx_tb_error($sformatf("%s: no result packet after %0d cycles", plan.job.describe(), timeout));
  endtask

  // STALE WORD BEHIND A LOW KEY_IN_READY_O
  // The model holds the final result word of an ended request of ctx 1 while
  // a served secret job and a public job of ctx 0 are staged on core 0. Key
  // words that meet the public operand beats there are what pulls
  // key_in_ready_o low, so the key latency is swept around the memory
  // latency. Served jobs follow each round to take the freed ID again.
  task test_stale_behind_ready(slx_tb_stale_hold_e hold);
    string name = hold == STALE_BEFORE_FREE ? "key_stale_wait" : "key_stale_held";
    // KEY_TIMEOUT also cuts a held result packet, so it is kept above the
    // hold limit of the model and only the silent request times out.
    int unsigned timeout = 1000;
    int unsigned rounds = 24;
    int unsigned reached = 0;
    if (env.num_ctx < 2) begin
      slx_tb_error($sformatf("%s needs two contexts", name));
      return;
    end
    mem.set_latency(8, 8);
    mem.set_stalls(0);
    key.set_latency(2, 10);
    key.set_stalls(0);
    key.check_reissue = 1;
    lite.max_delay = 0;
    ctl.debug_en = 1'b1;
    wait_ready();
    lite.write_ok(REG_KEY_TIMEOUT, timeout);
    key.timeout = timeout;
    env.setup(0);
    env.setup(1);

    // every job on core 0, so the key words and the public beats meet in one stage
    halt_others(1);

    for (int unsigned round = 0; round < rounds; round++) begin
      bit by_abort = round % 3 == 2;
      int unsigned seen_before = key.stale_over_free;
      slx_tb_key_plan ended;
      slx_tb_key_plan served;
      slx_tb_job beside;
      longint unsigned start;
      bit finished;

      // ended request, final result word held
      ended = secret_job($sformatf("%s %0d ended", name, round), KEY_SILENT);
      ended.stale_hold = hold;
      if (by_abort) expect_aborted(ended);
      env.submit(1, ended.job);
      wait_request(ended);
      if (by_abort) begin
        cycles(20);
        abort_start(1, $sformatf("%s %0d", name, round));
      end
      start = slx_tb_cycle;
      while (ended.request != null && ended.request.hold_start == 0 && slx_tb_cycle - start < 4 * timeout) cycles(1);
      if (ended.request == null || ended.request.hold_start == 0)
        slx_tb_error($sformatf("%s: no result word held for the ended request", ended.job.describe()));

      // key words against operand beats
      served = secret_job($sformatf("%s %0d served", name, round));
      served.latency = 12 + round % 5;
      beside = pick(0, $sformatf("%s %0d beside", name, round));
      env.submit(0, served.job, 0);
      env.submit(0, beside, 0);
      env.ctx[0].ring();
      wait_closed(ended, 4 * key.hold_limit);
      if (by_abort) abort_wait(abort_timeout(), finished);

      // the freed ID is issued again
      for (int unsigned i = 0; i < 3; i++) env.submit(0, secret_job($sformatf("%s %0d after", name, round)).job, 0);
      env.ctx[0].ring();
      env.wait_all(100000);
      wait_quiet();
      cycles(20);
      expect_dropped($sformatf("%s round %0d", name, round));
      if (key.stale_over_free != seen_before) reached++;
      slx_tb_note($sformatf(
                  "%s round %0d: %s, stale word %s the ID was freed (%0d edges on the stream)",
                  name,
                  round,
                  by_abort ? "abort" : "timeout",
                  key.stale_over_free != seen_before ? "waited while" : "was taken before",
                  ended.request == null ? 0 : ended.request.stale_waited_edges
                  ));
    end
    halt_others(0);

    slx_tb_note($sformatf(
                "%s: %0d of %0d rounds freed the ID under a waiting stale word (%0d presented before the free), %0d holds ran out, %0d requests issued while a stale word waited, %0d later requests carried a stale word's ID",
                name,
                reached,
                rounds,
                key.stale_over_free_early,
                key.stale_hold_missed,
                key.stale_beside,
                key.reissued_after_stale
                ));
    if (reached == 0) slx_tb_error($sformatf("%s: no stale word was still waiting when its ID was freed", name));
    if (hold == STALE_BEFORE_FREE && key.stale_over_free_early == 0)
      slx_tb_error($sformatf("%s: no stale word presented before the free waited across it", name));
    if (key.reissued_after_stale == 0)
      slx_tb_error($sformatf("%s: no later request carried the ID of a stale word", name));
    env.finish();
  endtask

  // HALT WRITE AGAINST A SECRET DISPATCH
  // The halt of core 0 is performed at each cycle around the dispatch of a
  // secret job, first with every other core halted and then, on a build with
  // more cores, with the others free. The key manager waits 200 cycles before
  // the first word, so the job stays staged and the debug answers show which
  // core holds it.
  task halt_trial(string part, int unsigned offset, bit others_free, output bit okay, output int performed_at);
    bit [31:0] value;
    int resp;
    int refusing = 0;
    longint unsigned doorbell;
    longint unsigned performed;
    longint unsigned start;
    slx_tb_key_plan plan = secret_job($sformatf("halt %s %0d", part, offset));
    plan.latency = 200;
    halt_core(0, 0);
    env.submit(0, plan.job);
    doorbell = lite.write_cycle;
    cycles(offset);
    lite.write(REG_DBG_CTRL, 32'h1, resp);
    performed = lite.write_cycle + 2;
    performed_at = int'(performed - doorbell);
    okay = resp == RESP_OKAY;
    if (resp != RESP_OKAY && resp != RESP_SLVERR)
      slx_tb_error($sformatf("halt %s %0d: DBG_CTRL write answered %0d", part, offset, resp));

    if (okay && !others_free) begin
      // the job waits for the halt to be cleared
      cycles(300);
      if (plan.request != null)
        slx_tb_error($sformatf(
                     "halt %s %0d: key request at %0d after the halt performed at %0d",
                     part,
                     offset,
                     plan.request.raised - doorbell,
                     performed_at
                     ));
      lite.read(REG_DBG_CTRL, value, resp);
      if (resp != RESP_OKAY || !value[0] || value[5:4] != 0)
        slx_tb_error($sformatf("halt %s %0d: DBG_CTRL answered %0d with %h", part, offset, resp, value));
      lite.read(REG_DBG_STATUS, value, resp);
      if (resp != RESP_OKAY || !value[1])
        slx_tb_error($sformatf("halt %s %0d: DBG_STATUS of core 0 answered %0d with %h", part, offset, resp, value));
    end else if (okay) begin
      // another core takes the job, and exactly that core refuses debug
      start = slx_tb_cycle;
      while (plan.request == null && slx_tb_cycle - start < 2000) cycles(1);
      if (plan.request == null) begin
        slx_tb_error($sformatf("halt %s %0d: the job was not dispatched to a free core", part, offset));
      end else begin
        lite.read(REG_DBG_STATUS, value, resp);
        if (resp != RESP_OKAY || !value[1])
          slx_tb_error($sformatf("halt %s %0d: DBG_STATUS of core 0 answered %0d with %h", part, offset, resp, value));
        for (int unsigned core = 1; core < env.num_cores; core++) begin
          lite.write(REG_DBG_CTRL, core << 4, resp);
          if (resp == RESP_SLVERR) refusing++;
        end
        if (refusing != 1)
          slx_tb_error($sformatf(
                       "halt %s %0d: %0d other cores refuse debug beside one secret job", part, offset, refusing));
        lite.write(REG_DBG_CTRL, 32'h1, resp);
        if (resp != RESP_OKAY)
          slx_tb_error($sformatf("halt %s %0d: second halt of core 0 answered %0d", part, offset, resp));
      end
    end else begin
      // core 0 holds the job, so its window refuses until the job is cleared
      wait_request(plan, 2000);
      lite.read(REG_DBG_STATUS, value, resp);
      if (resp != RESP_SLVERR)
        slx_tb_error($sformatf("halt %s %0d: DBG_STATUS of core 0 answered %0d after a refused halt", part, offset, resp
                     ));
      lite.read(REG_DBG_CTRL, value, resp);
      if (resp != RESP_SLVERR)
        slx_tb_error($sformatf(
                     "halt %s %0d: DBG_CTRL read of core 0 answered %0d after a refused halt", part, offset, resp));
    end

    // a refused halt left no halt bit, and a write waits until core 0 is clear again
    if (okay) halt_core(0, 0);
    env.wait_all(100000);
    cycles(100);
    lite.read(REG_DBG_CTRL, value, resp);
    if (resp != RESP_OKAY || value[0])
      slx_tb_error($sformatf("halt %s %0d: DBG_CTRL of core 0 reads %h (%0d) after the job", part, offset, value, resp
                   ));
  endtask

  task halt_sweep(string part, bit others_free, int unsigned span);
    int unsigned first = span > 24 ? span - 24 : 0;
    int unsigned okay_count = 0;
    int unsigned refused_count = 0;
    int last_okay = -1;
    int first_refused = -1;
    halt_others(!others_free);
    for (int unsigned offset = first; offset <= span + 2; offset++) begin
      bit okay;
      int performed_at;
      halt_trial(part, offset, others_free, okay, performed_at);
      if (okay) begin
        okay_count++;
        if (performed_at > last_okay) last_okay = performed_at;
      end else begin
        refused_count++;
        if (first_refused < 0 || performed_at < first_refused) first_refused = performed_at;
      end
    end
    halt_others(0);
    slx_tb_note($sformatf(
                "key_halt_cycle %s: %0d halts taken, latest performed at +%0d, %0d refused, earliest at +%0d, key request at +%0d",
                part,
                okay_count,
                last_okay,
                refused_count,
                first_refused,
                span
                ));
    if (!others_free && (okay_count == 0 || refused_count == 0))
      slx_tb_error($sformatf("key_halt_cycle %s: the sweep did not reach both outcomes", part));
    if (others_free && okay_count == 0) slx_tb_error($sformatf("key_halt_cycle %s: no halt was taken", part));
  endtask

  task test_key_halt_cycle();
    int unsigned span;
    longint unsigned doorbell;
    slx_tb_key_plan plan;
    mem.set_latency(20, 20);
    mem.set_stalls(0);
    key.set_latency(5, 5);
    key.set_stalls(0);
    lite.max_delay = 0;
    ctl.debug_en   = 1'b1;
    wait_ready();
    env.setup(0);

    // cycles from the doorbell to the key request
    halt_others(1);
    halt_core(0, 0);
    plan = secret_job("calibration");
    plan.latency = 200;
    env.submit(0, plan.job);
    doorbell = lite.write_cycle;
    wait_request(plan);
    span = plan.request == null ? 60 : plan.request.raised - doorbell;
    env.wait_all(100000);
    halt_others(0);

    halt_sweep("others halted", 0, span);
    if (env.num_cores > 1) halt_sweep("others free", 1, span);
    else slx_tb_note("key_halt_cycle: one core, so the part with free cores is skipped");
    env.finish();
  endtask

  // KEY RESULT STREAM STALLED ON ANOTHER CONTEXT WHILE A CONTEXT ABORTS
  // Part one holds one packet of ctx 1 after its first word. Ctx 0 runs
  // public jobs beside a secret job that waits for its words and is aborted,
  // and ctx 2 runs public jobs. Part two holds two packets of ctx 1 that were
  // both produced on core 0, so both of its result slots wait on the stream,
  // and a public job of ctx 0 on that core waits for a slot when the abort
  // comes. The stream is held until the abort has ended and the public
  // records are out, or for the bound.
  task hold_stream(slx_tb_key_plan plan);
    longint unsigned start;
    wait_sent(plan, total_words(plan));
    key.hold_armed = 1;
    start = slx_tb_cycle;
    while (!key.out_hold && slx_tb_cycle - start < 100000) cycles(1);
    if (!key.out_hold) slx_tb_error($sformatf("%s: no result word to hold", plan.job.describe()));
  endtask

  function bit recorded(slx_tb_job jobs[$]);
    foreach (jobs[i]) if (jobs[i].record_cycle == 0) return 0;
    return 1;
  endfunction

  task stalled_abort(string part, slx_tb_key_plan held[$], slx_tb_job others[$], bit others_must_finish);
    bit ended;
    longint unsigned released;
    int unsigned limit = abort_timeout();
    int unsigned out_before_release = 0;

    abort_start(0, part);
    abort_wait(limit, ended);
    if (others_must_finish) while (!recorded(others) && slx_tb_cycle - spans[$].start < limit) cycles(10);
    else cycles(1000);
    foreach (others[i]) if (others[i].record_cycle != 0) out_before_release++;
    if (!key.out_hold) slx_tb_error($sformatf("%s: the stream was released during the abort", part));
    if (!ended) slx_tb_error($sformatf("%s: the abort did not end while the stream was held", part));
    if (others_must_finish && !recorded(others))
      slx_tb_error($sformatf("%s: public records of ctx 2 waited for the held stream", part));
    foreach (held[i])
      if (held[i].job.record_cycle != 0)
        slx_tb_error($sformatf("%s: record posted before its own result packet", held[i].job.describe()));
    released = slx_tb_cycle;
    key.out_hold = 0;
    if (!ended) abort_wait(400000, ended);
    env.wait_all(100000);
    wait_quiet();
    cycles(20);
    foreach (held[i])
      if (held[i].request != null && held[i].job.record_cycle <= held[i].request.last_out)
        slx_tb_error($sformatf(
                     "%s: record at %0d, its result packet ended at %0d",
                     held[i].job.describe(),
                     held[i].job.record_cycle,
                     held[i].request.last_out
                     ));
    slx_tb_note($sformatf(
                "%s: abort ended at +%0d, stream released at +%0d with %0d of %0d ctx 2 records out",
                part,
                spans[$].ended == 0 ? -1 : int'(spans[$].ended - spans[$].start),
                released - spans[$].start,
                out_before_release,
                others.size()
                ));
  endtask

  task test_key_abort_held();
    slx_tb_key_plan held[$];
    slx_tb_key_plan waiting;
    slx_tb_job public_jobs[$];
    slx_tb_job stuck;
    if (env.num_ctx < 3) begin
      slx_tb_error("key_abort_held needs three contexts");
      return;
    end
    mem.set_latency(latency / 2, latency);
    mem.set_stalls(10);
    key.set_latency(5, 20);
    key.set_stalls(10);
    key.out_stall = 0;
    ctl.debug_en  = 1'b1;
    wait_ready();
    for (int unsigned c = 0; c < 3; c++) env.setup(c);

    // ONE PACKET HELD
    held.push_back(secret_job("held, ctx 1"));
    env.submit(1, held[0].job);
    hold_stream(held[0]);
    cycles(20);
    waiting = secret_job("waiting for words, ctx 0", KEY_SILENT);
    expect_aborted(waiting);
    env.submit(0, waiting.job, 0);
    for (int unsigned i = 0; i < 3; i++) begin
      slx_tb_job job = pick(0, "public, ctx 0");
      job.may_abort = 1;
      job.may_skip  = 1;
      env.submit(0, job, 0);
    end
    env.ctx[0].ring();
    wait_request(waiting);
    for (int unsigned i = 0; i < 4; i++) begin
      public_jobs.push_back(pick(0, "public, ctx 2"));
      env.submit(2, public_jobs[i], 0);
    end
    env.ctx[2].ring();
    cycles(50);
    stalled_abort("key_abort_held one packet", held, public_jobs, 1);

    // BOTH RESULT SLOTS OF CORE 0 HELD
    halt_others(1);
    held.delete();
    public_jobs.delete();
    held.push_back(secret_job("held first, ctx 1"));
    held.push_back(secret_job("held second, ctx 1"));
    env.submit(1, held[0].job, 0);
    env.submit(1, held[1].job, 0);
    env.ctx[1].ring();
    hold_stream(held[0]);
    wait_sent(held[1], total_words(held[1]));
    cycles(600);
    stuck = pick(0, "waits for a result slot, ctx 0");
    stuck.may_abort = 1;
    waiting = secret_job("waiting for words behind it, ctx 0", KEY_SILENT);
    expect_aborted(waiting);
    waiting.optional = 1;
    waiting.job.may_skip = 1;
    env.submit(0, stuck, 0);
    env.submit(0, waiting.job, 0);
    env.ctx[0].ring();
    wait_until_staged(stuck);
    cycles(600);
    halt_others(0);
    for (int unsigned i = 0; i < 4; i++) begin
      public_jobs.push_back(pick(0, "public beside the held slots, ctx 2"));
      env.submit(2, public_jobs[i], 0);
    end
    env.ctx[2].ring();
    cycles(50);
    stalled_abort("key_abort_held both slots", held, public_jobs, 0);
    slx_tb_note($sformatf("key_abort_held: job waiting for a result slot ended with status %h", stuck.seen_status));

    // every context goes on
    for (int unsigned c = 0; c < 3; c++) begin
      env.submit(c, secret_job("after the aborts").job);
      env.submit(c, pick(0, "after the aborts"));
    end
    env.finish();
  endtask

  // STALE WORD AGAINST A REQUEST THAT NEEDS ITS ID
  // The result stream is held while secret jobs of ctx 0 that get no key
  // words are aborted, so their ABORTED packets keep their IDs until every ID
  // is held. Each round then queues a served job, which waits for an ID, and
  // lets exactly one packet go with a stale word of its ID in its final cycle.
  // The waiting job must take that ID, and not in the cycle after the word.
  task release_packet(output slx_tb_key_request freed);
    longint unsigned start = slx_tb_cycle;
    freed = null;
    while (!key.vif.out_valid && slx_tb_cycle - start < 2000) cycles(1);
    if (!key.vif.out_valid) begin
      slx_tb_error("key_stale_reuse: no result word waits on the held stream");
      return;
    end
    freed = key.open[key.vif.out_id];
    if (freed == null) begin
      slx_tb_error($sformatf("key_stale_reuse: result word with ID %0d, which has no open request", key.vif.out_id));
      return;
    end
    freed.plan.stale = 1;
    while (!freed.closed && slx_tb_cycle - start < 4000) begin
      key.hold_armed = 1;
      key.out_hold   = 0;
      cycles(1);
      while (!key.out_hold && slx_tb_cycle - start < 4000) cycles(1);
    end
    if (!freed.closed) slx_tb_error($sformatf("key_stale_reuse: packet of ID %0d not taken", freed.id));
  endtask

  task test_key_stale_reuse();
    int unsigned ids = 16;  // every value of key_req_id_o
    int unsigned slots = 2 * env.num_cores;
    int unsigned rounds = env.credit_jobs;
    int unsigned fills = 0;
    int unsigned starved = 0;
    int unsigned sole = 0;  // rounds in which the freed ID was the only free one
    int unsigned longest = 0;
    int unsigned latest = 0;
    mem.set_latency(8, 8);
    mem.set_stalls(0);
    key.set_latency(2, 10);
    key.set_stalls(0);
    key.check_reissue = 1;
    wait_ready();
    env.setup(0);
    key.out_hold = 1;

    // FILL
    while (key.open_count() < ids && fills < ids) begin
      slx_tb_key_plan silent[$];
      longint unsigned start;
      bit ended;
      fills++;
      for (int unsigned i = 0; i < slots; i++) begin
        slx_tb_key_plan plan = secret_job($sformatf("key_stale_reuse fill %0d.%0d", fills, i), KEY_SILENT);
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
      slx_tb_note($sformatf("key_stale_reuse fill %0d: %0d IDs held", fills, key.open_count()));
      abort_start(0, $sformatf("key_stale_reuse fill %0d", fills));
      abort_wait(abort_timeout(), ended);
      if (!ended) break;
    end
    if (key.open_count() < ids)
      slx_tb_error($sformatf("key_stale_reuse: %0d of %0d IDs held after %0d aborts", key.open_count(), ids, fills));

    // RELEASE ONE PACKET PER ROUND
    for (int unsigned round = 0; round < rounds; round++) begin
      slx_tb_key_plan plan = secret_job($sformatf("key_stale_reuse %0d", round));
      slx_tb_key_request freed;
      int unsigned held;
      int unsigned shown;
      int gap;
      env.submit(0, plan.job);
      cycles(300);
      if (plan.request != null) begin
        slx_tb_error($sformatf("%s: key request with %0d IDs held", plan.job.describe(), key.open_count() - 1));
        continue;
      end
      starved++;
      shown = key.stale_sent;
      release_packet(freed);
      if (freed == null) break;
      held = key.open_count();
      wait_request(plan, 2000);
      if (plan.request == null) continue;
      if (key.stale_sent == shown) begin
        slx_tb_error($sformatf("key_stale_reuse %0d: no stale word in the final cycle of ID %0d", round, freed.id));
        continue;
      end
      gap = int'(plan.request.raised - key.stale_taken_at);
      if (key.stale_taken_edges > longest) longest = key.stale_taken_edges;
      if (gap > latest) latest = gap;
      slx_tb_note($sformatf(
                  "key_stale_reuse %0d: ID %0d freed at %0d, stale word taken at %0d after %0d edges, request with ID %0d at %0d",
                  round,
                  freed.id,
                  freed.last_out,
                  key.stale_taken_at,
                  key.stale_taken_edges,
                  plan.request.id,
                  plan.request.raised
                  ));
      if (held == ids - 1) sole++;
      if (held == ids - 1 && plan.request.id != freed.id)
        slx_tb_error($sformatf(
                     "%s: request took ID %0d while ID %0d was the only free one",
                     plan.job.describe(),
                     plan.request.id,
                     freed.id
                     ));
      if (plan.request.id == freed.id && gap < 2)
        slx_tb_error($sformatf(
                     "%s: request with ID %0d %0d cycles after its stale word was taken", plan.job.describe(), freed.id, gap
                     ));
    end

    key.out_hold = 0;
    env.wait_all(100000);
    wait_quiet();
    cycles(20);
    expect_dropped("key_stale_reuse");
    slx_tb_note($sformatf(
                "key_stale_reuse: %0d aborts to hold every ID, %0d of %0d rounds with a job waiting for an ID, %0d with one ID free, stale words on the stream for at most %0d edges, requests up to %0d cycles after",
                fills,
                starved,
                rounds,
                sole,
                longest,
                latest
                ));
    if (starved == 0) slx_tb_error("key_stale_reuse: no job waited for an ID");
    env.finish();
  endtask

endclass
