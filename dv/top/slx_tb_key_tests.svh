// Top-level tests of the key port and secret jobs

class slx_tb_key_tests extends slx_tb_tests;

  localparam bit [11:0] REG_DBG_SELECT = 12'h808;
  localparam bit [11:0] REG_DBG_DATA = 12'h80C;
  localparam int unsigned PLAIN_JOBS = 8;  // plain jobs at the end of every key vector set

  slx_tb_key key;
  slx_tb_job plain_vectors[$];
  bit [31:0] next_handle = 32'h4B00_0001;

  function new(slx_tb_env env, virtual slx_tb_ctl_if ctl, int unsigned seed);
    super.new(env, ctl, seed);
    key = env.key;
  endfunction

  task run(string name);
    while (plain_vectors.size() < PLAIN_JOBS && env.vectors.size() != 0)
      plain_vectors.push_front(env.vectors.pop_back());
    case (name)
      "key_basic": test_key_basic();
      "key_framing": test_key_framing();
      "key_dropped": test_key_dropped();
      "key_timeout": test_key_timeout();
      "key_abort": test_key_abort();
      "key_result_id": test_key_result_id();
      "key_reset_sweep": test_key_reset_sweep();
      "key_slverr": test_key_slverr();
      "key_ct": test_key_ct();
      "key_debug": test_key_debug();
      "key_stale": test_key_stale();
      "key_halt_race": test_key_halt_race();
      "key_withdraw": test_key_withdraw();
      "key_timeout_edge": test_key_timeout_edge();
      default: slx_tb_error($sformatf("unknown key test %s", name));
    endcase
    key.finish();
  endtask

  // JOBS
  function slx_tb_job next_vector(string name);
    slx_tb_job job;
    if (env.vectors.size() != 0) begin
      job = env.vectors.pop_front();
    end else begin
      slx_tb_error("secret vectors exhausted");
      job = new();
      void'(job.parse($sformatf("1 0 %0h 3 5 0 1 0 2 1 1 0 3 0 0", env.build_width)));
    end
    job.name = name;
    return job;
  endfunction

  function slx_tb_job plain(string name);
    slx_tb_job job;
    if (plain_vectors.size() == 0) begin
      slx_tb_error("plain vectors exhausted");
      return dummy(name);
    end
    job = plain_vectors.pop_front();
    job.name = name;
    env.place(job);
    return job;
  endfunction

  // A secret job whose buffer fields point at decoys that must never be touched.
  function slx_tb_key_plan secret(string name, slx_tb_key_mode_e mode = KEY_SERVE, int unsigned at = 0,
                                  int unsigned late = 0, bit [31:0] handle = 0);
    slx_tb_job   job = next_vector(name);
    int unsigned size = job.operand_bytes();
    job.a_addr = env.alloc(size);
    job.b_addr = env.alloc(size);
    for (int unsigned i = 0; i < size; i += 4) begin
      mem.poke_value(job.a_addr + i, rng.next32(), 4);
      mem.poke_value(job.b_addr + i, rng.next32(), 4);
    end
    job.fill_bytes = job.result_bytes() + 32;
    job.res_addr   = env.alloc(job.fill_bytes);
    job.fill_addr  = job.res_addr;
    mem.fill(job.res_addr, job.fill_bytes, 8'hC3);
    job.make_descriptor({rng.next32(), rng.next32()});
    job.control[5] = 1'b1;
    if (handle == 0) begin
      handle = next_handle;
      next_handle++;
    end
    job.key_handle = handle;
    job.expect_rejected(mode == KEY_SERVE ? ST_DONE : ST_KEY_ERROR);
    return key.expect_job(job, mode, at, late);
  endfunction

  // Ends the plan with ABORTED on the record and the result stream.
  function void expect_aborted(slx_tb_key_plan plan);
    plan.status = ST_ABORTED;
    plan.job.exp_status = ST_ABORTED;
  endfunction

  function int unsigned total_words(slx_tb_key_plan plan);
    return 2 * slx_tb_key::words_per_operand(plan.job);
  endfunction

  // WAITS
  task wait_request(slx_tb_key_plan plan, int unsigned timeout = 20000);
    longint unsigned start = slx_tb_cycle;
    while (plan.request == null) begin
      if (slx_tb_cycle - start > timeout) begin
        slx_tb_error($sformatf("%s: no key request after %0d cycles", plan.job.describe(), timeout));
        return;
      end
      cycles(1);
    end
  endtask

  // Waits until the key manager has sent count words of the plan's request.
  task wait_sent(slx_tb_key_plan plan, int unsigned count, int unsigned timeout = 20000);
    longint unsigned start = slx_tb_cycle;
    wait_request(plan, timeout);
    while (plan.request != null && plan.request.sent < count) begin
      if (slx_tb_cycle - start > timeout) begin
        slx_tb_error($sformatf(
                     "%s: %0d key words taken after %0d cycles", plan.job.describe(), plan.request.sent, timeout));
        return;
      end
      cycles(1);
    end
  endtask

  task wait_quiet(int unsigned timeout = 20000);
    longint unsigned start = slx_tb_cycle;
    while (!key.quiet()) begin
      if (slx_tb_cycle - start > timeout) begin
        slx_tb_error($sformatf("key port not quiet after %0d cycles", timeout));
        return;
      end
      cycles(10);
    end
  endtask

  task abort_context(int unsigned c, int unsigned timeout = 20000);
    bit [31:0] value;
    longint unsigned start;
    key.aborting = 1;
    lite.write_ok(env.ctx[c].addr(REG_CTX_CTRL), 32'h0000_0103);
    start = lite.write_cycle;
    forever begin
      lite.read_ok(env.ctx[c].addr(REG_CTX_CTRL), value);
      if (!value[1]) break;
      if (slx_tb_cycle - start > timeout) begin
        slx_tb_error($sformatf("ctx %0d abort not finished after %0d cycles", c, timeout));
        break;
      end
      cycles(4);
    end
    slx_tb_note($sformatf("ctx %0d abort took %0d cycles", c, slx_tb_cycle - start));
    cycles(10);
    key.aborting = 0;
  endtask

  task expect_dropped(string where);
    bit [31:0] value;
    int resp;
    lite.read(REG_KEY_DROPPED, value, resp);
    if (resp != RESP_OKAY) slx_tb_error($sformatf("%s: KEY_DROPPED read answered %0d", where, resp));
    else if (value != key.dropped)
      slx_tb_error($sformatf("%s: KEY_DROPPED reads %0d, %0d words were dropped", where, value, key.dropped));
  endtask

  // SECRET JOBS, ALL KINDS OF OPERANDS
  task test_key_basic();
    int unsigned used = contexts(2);
    slx_tb_job   job;
    wait_ready();
    for (int unsigned c = 0; c < used; c++) env.setup(c);
    for (int unsigned i = 0; env.vectors.size() != 0; i++) begin
      slx_tb_key_plan plan = secret("secret");

      // the buffer fields of a secret descriptor are ignored
      if (i % 5 == 2) begin
        plan.job.a_len = 0;
        plan.job.b_addr += 8;
        plan.job.res_len = 1;
      end
      env.submit(i % used, plan.job);
      if (i % 4 == 3 && plain_vectors.size() != 0) env.submit((i + 1) % used, plain("plain"));
    end
    while (plain_vectors.size() != 0) env.submit(0, plain("plain"));

    // a secret descriptor that fails its checks sends no request
    job = dummy("secret, bad opcode");
    job.control[5] = 1'b1;
    job.key_handle = next_handle++;
    void'(corrupt(job, "opcode3"));
    env.submit(0, job);
    env.finish();
  endtask

  // FRAMING, DESIGN REVIEW ROW 11
  task test_key_framing();
    int unsigned used = contexts(3);
    int unsigned total;
    slx_tb_key_plan plan;
    mem.set_latency(20, 60);
    key.set_latency(150, 250);
    wait_ready();
    for (int unsigned c = 0; c < used; c++) env.setup(c);
    for (int unsigned round = 0; round < 4; round++) begin
      slx_tb_key_plan round_plans[3];
      for (int unsigned k = 0; k < 3; k++) begin
        slx_tb_key_mode_e mode = KEY_SERVE;
        int unsigned at = 0;
        plan  = secret($sformatf("framing %0d%s", round, k == 0 ? "A" : k == 1 ? "B" : "C"));
        total = total_words(plan);
        case ({
          round[1:0], k[1:0]
        })
          4'b00_00: mode = KEY_NO_LAST;
          4'b01_01: begin
            mode = KEY_ERROR_ON;
            at   = total / 2;
          end
          4'b10_00: begin
            mode = KEY_EARLY_STOP;
            at   = total - 2;
          end
          4'b10_10: mode = KEY_EARLY_ON;
          4'b11_00: begin
            mode = KEY_ERROR_STOP;
            at   = total - 1;
          end
          default:  ;
        endcase
        plan.mode = mode;
        plan.at   = at;
        if (mode != KEY_SERVE) begin
          plan.status = ST_KEY_ERROR;
          plan.job.exp_status = ST_KEY_ERROR;
        end
        round_plans[k] = plan;
        env.submit(k % used, plan.job);
      end
      env.submit(round % used, plain("plain"));
      key.inject_unknown(2);
      env.wait_all(200000);
      slx_tb_note($sformatf(
                  "framing round %0d: A %s, B %s, C %s, ids %0d %0d %0d",
                  round,
                  round_plans[0].mode.name(),
                  round_plans[1].mode.name(),
                  round_plans[2].mode.name(),
                  round_plans[0].request == null ? -1 : int'(round_plans[0].request.id),
                  round_plans[1].request == null ? -1 : int'(round_plans[1].request.id),
                  round_plans[2].request == null ? -1 : int'(round_plans[2].request.id)
                  ));
    end
    env.finish();
    if (key.most_open < 2) slx_tb_error($sformatf("framing: at most %0d key requests open at once", key.most_open));
  endtask

  // KEY_DROPPED
  task test_key_dropped();
    slx_tb_key_plan plan;
    wait_ready();
    env.setup(0);
    expect_dropped("after reset");

    // unknown IDs on an idle port
    key.inject_unknown(3);
    wait_quiet();
    cycles(20);
    expect_dropped("unknown IDs");

    // words after a missing last, an error, an early last and a result packet
    env.submit(0, secret("missing last", KEY_NO_LAST).job);
    plan = secret("error, words go on", KEY_ERROR_ON, 0);
    env.submit(0, plan.job);
    plan = secret("early last, words go on", KEY_EARLY_ON, 0);
    env.submit(0, plan.job);
    env.submit(0, secret("late words", KEY_SERVE, 0, 2).job);
    env.submit(0, secret("served").job);
    key.inject_unknown(4);
    env.wait_all(200000);
    wait_quiet();
    cycles(20);
    expect_dropped("after the jobs");
    slx_tb_note($sformatf("key_dropped: %0d words dropped", key.dropped));
    env.finish();
  endtask

  // TIMEOUT, DESIGN REVIEW ROW 12
  task test_key_timeout();
    int unsigned timeout = 3000;
    int unsigned slots = 2 * env.num_cores;
    int unsigned other = env.num_ctx > 1 ? 1 : 0;
    slx_tb_key_plan plans[$];
    slx_tb_key_plan slow;
    longint unsigned latest = 0;
    mem.set_latency(20, 60);
    wait_ready();
    lite.write_ok(REG_KEY_TIMEOUT, timeout);
    lite.expect_read(REG_KEY_TIMEOUT, timeout);
    key.timeout = timeout;
    env.setup(0);
    if (other != 0) env.setup(other);

    // silent requests fill every staging slot, a partial one and a slow one follow
    for (int unsigned i = 0; i <= slots; i++) plans.push_back(secret("silent", KEY_SILENT, 0, 1));
    plans.push_back(secret("partial", KEY_PARTIAL, 1));
    slow = secret("slow");
    slow.latency = timeout / 2;
    plans.push_back(slow);
    foreach (plans[i]) env.submit(0, plans[i].job, 0);
    env.ctx[0].ring();
    if (other != 0) while (plain_vectors.size() != 0) env.submit(other, plain("other"));
    env.wait_all(40 * timeout);

    foreach (plans[i]) begin
      slx_tb_key_request request = plans[i].request;
      longint unsigned   open_for;
      if (request == null || !request.closed) begin
        slx_tb_error($sformatf("%s: no key request or result", plans[i].job.describe()));
        continue;
      end
      open_for = request.first_out - request.raised;
      if (plans[i].mode == KEY_SERVE) continue;
      if (open_for < timeout)
        slx_tb_error($sformatf(
                     "%s: KEY_ERROR after %0d cycles, KEY_TIMEOUT is %0d", plans[i].job.describe(), open_for, timeout));
      if (open_for > latest) latest = open_for;
    end
    slx_tb_note($sformatf("key_timeout: latest result %0d cycles after its request, KEY_TIMEOUT %0d", latest, timeout));
    if (latest > timeout + 2000) slx_tb_error("key_timeout: a timed-out request ended over 2,000 cycles late");

    // a request that the key manager never takes is withdrawn
    key.req_stall = 100;
    slow = secret("never taken", KEY_SILENT);
    slow.optional = 1;
    env.submit(0, slow.job);
    env.wait_all(10 * timeout);
    key.req_stall = 20;
    if (key.withdrawn == 0 || slow.request != null)
      slx_tb_error("key_timeout: a request that was never taken was not withdrawn");
    env.finish();
  endtask

  // ABORT, DESIGN REVIEW ROW 12 AND THE IN-CORE AND STAGED CASE
  task test_key_abort();
    int unsigned other = env.num_ctx > 1 ? 1 : 0;
    slx_tb_key_plan waiting[$];
    slx_tb_key_plan running[$];
    slx_tb_key_plan plan;
    longint unsigned abort_cycle;
    mem.set_latency(20, 40);
    key.set_latency(5, 20);
    key.set_stalls(10);
    wait_ready();
    env.setup(0);
    if (other != 0) env.setup(other);

    // jobs waiting on words
    waiting.push_back(secret("silent", KEY_SILENT, 0, 2));
    waiting.push_back(secret("partial", KEY_PARTIAL, 1, 1));
    waiting.push_back(secret("silent, maybe unstaged", KEY_SILENT));
    waiting[2].optional = 1;
    waiting[2].job.may_skip = 1;
    foreach (waiting[i]) begin
      expect_aborted(waiting[i]);
      env.submit(0, waiting[i].job, 0);
    end
    env.ctx[0].ring();
    if (other != 0) begin
      env.submit(other, secret("other context").job);
      env.submit(other, plain("other context"));
    end
    wait_sent(waiting[1], 1);
    wait_request(waiting[0]);
    cycles(100);
    abort_context(0);
    env.wait_all(100000);
    wait_quiet();

    // the context runs again
    env.submit(0, secret("after abort").job);
    env.wait_all(100000);

    // one job in a core and one staged
    for (int unsigned i = 0; i < 3; i++) begin
      plan = secret("in core or staged");
      plan.may_abort = 1;
      plan.optional = 1;
      plan.job.may_abort = 1;
      plan.job.may_skip = i == 2;
      plan.latency = 2;
      running.push_back(plan);
      env.submit(0, plan.job, 0);
    end
    key.set_stalls(0);
    env.ctx[0].ring();
    wait_sent(running[1], total_words(running[1]));
    abort_cycle = slx_tb_cycle;
    if (running[0].request != null && running[0].request.packet.size() != 0)
      slx_tb_error("key_abort: the first job ended before the second was staged");
    abort_context(0);
    env.wait_all(100000);
    foreach (running[i])
      slx_tb_note($sformatf("key_abort: %s status %h", running[i].job.describe(), running[i].job.seen_status));

    // the next secret job is correct
    key.set_stalls(10);
    env.submit(0, secret("after second abort").job);
    if (other != 0) env.submit(other, secret("other context").job);
    env.finish();
    slx_tb_note($sformatf("key_abort: second abort at %0d", abort_cycle));
  endtask

  // REQUEST WITHDRAWN BY AN ABORT
  task test_key_withdraw();
    int unsigned other = env.num_ctx > 1 ? 1 : 0;
    slx_tb_key_plan plan;
    longint unsigned start;
    int unsigned withdrawn = key.withdrawn;
    mem.set_latency(20, 40);
    wait_ready();
    env.setup(0);
    if (other != 0) env.setup(other);

    // the key manager holds ready low, so the request stays on the port
    key.req_stall = 100;
    plan = secret("withdrawn", KEY_SILENT);
    plan.optional = 1;
    expect_aborted(plan);
    env.submit(0, plan.job);
    if (other != 0) env.submit(other, plain("other context"));
    start = slx_tb_cycle;
    while (!key.vif.req_valid_q) begin
      if (slx_tb_cycle - start > 20000) begin
        slx_tb_error("key_withdraw: key_req_valid_o never rose");
        break;
      end
      cycles(1);
    end
    cycles(50);
    if (!key.vif.req_valid_q) slx_tb_error("key_withdraw: key_req_valid_o fell before the abort");
    abort_context(0);
    env.wait_all(100000);

    // no packet for a request that was never sent
    if (key.withdrawn != withdrawn + 1)
      slx_tb_error($sformatf("key_withdraw: %0d requests withdrawn, expected one", key.withdrawn - withdrawn));
    if (plan.request != null) slx_tb_error("key_withdraw: the withdrawn request was taken");
    if (plan.job.seen_status != ST_ABORTED)
      slx_tb_error($sformatf("key_withdraw: record status %h, expected ABORTED", plan.job.seen_status));
    wait_quiet();

    // the context and the port go on
    key.req_stall = 20;
    env.submit(0, secret("after withdrawal").job);
    if (other != 0) env.submit(other, secret("other context").job);
    env.finish();
  endtask

  // RESULT IDS, DESIGN REVIEW ROW 14
  task test_key_result_id();
    slx_tb_key_plan first;
    slx_tb_key_plan second;
    int unsigned other = env.num_ctx > 1 ? 1 : 0;
    if (other == 0) begin
      slx_tb_error("key_result_id needs two contexts");
      return;
    end
    wait_ready();
    env.setup(0);
    env.setup(1);

    // one handle, the second job aborted while the first waits for its words
    first = secret("shared handle");
    first.latency = 600;
    second = secret("shared handle, aborted", KEY_SILENT, 0, 0, first.job.key_handle);
    expect_aborted(second);
    env.submit(0, first.job);
    wait_request(first);
    env.submit(1, second.job);
    wait_request(second);
    if (first.request != null && second.request != null && first.request.id == second.request.id)
      slx_tb_error("key_result_id: two open requests share an ID");
    abort_context(1);
    env.wait_all(100000);

    // one handle, two jobs running at once
    first  = secret("shared handle, both run");
    second = secret("shared handle, both run", KEY_SERVE, 0, 0, first.job.key_handle);
    env.submit(0, first.job);
    env.submit(1, second.job);
    env.wait_all(100000);
    env.finish();
  endtask

  // RESET IN A SECRET JOB, DESIGN REVIEW ROW 6
  function int unsigned bit_length(slx_tb_big_t value);
    for (int i = $bits(value) - 1; i >= 0; i--) if (value[i]) return i + 1;
    return 0;
  endfunction

  // Reduction state at the first update of a job, as the debug window shows it.
  function slx_tb_big_t start_value(slx_tb_job job, int unsigned register_index);
    slx_tb_big_t a0 = (job.swap ? job.b : job.a) >> job.power;
    slx_tb_big_t b0 = (job.swap ? job.a : job.b) >> job.power;
    case (register_index)
      0: return a0;
      1: return b0;
      2, 5: return 1;
      6: return slx_tb_big_t'(bit_length(a0)) - slx_tb_big_t'(bit_length(b0));
      default: return 0;
    endcase
  endfunction

  // Halts every core before the first update of a plain job and reads its
  // whole state. Nothing of the secret job cut by reset may show.
  task read_after_reset();
    int unsigned used = contexts(env.num_cores);
    int unsigned words = (env.build_width + 4 + 31) / 32 + 1;
    int unsigned cores_read = 0;
    slx_tb_job jobs[$];
    int unsigned from = mem.log.size();
    longint unsigned submitted = slx_tb_cycle;
    bit staged = 0;
    bit [31:0] value;
    int resp;
    // A halted core takes no new job, so the cores are halted at the first
    // operand read of any of the jobs. Jobs not yet staged then wait for the
    // release, and the staged ones hold before their first update.
    for (int unsigned c = 0; c < used; c++) begin
      slx_tb_job job = plain("read after reset");
      jobs.push_back(job);
      env.setup(c);
      env.submit(c, job);
    end
    while (!staged && slx_tb_cycle - submitted < 20000) begin
      foreach (jobs[i]) begin
        int unsigned size = jobs[i].operand_bytes();
        if (mem.touched(jobs[i].a_addr, size, from) || mem.touched(jobs[i].b_addr, size, from)) staged = 1;
      end
      if (!staged) cycles(1);
    end
    if (!staged) slx_tb_error("reset sweep: no operand read after the reset");
    for (int unsigned core = 0; core < env.num_cores; core++) lite.write_ok(REG_DBG_CTRL, 32'h1 | core << 4);
    for (int unsigned core = 0; core < env.num_cores; core++) begin
      longint unsigned start = slx_tb_cycle;
      slx_tb_job job;
      lite.write_ok(REG_DBG_CTRL, 32'h1 | core << 4);
      do begin
        lite.read(REG_DBG_STATUS, value, resp);
        if (resp != RESP_OKAY) slx_tb_error($sformatf("reset sweep: DBG_STATUS of core %0d answered %0d", core, resp));
      end while (resp == RESP_OKAY && !value[0] && slx_tb_cycle - start < 4000);
      if (!value[0]) continue;
      lite.write_ok(REG_DBG_SELECT, 8);
      lite.read(REG_DBG_DATA, value, resp);
      if (resp != RESP_OKAY || value[3:0] >= used) begin
        slx_tb_error($sformatf("reset sweep: core %0d job register answered %0d (%h)", core, resp, value));
        continue;
      end
      job = jobs[value[3:0]];
      cores_read++;
      for (int unsigned register_index = 0; register_index < 16; register_index++)
      for (int unsigned word = 0; word < (register_index < 6 ? words : 2); word++) begin
        slx_tb_big_t expected = start_value(job, register_index);
        if (register_index == 8) continue;
        lite.write_ok(REG_DBG_SELECT, register_index | word << 8);
        lite.read(REG_DBG_DATA, value, resp);
        if (resp != RESP_OKAY || value != expected[32*word+:32]) begin
          slx_tb_error($sformatf(
                       "reset sweep: core %0d register %0d word %0d answered %0d with %h, expected %h",
                       core,
                       register_index,
                       word,
                       resp,
                       value,
                       expected[32*word+:32]
                       ));
          break;
        end
      end
    end
    for (int unsigned core = 0; core < env.num_cores; core++) lite.write_ok(REG_DBG_CTRL, core << 4);
    slx_tb_note($sformatf("reset sweep: state of %0d core(s) read after the reset", cores_read));
    if (cores_read == 0) slx_tb_error("reset sweep: no core halted for the readout");
    env.wait_all(100000);
  endtask

  task test_key_reset_sweep();
    int unsigned other = env.num_ctx > 1 ? 1 : 0;
    ctl.debug_en = 1'b1;
    mem.set_latency(20, 60);
    for (int unsigned round = 0; round < 2; round++) begin
      slx_tb_key_plan plan;
      wait_ready();
      env.consumer_on = 1;
      env.setup(0);
      if (other != 0) env.setup(other);
      plan = secret($sformatf("cut by reset %0d", round));
      plan.job.may_skip = 1;
      plan.optional = 1;
      env.submit(0, plan.job);
      if (other != 0) env.submit(other, plain("beside the secret job"));

      // round 0 cuts the operand stream, round 1 the reduction
      if (round == 0) begin
        key.in_gap = 60;
        wait_sent(plan, total_words(plan) / 2);
      end else begin
        key.in_gap = 0;
        wait_sent(plan, total_words(plan));
        cycles(20);
      end
      key.in_gap = 20;
      slx_tb_note($sformatf("reset sweep: reset after %0d key words", plan.request == null ? 0 : plan.request.sent));
      reset_engine(4 + rng.below(8));
      wait_ready();
      env.consumer_on = 1;
      read_after_reset();

      // the next secret job runs on a clean port
      env.submit(0, secret("after reset").job);
      env.wait_all(100000);
      reset_engine(4);
    end
    wait_ready();
    env.consumer_on = 1;
    env.setup(0);
    env.submit(0, secret("last").job);
    env.finish();
  endtask

  // SLVERR ON THE LAST OPERAND BEAT BESIDE A SECRET JOB
  task test_key_slverr();
    int unsigned other = env.num_ctx > 1 ? 1 : 0;
    if (other == 0) begin
      slx_tb_error("key_slverr needs two contexts");
      return;
    end
    mem.set_latency(10, 20);
    mem.set_stalls(10);
    key.set_latency(5, 10);
    key.set_stalls(0);
    wait_ready();
    env.setup(0);
    env.setup(1);
    for (int unsigned round = 0; round < 2; round++) begin
      slx_tb_key_plan plan = secret("secret beside the error");
      slx_tb_job job = plain("last beat error");
      bit [63:0] beat = (round == 0 ? job.b_addr : job.a_addr) + job.operand_bytes() - 16;
      longint unsigned error_cycle = 0;
      env.submit(1, plan.job);
      wait_sent(plan, total_words(plan));
      mem.add_error(1'b0, beat, beat + 16, RESP_SLVERR);
      job.expect_rejected(ST_READ_ERROR);
      job.no_access = 0;
      env.submit(0, job);
      env.wait_all(100000);
      foreach (mem.log[i])
      if (mem.log[i].kind == ACC_R && mem.log[i].addr == beat && mem.log[i].resp == RESP_SLVERR)
        error_cycle = mem.log[i].cycle;
      slx_tb_note($sformatf(
                  "key_slverr: error beat at %0d, secret result at %0d",
                  error_cycle,
                  plan.request == null ? 0 : plan.request.first_out
                  ));
      if (error_cycle == 0 || plan.request == null || error_cycle > plan.request.first_out)
        slx_tb_error("key_slverr: the error beat did not arrive while the secret job ran");
    end
    env.submit(0, plain("after the errors"));
    env.submit(1, secret("after the errors").job);
    env.finish();
  endtask

  // CONSTANT TIME ACROSS SECRET VALUES, DESIGN REVIEW ROW 5
  task test_key_ct();
    slx_tb_job first;
    slx_tb_access_t first_log[$];
    longint unsigned first_key[$];
    int unsigned groups = 0;
    mem.set_latency(40, 40);
    mem.set_stalls(0);
    key.set_stalls(0);
    lite.max_delay  = 0;
    env.consumer_on = 0;
    while (env.vectors.size() != 0) begin
      slx_tb_key_plan plan;
      slx_tb_access_t seen[$];
      longint unsigned events[$];
      longint unsigned doorbell;
      longint unsigned record = 0;
      int unsigned log_start;
      bit same = 1;
      bit timing_same = 1;

      // alone, from reset
      reset_engine(4);
      wait_ready();
      env.setup(0);
      plan = secret("constant-time secret");
      plan.latency = 30;
      cycles(50);
      log_start = mem.log.size();
      env.submit(0, plan.job);
      doorbell = lite.write_cycle;
      while (record == 0 && slx_tb_cycle - doorbell < 100000) begin
        for (int unsigned i = log_start; i < mem.log.size(); i++)
        if (mem.log[i].kind == ACC_B && mem.log[i].addr == env.ctx[0].cq_base) record = mem.log[i].cycle;
        cycles(1);
      end
      cycles(100);
      env.ctx[0].consume();
      if (record == 0 || plan.request == null || !plan.request.closed) begin
        slx_tb_error($sformatf("%s: no record or no key result", plan.job.describe()));
        continue;
      end
      for (int unsigned i = log_start; i < mem.log.size(); i++) begin
        slx_tb_access_t entry = mem.log[i];
        entry.cycle -= doorbell;
        seen.push_back(entry);
      end
      events.push_back(record - doorbell);
      events.push_back(plan.request.accepted - doorbell);
      foreach (plan.request.in_cycles[i]) events.push_back(plan.request.in_cycles[i] - doorbell);
      events.push_back(plan.request.first_out - doorbell);
      events.push_back(plan.request.last_out - doorbell);
      events.push_back(plan.request.packet.size());

      // compare with the first job of the same opcode and width
      if (first == null || first.opcode != plan.job.opcode || first.width != plan.job.width) begin
        if (first != null)
          slx_tb_note($sformatf("key_ct: op %0d w %0d, record at +%0d", first.opcode, first.width, first_key[0]));
        first = plan.job;
        first_log = seen;
        first_key = events;
        groups++;
        continue;
      end
      if (seen.size() != first_log.size()) same = 0;
      foreach (seen[i])
      if (same && (seen[i].cycle != first_log[i].cycle || seen[i].kind != first_log[i].kind ||
                   seen[i].addr != first_log[i].addr || seen[i].beats != first_log[i].beats))
        same = 0;
      foreach (events[i]) if (i < first_key.size() && events[i] != first_key[i]) timing_same = 0;
      if (events.size() != first_key.size() || !timing_same)
        slx_tb_error($sformatf(
                     "%s: key port or record timing differs from A %0h B %0h (record +%0d, was +%0d)",
                     plan.job.describe(),
                     first.a,
                     first.b,
                     events[0],
                     first_key[0]
                     ));
      else if (!same)
        slx_tb_error($sformatf("%s: AXI sequence differs from A %0h B %0h", plan.job.describe(), first.a, first.b));
    end
    if (first != null)
      slx_tb_note($sformatf("key_ct: op %0d w %0d, record at +%0d", first.opcode, first.width, first_key[0]));
    if (groups < 2) slx_tb_error("key_ct: fewer than two groups compared");
    env.check_counters = 0;
    env.finish();
  endtask

  // DEBUG PERMISSION WITH SECRET JOBS, DESIGN REVIEW ROW 7
  task test_key_debug();
    bit [31:0] value;
    int resp;
    slx_tb_key_plan held[$];
    slx_tb_key_plan plan;
    int unsigned slots = 2 * env.num_cores;
    int unsigned requested = 0;
    longint unsigned start;
    ctl.debug_en = 1'b1;
    wait_ready();
    env.setup(0);
    lite.read(REG_DBG_STATUS, value, resp);
    if (resp != RESP_OKAY || !value[1])
      slx_tb_error($sformatf("debug not permitted before any secret job (%0d)", resp));

    // every staging slot holds a secret job waiting for its words
    for (int unsigned i = 0; i < slots; i++) begin
      plan = secret("held for debug", KEY_SILENT);
      expect_aborted(plan);
      plan.optional = 1;
      held.push_back(plan);
      env.submit(0, plan.job, 0);
    end
    env.ctx[0].ring();
    start = slx_tb_cycle;
    while (key.requests.size() < slots && slx_tb_cycle - start < 5000) cycles(10);
    requested = key.requests.size();
    slx_tb_note($sformatf("key_debug: %0d of %0d slots hold a secret job", requested, slots));
    if (requested < slots) slx_tb_error("key_debug: the secret jobs did not fill every staging slot");
    for (int unsigned core = 0; core < env.num_cores; core++) begin
      lite.write(REG_DBG_CTRL, core << 4, resp);
      if (resp != RESP_SLVERR)
        slx_tb_error($sformatf("debug write for core %0d with a secret job answered %0d", core, resp));
    end
    lite.read(REG_DBG_STATUS, value, resp);
    if (resp != RESP_SLVERR) slx_tb_error($sformatf("debug read with a secret job on every core answered %0d", resp));
    lite.read_ok(REG_STATUS, value);
    if (!value[1]) slx_tb_error("STATUS.debug reads 0, although it leaves out the secret term");
    abort_context(0);
    env.wait_all(100000);
    lite.read(REG_DBG_STATUS, value, resp);
    if (resp != RESP_OKAY || !value[1])
      slx_tb_error($sformatf("debug not permitted after the secret jobs (%0d)", resp));

    // a secret job submitted while core 0 is halted waits or runs elsewhere
    lite.write_ok(REG_DBG_CTRL, 32'h1);
    plan = secret("behind a halt");
    env.submit(0, plan.job);
    cycles(1500);
    lite.read(REG_DBG_CTRL, value, resp);
    if (resp != RESP_OKAY || !value[0])
      slx_tb_error($sformatf("halted core lost debug access after a secret job was submitted (%0d, %h)", resp, value));
    lite.read(REG_DBG_STATUS, value, resp);
    if (resp != RESP_OKAY || !value[1])
      slx_tb_error($sformatf("DBG_STATUS of the halted core answered %0d (%h) beside a secret job", resp, value));
    if (env.num_cores == 1 && plan.request != null)
      slx_tb_error("key_debug: a secret job was staged on the only core while it was halted");
    lite.write_ok(REG_DBG_CTRL, 32'h0);
    env.finish();
  endtask

  // STALE WORD OF AN ENDED REQUEST
  // Silent requests fill every staging slot and end by KEY_TIMEOUT or by an
  // abort, while served jobs wait behind them for a slot and so for a key ID.
  // Each ended request gets a late word in the cycle its result packet ends,
  // and the model keeps taking requests while that word waits.
  task test_key_stale();
    int unsigned timeout = 400;
    int unsigned slots = 2 * env.num_cores;
    int unsigned key_errors = 0;
    slx_tb_key_plan served[$];
    if (env.num_ctx < 2) begin
      slx_tb_error("key_stale needs two contexts");
      return;
    end
    mem.set_latency(10, 30);
    key.set_latency(2, 10);
    key.set_stalls(0);
    wait_ready();
    lite.write_ok(REG_KEY_TIMEOUT, timeout);
    key.timeout = timeout;
    env.setup(0);
    env.setup(1);

    for (int unsigned round = 0; round < 8; round++) begin
      bit by_abort = round[0];
      slx_tb_key_plan silent[$];
      key.out_stall = round % 4 < 2 ? 0 : 30;
      for (int unsigned i = 0; i < slots; i++) begin
        slx_tb_key_plan plan = secret($sformatf("stale %0d.%0d", round, i), KEY_SILENT);
        plan.stale = 1;
        if (by_abort) expect_aborted(plan);
        silent.push_back(plan);
        env.submit(1, plan.job, 0);
      end
      env.ctx[1].ring();
      foreach (silent[i]) wait_request(silent[i]);
      for (int unsigned i = 0; i <= slots; i++) begin
        slx_tb_key_plan plan = secret($sformatf("behind stale %0d.%0d", round, i));
        plan.may_key_error = 1;
        plan.job.may_key_error = 1;
        served.push_back(plan);
        env.submit(0, plan.job, 0);
      end
      env.ctx[0].ring();
      if (by_abort) begin
        cycles(50 + rng.below(100));
        abort_context(1);
      end
      env.wait_all(40 * timeout);
      wait_quiet();
      expect_dropped($sformatf("stale round %0d", round));
    end

    foreach (served[i]) if (served[i].request != null && served[i].request.status == ST_KEY_ERROR) key_errors++;
    slx_tb_note($sformatf("key_stale: %0d of %0d served jobs ended KEY_ERROR", key_errors, served.size()));
    if (key.stale_sent == 0) slx_tb_error("key_stale: no stale word was presented");
    key.out_stall = 20;
    env.submit(0, secret("last").job);
    env.finish();
  endtask

  // HALT AGAINST SECRET DISPATCH
  // The halt of core 0 is written at every offset from just before the
  // doorbell to just after the job's key request, with every other core
  // halted so that the job can only go to core 0.
  task halt_core(int unsigned core, bit value);
    lite.write_ok(REG_DBG_CTRL, {26'h0, core[1:0], 3'b000, value});
  endtask

  task test_key_halt_race();
    bit [31:0] value;
    int resp;
    int unsigned span;
    int unsigned accepted = 0;
    int unsigned refused = 0;
    slx_tb_key_plan plan;
    longint unsigned doorbell;
    mem.set_latency(20, 20);
    mem.set_stalls(0);
    key.set_latency(5, 5);
    key.set_stalls(0);
    lite.max_delay = 0;
    ctl.debug_en   = 1'b1;
    wait_ready();
    env.setup(0);
    for (int unsigned core = 1; core < env.num_cores; core++) halt_core(core, 1);
    halt_core(0, 0);

    // cycles from the doorbell to the key request
    plan = secret("calibration");
    env.submit(0, plan.job);
    doorbell = lite.write_cycle;
    wait_request(plan);
    span = plan.request == null ? 100 : plan.request.raised - doorbell;
    env.wait_all(100000);
    slx_tb_note($sformatf("key_halt_race: key request %0d cycles after the doorbell", span));

    for (int offset = -1; offset <= int'(span) + 4; offset++) begin
      plan = secret($sformatf("halt race %0d", offset));
      if (offset < 0) begin
        lite.write(REG_DBG_CTRL, 32'h1, resp);
        env.submit(0, plan.job);
      end else begin
        env.submit(0, plan.job);
        cycles(offset);
        lite.write(REG_DBG_CTRL, 32'h1, resp);
      end

      if (resp == RESP_OKAY) begin
        longint unsigned taken = lite.write_cycle;
        accepted++;
        if (plan.request != null)
          slx_tb_error($sformatf("halt race %0d: halt accepted after the job's key request", offset));

        // the halt holds and the job stays off the halted core
        for (int unsigned check = 0; check < 6; check++) begin
          cycles(60);
          lite.read(REG_DBG_CTRL, value, resp);
          if (resp != RESP_OKAY || !value[0])
            slx_tb_error($sformatf("halt race %0d: DBG_CTRL of core 0 answered %0d with %h", offset, resp, value));
          lite.read(REG_DBG_STATUS, value, resp);
          if (resp != RESP_OKAY || !value[1])
            slx_tb_error($sformatf("halt race %0d: DBG_STATUS of core 0 answered %0d with %h", offset, resp, value));
        end
        if (plan.request != null)
          slx_tb_error($sformatf(
                       "halt race %0d: key request raised at %0d, after the halt of core 0 taken at %0d, doorbell at %0d",
                       offset,
                       plan.request.raised,
                       taken,
                       plan.job.doorbell_cycle
                       ));
        lite.write(REG_DBG_CTRL, 32'h0, resp);
        if (resp != RESP_OKAY)
          slx_tb_error($sformatf("halt race %0d: clearing the halt of core 0 answered %0d", offset, resp));
      end else begin
        refused++;
        wait_request(plan);
      end
      env.wait_all(100000);

      // a refused halt left no halt bit behind
      lite.read(REG_DBG_CTRL, value, resp);
      if (resp != RESP_OKAY || value[0] || value[5:4] != 0)
        slx_tb_error($sformatf("halt race %0d: DBG_CTRL reads %h (%0d) after the job", offset, value, resp));
    end
    slx_tb_note($sformatf("key_halt_race: %0d halts accepted, %0d refused", accepted, refused));
    if (accepted == 0 || refused == 0) slx_tb_error("key_halt_race: the sweep did not reach both outcomes");
    for (int unsigned core = 1; core < env.num_cores; core++) halt_core(core, 0);

    // core 0 halted beside a secret job that another core took
    if (env.num_cores > 1) begin
      longint unsigned start = slx_tb_cycle;
      halt_core(0, 1);
      plan = secret("beside a halted core");
      env.submit(0, plan.job);
      while (plan.request == null && slx_tb_cycle - start < 2000) cycles(1);
      if (plan.request != null) begin
        lite.write(REG_DBG_CTRL, 32'h1, resp);
        if (resp != RESP_OKAY)
          slx_tb_error($sformatf("halt of core 0 beside a secret job on another core answered %0d", resp));
        lite.read(REG_DBG_STATUS, value, resp);
        if (resp != RESP_OKAY || !value[1])
          slx_tb_error($sformatf(
                       "DBG_STATUS of core 0 beside a secret job on another core answered %0d (%h)", resp, value));
      end
      slx_tb_note($sformatf(
                  "key_halt_race: with core 0 halted the secret job %s",
                  plan.request == null ? "waited" : "went to another core"
                  ));
      halt_core(0, 0);
      env.wait_all(100000);
    end
    env.finish();
  endtask

  `include "slx_tb_key_edge.svh"

endclass

`include "slx_tb_zero_tests.svh"
