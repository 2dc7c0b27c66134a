// Top-level tests of aborts beside other contexts, halted cores and the key port, and of the fetch weights

class slx_tb_abort_tests extends slx_tb_key_tests;

  typedef struct {
    string name;
    int unsigned ctx;
    longint unsigned start;  // edge at which the abort write was accepted
    longint unsigned last_aborting;  // edge of the last read that returned ABORTING
    longint unsigned ended;  // edge of the first read that did not, zero if none did
  } abort_span_t;

  abort_span_t spans[$];
  int unsigned latency = 32;  // memory latency bound the tests set

  function new(slx_tb_env env, virtual slx_tb_ctl_if ctl, int unsigned seed);
    super.new(env, ctl, seed);
  endfunction

  task run(string name);
    case (name)
      "abort_blocked": test_abort_blocked();
      "abort_key": test_abort_key();
      "abort_halted": test_abort_halted();
      "abort_flood": test_abort_flood();
      "abort_error": test_abort_error();
      "weights": test_weights();
      default: slx_tb_error($sformatf("unknown abort test %s", name));
    endcase
    check_spans();
    if (name != "weights") key.finish();
  endtask

  // VECTORS
  // Long jobs are constant-time at the build width. Short jobs are fast with
  // operands below 2^17, and the secret jobs are fast with wider operands.
  function bit short_vector(slx_tb_job job);
    return !job.ct && job.a < 'h2_0000 && job.b < 'h2_0000;
  endfunction

  function slx_tb_job pick(bit long_job, string name);
    slx_tb_job job;
    foreach (env.vectors[i])
    if (long_job ? env.vectors[i].ct : short_vector(env.vectors[i])) begin
      job = env.vectors[i];
      env.vectors.delete(i);
      job.name = name;
      env.place(job);
      return job;
    end
    slx_tb_error($sformatf("no %s vector left for %s", long_job ? "long" : "short", name));
    return dummy(name);
  endfunction

  function slx_tb_key_plan secret_job(string name, slx_tb_key_mode_e mode = KEY_SERVE, int unsigned at = 0,
                                      int unsigned late = 0);
    foreach (env.vectors[i])
    if (!env.vectors[i].ct && !short_vector(env.vectors[i])) begin
      slx_tb_job job = env.vectors[i];
      env.vectors.delete(i);
      env.vectors.push_front(job);
      break;
    end
    return secret(name, mode, at, late);
  endfunction

  function void expect_aborted_job(slx_tb_job job, bit operands_read);
    job.expect_rejected(ST_ABORTED);
    job.no_access = !operands_read;
  endfunction

  // BUS OBSERVATION
  function int unsigned beats_read(bit [63:0] low, int unsigned bytes, int unsigned from);
    int unsigned count = 0;
    for (int unsigned i = from; i < mem.log.size(); i++)
    if (mem.log[i].kind == ACC_R && mem.log[i].addr >= low && mem.log[i].addr < low + bytes) count++;
    return count;
  endfunction

  function bit fetched(slx_tb_job job);
    slx_tb_ctx context_model = env.ctx[job.ctx];
    bit [63:0] slot = context_model.sq_base + 64 * (job.index % context_model.sq_size());
    return beats_read(slot, 64, job.log_start) == 4;
  endfunction

  function bit staged(slx_tb_job job);
    int unsigned beats = job.operand_bytes() / 16;
    return beats_read(
        job.a_addr, job.operand_bytes(), job.log_start
    ) == beats && beats_read(
        job.b_addr, job.operand_bytes(), job.log_start
    ) == beats;
  endfunction

  // Edge of the first result write address of the job, zero before it.
  function longint unsigned result_cycle(slx_tb_job job);
    for (int unsigned i = job.log_start; i < mem.log.size(); i++)
    if (mem.log[i].kind == ACC_AW && mem.log[i].addr >= job.res_addr &&
        mem.log[i].addr < job.res_addr + job.result_bytes())
      return mem.log[i].cycle;
    return 0;
  endfunction

  function bit result_started(slx_tb_job job);
    return result_cycle(job) != 0;
  endfunction

  // Write bursts not yet answered that belong to the given jobs or to the context's completion ring.
  function int unsigned writes_open(int unsigned c, slx_tb_job jobs[$]);
    int unsigned count = 0;
    bit [63:0] ring_low = env.ctx[c].cq_base;
    bit [63:0] ring_high = ring_low + 16 * env.ctx[c].cq_size();
    foreach (mem.b_q[i]) begin
      bit mine = mem.b_q[i].addr >= ring_low && mem.b_q[i].addr < ring_high;
      foreach (jobs[j])
      if (mem.b_q[i].addr >= jobs[j].res_addr && mem.b_q[i].addr < jobs[j].res_addr + jobs[j].result_bytes()) mine = 1;
      if (mine) count++;
    end
    foreach (mem.aw_q[i]) begin
      bit mine = mem.aw_q[i].addr >= ring_low && mem.aw_q[i].addr < ring_high;
      foreach (jobs[j])
      if (mem.aw_q[i].addr >= jobs[j].res_addr && mem.aw_q[i].addr < jobs[j].res_addr + jobs[j].result_bytes())
        mine = 1;
      if (mine) count++;
    end
    return count;
  endfunction

  task wait_until_fetched(slx_tb_job job, int unsigned timeout = 100000);
    longint unsigned start = slx_tb_cycle;
    while (!fetched(
        job
    )) begin
      if (slx_tb_cycle - start > timeout) begin
        slx_tb_error($sformatf("%s: descriptor not read after %0d cycles", job.describe(), timeout));
        return;
      end
      cycles(2);
    end
  endtask

  task wait_until_staged(slx_tb_job job, int unsigned timeout = 100000);
    longint unsigned start = slx_tb_cycle;
    while (!staged(
        job
    )) begin
      if (slx_tb_cycle - start > timeout) begin
        slx_tb_error($sformatf("%s: operands not read after %0d cycles", job.describe(), timeout));
        return;
      end
      cycles(2);
    end
  endtask

  // ABORT BOUND
  function int unsigned bound_k();
    return slx_tb_bound_k(env.build_width, env.num_cores, env.num_ctx, env.credit_jobs);
  endfunction

  function int unsigned bound_c();
    return slx_tb_bound_c(env.build_width, env.num_cores, env.num_ctx, env.credit_jobs);
  endfunction

  // A wait gives up just past the bound of the latency seen so far, so that a
  // test goes on after an abort that hangs. The bound itself is checked at the end.
  function int unsigned abort_timeout();
    return bound_c() + bound_k() * (mem.worst_latency + 8);
  endfunction

  // Writes CTX_CTRL.abort and polls CTX_STATUS back to back until the context leaves ABORTING.
  task abort_start(int unsigned c, string name);
    abort_span_t span;
    key.aborting = 1;
    lite.write_ok(env.ctx[c].addr(REG_CTX_CTRL), 32'h0000_0103);
    span.name = name;
    span.ctx = c;
    span.start = lite.write_cycle;
    span.last_aborting = 0;
    span.ended = 0;
    spans.push_back(span);
  endtask

  // Waits for the span given by index, the latest when it is negative.
  task abort_wait(int unsigned timeout, output bit ended, input int index = -1);
    int unsigned last = index < 0 ? spans.size() - 1 : index;
    int unsigned saved = lite.max_delay;
    bit [31:0] value;
    ended = 0;
    lite.max_delay = 0;
    forever begin
      lite.read_ok(env.ctx[spans[last].ctx].addr(REG_CTX_STATUS), value);
      if (value[1:0] != CTX_ABORTING) begin
        spans[last].ended = lite.read_cycle;
        ended = 1;
        break;
      end
      spans[last].last_aborting = lite.read_cycle;
      if (slx_tb_cycle - spans[last].start > timeout) break;
    end
    lite.max_delay = saved;
    if (!ended) begin
      slx_tb_note(
          $sformatf(
          "%s: ctx %0d still ABORTING %0d cycles after the abort write", spans[last].name, spans[last].ctx, timeout));
      return;
    end
    if (value[1:0] != CTX_ACTIVE)
      slx_tb_error($sformatf("%s: ctx %0d in state %0d after ABORTING", spans[last].name, spans[last].ctx, value[1:0]));
    if (!value[2] || value[31:16] != 0)
      slx_tb_error($sformatf(
                   "%s: ctx %0d left ABORTING with %0d jobs without a record (status %h)",
                   spans[last].name,
                   spans[last].ctx,
                   value[31:16],
                   value
                   ));
    lite.read_ok(env.ctx[spans[last].ctx].addr(REG_CTX_CTRL), value);
    if (value[1]) slx_tb_error($sformatf("%s: CTX_CTRL.abort reads 1 after ABORTING", spans[last].name));
    key.aborting = 0;
  endtask

  task abort_measured(int unsigned c, string name);
    bit ended;
    abort_start(c, name);
    abort_wait(abort_timeout(), ended);
    if (!ended) abort_wait(400000, ended);
  endtask

  // The latency is the largest of the whole run, so the bound is checked at the end.
  function void check_spans();
    int unsigned l = mem.worst_latency;
    longint unsigned bound = bound_c() + bound_k() * l;
    foreach (spans[i]) begin
      longint unsigned finish = spans[i].ended != 0 ? spans[i].ended : slx_tb_cycle;
      slx_tb_note($sformatf(
                  "%s: abort ended %0d cycles after its write, bound %0d (C %0d, k %0d, L %0d)",
                  spans[i].name,
                  spans[i].ended == 0 ? -1 : int'(spans[i].ended - spans[i].start),
                  bound,
                  bound_c(),
                  bound_k(),
                  l
                  ));
      $display("SLX_ABORT %s W %0d cores %0d contexts %0d cycles %0d bound %0d", spans[i].name, env.build_width,
               env.num_cores, env.num_ctx, spans[i].ended == 0 ? -1 : int'(spans[i].ended - spans[i].start), bound);
      if (spans[i].ended == 0 || spans[i].last_aborting > spans[i].start + bound)
        slx_tb_error($sformatf(
                     "%s: ctx %0d read ABORTING %0d cycles after the abort write, bound %0d",
                     spans[i].name,
                     spans[i].ctx,
                     spans[i].ended == 0 ? finish - spans[i].start : spans[i].last_aborting - spans[i].start,
                     bound
                     ));
    end
  endfunction

  // ABORT BEHIND ANOTHER CONTEXT'S RUNNING JOBS
  // Context 1 fills every core and staging slot with constant-time jobs of the
  // build width. Job 0 of context 0 is fetched behind them, then context 1
  // posts one short job per core. When the first long job ends, job 0 takes
  // its staging slot behind the next long job, the short jobs of context 1
  // fill the other free slots and one stays fetched ahead of job 1 of context
  // 0. The abort comes once job 0 is staged, job 1 fetched and a result or
  // record write of context 1 is in flight.
  task test_abort_blocked();
    int unsigned cores = env.num_cores;
    slx_tb_ctx ctx0 = env.ctx[0];
    slx_tb_ctx ctx1;
    slx_tb_job long_jobs[$];
    slx_tb_job short_jobs[$];
    slx_tb_job staged_job;
    slx_tb_job fetched_job;
    slx_tb_job restarted[$];
    int unsigned abort_log;
    int unsigned ahead = 0;
    int unsigned in_flight;
    longint unsigned all_staged;
    longint unsigned first_end;
    longint unsigned start;
    longint unsigned abort_cycle;
    longint unsigned behind_end = 0;
    bit running_at_abort[$];
    bit any_ended = 0;

    if (env.num_ctx < 2) begin
      slx_tb_error("abort_blocked needs two contexts");
      return;
    end
    if (cores > 3) slx_tb_error("abort_blocked: the fetch buffer holds four descriptors, so at most three cores");
    ctx1 = env.ctx[1];
    mem.set_latency(latency / 2, latency);
    mem.set_stalls(0);
    key.set_stalls(0);
    wait_ready();
    env.setup(0);
    env.setup(1);

    // every core and staging slot busy with long jobs
    for (int unsigned i = 0; i < 2 * cores; i++) begin
      slx_tb_job job = pick(1, "long, other context");
      long_jobs.push_back(job);
      env.submit(1, job, 0);
    end
    ctx1.ring();
    foreach (long_jobs[i]) wait_until_staged(long_jobs[i]);
    all_staged = slx_tb_cycle;

    // job 0 fetched, then one short job per core behind it
    staged_job = pick(0, "staged behind a long job");
    env.submit(0, staged_job);
    wait_until_fetched(staged_job);
    for (int unsigned i = 0; i < cores; i++) begin
      slx_tb_job job = pick(0, "short, other context");
      short_jobs.push_back(job);
      env.submit(1, job, 0);
    end
    ctx1.ring();
    foreach (short_jobs[i]) wait_until_fetched(short_jobs[i]);
    foreach (long_jobs[i]) if (result_started(long_jobs[i])) any_ended = 1;
    if (any_ended) slx_tb_error("abort_blocked: a long job ended before the fetch buffer was filled");

    // first long job ends, job 1 is fetched behind a short one
    start = slx_tb_cycle;
    while (!any_ended && slx_tb_cycle - start < 400000) begin
      foreach (long_jobs[i]) if (result_started(long_jobs[i])) any_ended = 1;
      cycles(1);
    end
    first_end   = slx_tb_cycle;
    fetched_job = pick(0, "fetched behind the other context");
    env.submit(0, fetched_job);
    wait_until_staged(staged_job);
    wait_until_fetched(fetched_job);
    start = slx_tb_cycle;
    while (writes_open(1, long_jobs) == 0 && slx_tb_cycle - start < 4 * latency) cycles(1);

    // state at the abort
    foreach (short_jobs[i]) if (fetched(short_jobs[i]) && !staged(short_jobs[i])) ahead++;
    in_flight = writes_open(1, long_jobs);
    slx_tb_note($sformatf(
                "abort_blocked: abort %0d cycles after the first long job ended, %0d short jobs of ctx 1 fetched and not staged, %0d of its write bursts open",
                slx_tb_cycle - first_end,
                ahead,
                in_flight
                ));
    if (ahead == 0) slx_tb_error("abort_blocked: no descriptor of ctx 1 waits ahead of the fetched job");
    if (in_flight == 0) slx_tb_error("abort_blocked: no result or record write of ctx 1 in flight at the abort");
    if (staged(fetched_job)) slx_tb_error("abort_blocked: the second job of ctx 0 was staged before the abort");

    expect_aborted_job(staged_job, 1);
    expect_aborted_job(fetched_job, 0);
    abort_log = mem.log.size();
    foreach (long_jobs[i]) running_at_abort.push_back(!result_started(long_jobs[i]));
    abort_measured(0, "abort_blocked");
    abort_cycle = spans[$].start;

    // restart with jobs that must each get one record
    for (int unsigned i = 0; i < 3; i++) begin
      slx_tb_job job = pick(0, "after the abort");
      restarted.push_back(job);
      env.submit(0, job, 0);
    end
    ctx0.ring();
    in_flight = 0;
    foreach (long_jobs[i]) if (long_jobs[i].record_cycle == 0 && staged(long_jobs[i])) in_flight++;
    slx_tb_note($sformatf("abort_blocked: ctx 0 restarted with %0d long jobs of ctx 1 without a record", in_flight));
    env.finish();

    // no aborted job ran
    if (mem.touched(
            staged_job.res_addr, staged_job.fill_bytes, abort_log
        ) || mem.touched(
            staged_job.a_addr, staged_job.operand_bytes(), abort_log
        ) || mem.touched(
            staged_job.b_addr, staged_job.operand_bytes(), abort_log
        ))
      slx_tb_error($sformatf("%s: buffers accessed after the abort", staged_job.describe()));
    if (mem.touched(
            fetched_job.a_addr, fetched_job.operand_bytes()
        ) || mem.touched(
            fetched_job.b_addr, fetched_job.operand_bytes()
        ) || mem.touched(
            fetched_job.res_addr, fetched_job.fill_bytes
        ))
      slx_tb_error($sformatf("%s: buffers accessed", fetched_job.describe()));
    foreach (restarted[i])
      if (restarted[i].seen_status != restarted[i].exp_status)
        slx_tb_error($sformatf("%s: status %h after the restart", restarted[i].describe(), restarted[i].seen_status));

    // The long jobs that end later than half a run after the abort started
    // when the first ones ended, and the first of them to end ran on the core
    // where job 0 was staged. Job 0 must not wait for it.
    foreach (long_jobs[i]) begin
      longint unsigned ended = result_cycle(long_jobs[i]);
      if (!running_at_abort[i] || ended < abort_cycle + (first_end - all_staged) / 2) continue;
      if (behind_end == 0 || ended < behind_end) behind_end = ended;
    end
    slx_tb_note($sformatf(
                "abort_blocked: abort at %0d, staged job's record at %0d, long job behind which it was staged ended at %0d",
                abort_cycle,
                staged_job.record_cycle,
                behind_end
                ));
    if (behind_end == 0) slx_tb_error("abort_blocked: no long job ran on through the abort");
    else if (staged_job.record_cycle > behind_end)
      slx_tb_error($sformatf("%s: ABORTED record waited for the long job of ctx 1 on its core", staged_job.describe()));
  endtask

  // ABORT AND THE KEY PORT
  task test_abort_key();
    slx_tb_key_plan paused;
    slx_tb_key_plan held;
    slx_tb_key_plan waiting;
    slx_tb_key_plan other_held;
    slx_tb_key_plan other;
    slx_tb_key_plan fresh[$];
    slx_tb_job plain_job;
    int unsigned total;
    int unsigned own_hold = 3000;  // edges from the abort write to the release
    bit ended;
    longint unsigned start;
    longint unsigned released;

    if (env.num_ctx < 2) begin
      slx_tb_error("abort_key needs two contexts");
      return;
    end
    mem.set_latency(latency / 2, latency);
    mem.set_stalls(10);
    key.set_latency(5, 20);
    key.set_stalls(10);
    key.out_stall = 0;
    wait_ready();
    env.setup(0);
    env.setup(1);

    // the key manager pauses halfway through the operand words
    paused = secret_job("paused", KEY_PARTIAL);
    total = total_words(paused);
    paused.at = total / 2;
    paused.late = total - total / 2;
    expect_aborted(paused);
    env.submit(0, paused.job);
    other = secret_job("other context");
    env.submit(1, other.job);
    wait_sent(paused, total / 2);
    cycles(40);
    abort_measured(0, "abort_key paused");
    env.wait_all(100000);
    wait_quiet(5000);
    cycles(20);
    expect_dropped("abort_key paused");

    // own packets held far past the abort, one started and one ABORTED behind it
    held = secret_job("result held");
    waiting = secret_job("waiting behind a held result", KEY_SILENT);
    expect_aborted(waiting);
    env.submit(0, held.job, 0);
    env.submit(0, waiting.job, 0);
    env.ctx[0].ring();
    wait_sent(held, total_words(held));
    wait_request(waiting);
    key.hold_armed = 1;
    start = slx_tb_cycle;
    while (!key.out_hold && slx_tb_cycle - start < 100000) cycles(1);
    if (!key.out_hold) slx_tb_error("abort_key: the held job sent no result word");
    cycles(20);
    abort_start(0, "abort_key own packets held");
    abort_wait(abort_timeout(), ended);
    if (!key.out_hold) slx_tb_error("abort_key: the own packet was released before the abort ended");
    if (!ended) slx_tb_error("abort_key: ctx 0 stayed ABORTING while its own packet was held");
    if (held.request == null || held.request.closed || waiting.request == null || waiting.request.closed)
      slx_tb_error("abort_key: an own packet ended before the abort");

    // new requests while both IDs wait for their packets
    if (ended) begin
      fresh.push_back(secret_job("issued beside the held packets"));
      env.submit(0, fresh[0].job);
      fresh.push_back(secret_job("other context, beside the held packets"));
      env.submit(1, fresh[1].job);
      foreach (fresh[i]) wait_request(fresh[i]);
      while (slx_tb_cycle - spans[$].start < own_hold) cycles(1);
    end
    released = slx_tb_cycle;
    key.out_hold = 0;
    if (!ended) abort_wait(400000, ended);
    env.wait_all(100000);
    wait_quiet(5000);
    foreach (fresh[i]) begin
      if (fresh[i].request == null || fresh[i].request.raised > released)
        slx_tb_error($sformatf("%s: no key request while the own packets were held", fresh[i].job.describe()));
      else if (fresh[i].job.record_cycle <= fresh[i].request.last_out)
        slx_tb_error($sformatf(
                     "%s: record at %0d, its result packet ended at %0d",
                     fresh[i].job.describe(),
                     fresh[i].job.record_cycle,
                     fresh[i].request.last_out
                     ));
    end
    slx_tb_note($sformatf(
                "abort_key: abort at %0d ended at %0d, held record at %0d, stream released at %0d, packets ended at %0d and %0d",
                spans[$].start,
                spans[$].ended,
                held.job.record_cycle,
                released,
                held.request == null ? 0 : held.request.last_out,
                waiting.request == null ? 0 : waiting.request.last_out
                ));

    // another context's held packet does not delay the abort
    other_held = secret_job("other context, result held");
    env.submit(1, other_held.job);
    waiting = secret_job("waiting beside a held result", KEY_SILENT);
    expect_aborted(waiting);
    env.submit(0, waiting.job);
    plain_job = pick(0, "behind the waiting job");
    plain_job.may_abort = 1;
    plain_job.may_skip = 1;
    env.submit(0, plain_job);
    wait_sent(other_held, total_words(other_held));
    wait_request(waiting);
    key.hold_armed = 1;
    start = slx_tb_cycle;
    while (!key.out_hold && slx_tb_cycle - start < 100000) cycles(1);
    cycles(20);
    abort_start(0, "abort_key other held");
    abort_wait(abort_timeout(), ended);
    if (!key.out_hold) slx_tb_error("abort_key: the other context's packet was released before the abort ended");
    key.out_hold = 0;
    if (!ended) abort_wait(400000, ended);
    env.wait_all(100000);
    wait_quiet(5000);
    cycles(20);
    expect_dropped("abort_key");

    // both contexts go on
    env.submit(0, secret_job("after the aborts").job);
    env.submit(1, secret_job("other context").job);
    env.finish();
  endtask

  // ABORT WITH THE CORES HALTED
  task test_abort_halted();
    int unsigned cores = env.num_cores;
    int unsigned used = contexts(4);
    slx_tb_key_plan blocked;
    slx_tb_job queued[$];
    bit [31:0] value;
    int resp;
    bit ended;

    if (env.num_ctx < 2) begin
      slx_tb_error("abort_halted needs two contexts");
      return;
    end
    mem.set_latency(latency / 2, latency);
    mem.set_stalls(10);
    key.set_latency(5, 20);
    key.set_stalls(10);
    ctl.debug_en = 1'b1;
    wait_ready();
    for (int unsigned c = 0; c < used; c++) env.setup(c);

    // every core halted, a secret job of ctx 1 at the head of the fetch order
    for (int unsigned core = 0; core < cores; core++) halt_core(core, 1);
    blocked = secret_job("secret at the head");
    env.submit(1, blocked.job);
    wait_until_fetched(blocked.job);
    for (int unsigned i = 0; i < 3; i++) begin
      slx_tb_job job = pick(0, "behind the halted cores");
      queued.push_back(job);
      env.submit(0, job, 0);
    end
    env.ctx[0].ring();
    foreach (queued[i]) wait_until_fetched(queued[i], 20000);
    foreach (queued[i]) expect_aborted_job(queued[i], 0);
    cycles(50);
    if (blocked.request != null) slx_tb_error("abort_halted: a secret job was staged with every core halted");

    // the abort ends with the halt still set
    abort_start(0, "abort_halted");
    abort_wait(abort_timeout(), ended);
    if (ended) begin
      lite.read(REG_DBG_CTRL, value, resp);
      if (resp != RESP_OKAY || !value[0] || value[5:4] != cores - 1)
        slx_tb_error($sformatf("abort_halted: DBG_CTRL answered %0d with %h after the abort", resp, value));
      while (env.ctx[0].pending.size() != 0 && slx_tb_cycle - spans[$].start < abort_timeout()) cycles(50);
      if (env.ctx[0].pending.size() != 0) slx_tb_error("abort_halted: records of ctx 0 missing while halted");
      if (blocked.request != null) slx_tb_error("abort_halted: the secret job was staged before the halt was released");
    end

    // the secret job runs once the halt is released
    for (int unsigned core = 0; core < cores; core++) halt_core(core, 0);
    if (!ended) abort_wait(400000, ended);
    env.wait_all(100000);

    // one core halted, every context completes on the others
    if (cores < 2) begin
      slx_tb_note("abort_halted: one core, so the part with one of two cores halted is skipped");
    end else begin
      halt_core(0, 1);
      for (int unsigned c = 0; c < used; c++) begin
        env.submit(c, secret_job("beside a halted core").job, 0);
        env.submit(c, pick(0, "beside a halted core"), 0);
        env.submit(c, pick(0, "beside a halted core"), 0);
      end
      for (int unsigned c = 0; c < used; c++) env.ctx[c].ring();
      env.wait_all(40000);
      lite.read(REG_DBG_CTRL, value, resp);
      if (resp != RESP_OKAY || !value[0] || value[5:4] != 0)
        slx_tb_error($sformatf("abort_halted: DBG_CTRL of core 0 answered %0d with %h", resp, value));
      halt_core(0, 0);
    end
    env.finish();
  endtask

  // FETCH SHARE OF THE WEIGHTS
  // Every context posts enough short jobs for a few rounds and rings in turn.
  // The check starts one round after the last doorbell and ends when the
  // first context has fetched all it posted.
  task test_weights();
    int unsigned contexts_used = env.num_ctx;
    int unsigned weight[$];
    int unsigned effective[$];
    int unsigned posted[$];
    int unsigned fetched_count[$];
    int unsigned fetch_order[$];  // context of each fetch, in AR order
    int unsigned total_weight = 0;
    int unsigned first;
    int unsigned last;
    int unsigned log_start;
    longint unsigned last_doorbell;
    int unsigned worst_excess = 0;
    int unsigned failures = 0;

    mem.set_latency(latency / 2, latency);
    mem.set_stalls(10);
    wait_ready();
    for (int unsigned c = 0; c < contexts_used; c++) begin
      weight.push_back((3 * c + 1) % 5);
      effective.push_back(weight[c] == 0 ? 1 : weight[c]);
      total_weight += effective[c];
    end
    for (int unsigned c = 0; c < contexts_used; c++) begin
      posted.push_back(3 * effective[c] + 8);
      fetched_count.push_back(0);
      env.setup(c, 5, 5, weight[c]);
    end
    log_start = mem.log.size();
    for (int unsigned c = 0; c < contexts_used; c++)
      for (int unsigned i = 0; i < posted[c]; i++) env.submit(c, pick(0, "backlog"), 0);
    lite.max_delay = 0;
    for (int unsigned c = 0; c < contexts_used; c++) env.ctx[c].ring();
    last_doorbell  = lite.write_cycle;
    lite.max_delay = 2;
    env.finish(1000000);

    // fetch order
    for (int unsigned i = log_start; i < mem.log.size(); i++) begin
      if (mem.log[i].kind != ACC_AR) continue;
      for (int unsigned c = 0; c < contexts_used; c++)
      if (mem.log[i].addr >= env.ctx[c].sq_base && mem.log[i].addr < env.ctx[c].sq_base + 64 * env.ctx[c].sq_size()) begin
        if (mem.log[i].cycle > last_doorbell) fetch_order.push_back(c);
        else fetched_count[c]++;
      end
    end

    // window in which every context had posted descriptors left
    first = total_weight;
    last  = first;
    foreach (fetch_order[i]) begin
      fetched_count[fetch_order[i]]++;
      last = i;
      if (fetched_count[fetch_order[i]] >= posted[fetch_order[i]]) break;
    end
    if (fetch_order.size() <= first || last < first + total_weight) begin
      slx_tb_error($sformatf(
                   "weights: window of %0d fetches after the first round is shorter than a round of %0d",
                   last < first ? 0 : last - first + 1,
                   total_weight
                   ));
      return;
    end

    // every stretch of the window
    for (int unsigned from = first; from <= last; from ++) begin
      int unsigned count[CtxMax];
      foreach (count[c]) count[c] = 0;
      for (int unsigned to = from; to <= last; to++) begin
        int unsigned length = to - from + 1;
        count[fetch_order[to]]++;
        for (int unsigned c = 0; c < contexts_used; c++) begin
          int share = int'(count[c] * total_weight) - int'(length * effective[c]);
          int unsigned excess = share < 0 ? -share : share;
          if (excess >= effective[c] * total_weight) begin
            if (failures < 5)
              slx_tb_error($sformatf(
                           "weights: ctx %0d (weight %0d of %0d) has %0d of the %0d fetches %0d..%0d",
                           c,
                           effective[c],
                           total_weight,
                           count[c],
                           length,
                           from,
                           to
                           ));
            failures++;
          end
          if (excess > worst_excess) worst_excess = excess;
        end
      end
    end
    slx_tb_note($sformatf(
                "weights: fetches %0d..%0d of %0d after the last doorbell checked, %0d stretches off the share, largest deviation %0d/%0d fetches",
                first,
                last,
                fetch_order.size(),
                failures,
                worst_excess,
                total_weight
                ));
  endtask

  `include "slx_tb_abort_flood.svh"
  `include "slx_tb_abort_error.svh"

endclass
