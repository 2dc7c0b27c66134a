// Top-level tests of the debug window

class slx_tb_dbg_tests;

  slx_tb_env env;
  slx_tb_lite lite;
  slx_tb_dbg dbg;
  virtual slx_tb_ctl_if ctl;
  slx_tb_rng rng;
  slx_tb_dbg_trace traces[$];

  function new(slx_tb_env env, virtual slx_tb_ctl_if ctl, int unsigned seed);
    this.env = env;
    this.lite = env.lite;
    this.ctl = ctl;
    rng = new(seed * 11 + 5);
    dbg = new(env.lite, env.num_cores, env.build_width);
  endfunction

  task run(string name);
    longint unsigned start = slx_tb_cycle;
    case (name)
      "debug_step": test_step();
      "debug_halt_resume": test_halt_resume();
      "debug_refused": test_refused();
      "debug_secret": test_secret();
      "debug_permission": test_permission();
      "debug_reset": test_reset();
      default: slx_tb_error($sformatf("unknown debug test %s", name));
    endcase
    slx_tb_note($sformatf("%s ran %0d cycles", name, slx_tb_cycle - start));
  endtask

  // HELPERS
  task cycles(int unsigned count);
    repeat (count) @(negedge ctl.clk);
  endtask

  // The strap passes a two-flop synchronizer, so a change is waited out before the next access.
  task strap(bit value);
    @(negedge ctl.clk);
    ctl.debug_en = value;
    cycles(4);
    if (!value) dbg.forget();
  endtask

  task wait_ready(int unsigned timeout = 6000);
    bit [31:0] value;
    longint unsigned start = slx_tb_cycle;
    forever begin
      lite.read_ok(REG_STATUS, value);
      if (value[0]) break;
      if (slx_tb_cycle - start > timeout) begin
        slx_tb_error($sformatf("STATUS.ready still 0 after %0d cycles", timeout));
        break;
      end
      cycles(10);
    end
  endtask

  task load_traces();
    string path;
    if (!$value$plusargs("DBG_TRACE=%s", path))
      path = $sformatf("dv/tests/cases/debug_trace_w%0d.txt", env.build_width);
    slx_tb_dbg_load(path, traces);
    if (traces.size() == 0) slx_tb_error("no traced job to run");
  endtask

  function int unsigned contexts(int unsigned wanted);
    return wanted < env.num_ctx ? wanted : env.num_ctx;
  endfunction

  // The first vector of the given mode that runs to a result.
  function slx_tb_job take_valid(bit ct, string name);
    foreach (env.vectors[i])
    if (env.vectors[i].ct == ct && env.vectors[i].status == ST_DONE) begin
      slx_tb_job job = env.vectors[i];
      env.vectors.delete(i);
      job.name = name;
      env.place(job);
      return job;
    end
    slx_tb_error($sformatf("no valid vector with ct %0d left", ct));
    return env.take(name);
  endfunction

  function slx_tb_job fresh(slx_tb_dbg_trace trace, string name);
    slx_tb_job job = trace.copy(name);
    env.place(job);
    return job;
  endfunction

  // The core that holds the job halted before its first update, or -1.
  task find_core(slx_tb_job job, int unsigned timeout, output int found);
    slx_tb_big_t a0;
    slx_tb_big_t b0;
    longint unsigned start = slx_tb_cycle;
    found = -1;
    dbg.operands(job, a0, b0);
    while (found < 0 && slx_tb_cycle - start <= timeout) begin
      for (int unsigned core = 0; core < env.num_cores && found < 0; core++) begin
        bit [31:0] value;
        bit [31:0] data;
        slx_tb_big_t a;
        slx_tb_big_t b;
        int resp;
        dbg.status(core, value, resp);
        if (resp != RESP_OKAY || !value[0]) continue;
        dbg.read_word(DBG_JOB, 0, data, resp);
        if (resp != RESP_OKAY || data != dbg.job_word(job)) continue;
        dbg.read_word(DBG_COUNT, 0, data, resp);
        if (resp != RESP_OKAY || data != 0) continue;
        dbg.read_value(DBG_A, dbg.value_words, a, resp);
        dbg.read_value(DBG_B, dbg.value_words, b, resp);
        if (resp == RESP_OKAY && a == a0 && b == b0) found = core;
      end
      if (found < 0) cycles(20);
    end
    if (found < 0) slx_tb_error($sformatf("%s: no core halted before its first update", job.describe()));
  endtask

  // Waits for the record write of one job.
  task wait_record(slx_tb_job job, int unsigned timeout, output bit seen);
    longint unsigned start = slx_tb_cycle;
    while (job.record_cycle == 0 && slx_tb_cycle - start <= timeout) cycles(10);
    seen = job.record_cycle != 0;
  endtask

  // Holds a job halted before its first update and returns its core, with the other
  // cores released. A halted core takes no new job, so the other cores are halted first
  // and the job can only go to the chosen one, the last core unless one is named. That
  // core is halted at the first operand read, which comes at least the memory latency
  // before the job can reach ITER.
  task hold_job(int unsigned c, slx_tb_job job, output int core, input int chosen = -1);
    int unsigned target = chosen < 0 ? env.num_cores - 1 : chosen;
    int unsigned from = env.mem.log.size();
    bit staged;
    core = -1;
    for (int unsigned other = 0; other < env.num_cores; other++) dbg.halt(other, other != target);
    env.submit(c, job);
    env.wait_operands(job, 20000, from, staged);
    if (!staged) slx_tb_error($sformatf("%s: no operand read with core %0d running", job.describe(), target));
    else begin
      dbg.halt(target);
      find_core(job, 20000, core);
      if (core >= 0 && core != target)
        slx_tb_error($sformatf("%s: staged on core %0d, which was halted", job.describe(), core));
    end
    for (int unsigned other = 0; other < env.num_cores; other++) if (other != core) dbg.halt(other, 0);
  endtask

  task expect_refused_read(bit [11:0] addr, string where);
    bit [31:0] value;
    int resp;
    lite.read(addr, value, resp);
    if (resp != RESP_SLVERR || value != 0) slx_tb_error($sformatf("%s: read answered %0d with %h", where, resp, value));
  endtask

  // Every debug register refused, checked on each core.
  task expect_refused(string where);
    int resp;
    bit [11:0] window[4] = '{REG_DBG_CTRL, REG_DBG_STATUS, REG_DBG_SELECT, REG_DBG_DATA};
    foreach (window[i]) expect_refused_read(window[i], $sformatf("%s, %h", where, window[i]));
    for (int unsigned core = 0; core < env.num_cores; core++) begin
      lite.write(REG_DBG_CTRL, {26'h0, core[1:0], 4'b0011}, resp);
      if (resp != RESP_SLVERR) slx_tb_error($sformatf("%s: halt and step of core %0d answered %0d", where, core, resp));
    end
    lite.write(REG_DBG_SELECT, 32'h0000_0307, resp);
    if (resp != RESP_SLVERR) slx_tb_error($sformatf("%s: DBG_SELECT write answered %0d", where, resp));
    lite.write(REG_DBG_STATUS, 32'h0, resp);
    if (resp != RESP_SLVERR) slx_tb_error($sformatf("%s: DBG_STATUS write answered %0d", where, resp));
  endtask

  // Jobs that wait for a core have no operand read, and every core reads IDLE.
  task expect_not_started(slx_tb_job jobs[$], int unsigned from, string where);
    foreach (jobs[i]) begin
      int unsigned size = jobs[i].operand_bytes();
      if (env.mem.touched(jobs[i].a_addr, size, from) || env.mem.touched(jobs[i].b_addr, size, from))
        slx_tb_error($sformatf("%s: %s has read its operands", where, jobs[i].describe()));
    end
    for (int unsigned core = 0; core < env.num_cores; core++) begin
      bit [31:0] value;
      int resp;
      dbg.status(core, value, resp);
      if (resp != RESP_OKAY || value[0] || value[7:4] != 1)
        slx_tb_error($sformatf("%s: core %0d reads status %h (%0d), not idle", where, core, value, resp));
    end
  endtask

  // No core holds a halt bit.
  task expect_no_halt(string where);
    bit [31:0] value;
    for (int unsigned core = 0; core < env.num_cores; core++) begin
      dbg.select(core);
      lite.read_ok(REG_DBG_CTRL, value);
      if (value[1:0] != 0) slx_tb_error($sformatf("%s: DBG_CTRL of core %0d reads %h", where, core, value));
    end
  endtask

  // STEP THROUGH EVERY UPDATE
  task test_step();
    int unsigned used = contexts(2);
    load_traces();
    strap(1);
    wait_ready();
    for (int unsigned c = 0; c < used; c++) env.setup(c);

    foreach (traces[t]) begin
      slx_tb_job job = fresh(traces[t], "step");
      int unsigned last = traces[t].last_held();
      longint unsigned start = slx_tb_cycle;
      int core;
      bit seen;
      slx_tb_dbg_state state;

      hold_job(t % used, job, core);
      if (core < 0) begin
        dbg.halt_all(0);
        continue;
      end
      dbg.readout(core, state);
      if (state.job != dbg.job_word(job)) slx_tb_error($sformatf("%s: job register %h", job.describe(), state.job));
      void'(dbg.same(state, traces[t].rows[0], $sformatf("trace %0d before the first update", t)));
      dbg.check_extension(traces[t].rows[0], $sformatf("trace %0d before the first update", t));

      // The count is selected before each step and read after it without a
      // new select, because the step itself must start a fresh conversion.
      for (int unsigned k = 1; k <= last; k++) begin
        bit [31:0] data;
        int resp;
        lite.write_ok(REG_DBG_SELECT, DBG_COUNT);
        dbg.step(core);
        lite.read(REG_DBG_DATA, data, resp);
        if (resp != RESP_OKAY || data != k)
          slx_tb_error($sformatf(
                       "trace %0d: count reads %0d (%0d) after step %0d without a new select", t, data, resp, k));
        dbg.readout(core, state);
        if (!dbg.same(state, traces[t].rows[k], $sformatf("trace %0d after update %0d", t, k))) break;
        if (k == last / 2 || k == last) dbg.check_extension(traces[t].rows[k], $sformatf("trace %0d after %0d", t, k));
      end

      // the update that ends the run releases the core with halt still set
      dbg.step(core, 0);
      wait_record(job, 20000, seen);
      if (!seen) slx_tb_error($sformatf("%s: halt still holds the core after the run", job.describe()));
      dbg.halt(core, 0);
      slx_tb_note($sformatf(
                  "trace %0d: %0d updates stepped on core %0d in %0d cycles", t, last + 1, core, slx_tb_cycle - start));
    end

    // a step written before the job reaches ITER is its first update
    if (env.num_cores == 1) begin
      slx_tb_job job = fresh(traces[0], "early step");
      slx_tb_dbg_state state;
      int resp;
      int unsigned from = env.mem.log.size();
      bit staged;
      env.submit(0, job);
      env.wait_operands(job, 20000, from, staged);
      if (!staged) slx_tb_error("early step: no operand read with the core running");
      dbg.control(0, 1, 1, resp);
      dbg.wait_step(0, 20000);
      dbg.readout(0, state);
      void'(dbg.same(state, traces[0].rows[1], "step written before ITER"));
      dbg.halt(0, 0);
    end
    env.finish();
  endtask

  // HALT AND RESUME
  task test_halt_resume();
    int unsigned used = contexts(2);
    int unsigned landed = 0;
    slx_tb_job   ct_job;
    load_traces();
    strap(1);
    wait_ready();
    env.mem.set_latency(20, 20);
    env.mem.set_stalls(0);
    for (int unsigned c = 0; c < used; c++) env.setup(c);

    // halted before the first update, stepped part way, read, resumed
    foreach (traces[t]) begin
      slx_tb_job job = fresh(traces[t], "stepped part way");
      int unsigned steps = 1 + rng.below(traces[t].last_held());
      int core;
      bit seen;
      slx_tb_dbg_state state;
      hold_job(t % used, job, core);
      if (core < 0) begin
        dbg.halt_all(0);
        continue;
      end
      for (int unsigned k = 0; k < steps; k++) dbg.step(core);
      dbg.readout(core, state);
      void'(dbg.same(state, traces[t].rows[steps], $sformatf("trace %0d after %0d steps", t, steps)));
      void'(dbg.identities(state, job, "stepped part way"));
      dbg.halt(core, 0);
      wait_record(job, 20000, seen);
    end

    // an undisturbed run, then copies halted at points spread over its span
    foreach (traces[t]) begin
      slx_tb_job reference = fresh(traces[t], "undisturbed");
      longint unsigned span;
      bit seen;
      env.submit(0, reference);
      wait_record(reference, 50000, seen);
      span = reference.record_cycle - reference.doorbell_cycle;
      for (int unsigned point = 1; point <= 12; point++) begin
        slx_tb_job job = fresh(traces[t], "halted in flight");
        longint unsigned due;
        env.submit(0, job);
        due = job.doorbell_cycle + span * point / 16;
        lite.write_ok(REG_DBG_SELECT, DBG_COUNT);
        while (slx_tb_cycle < due) cycles(1);
        dbg.halt_all();
        for (int unsigned core = 0; core < env.num_cores; core++) begin
          slx_tb_dbg_state state;
          bit [31:0] value;
          bit [31:0] count;
          int resp;
          dbg.status(core, value, resp);
          if (resp != RESP_OKAY || !value[0]) continue;
          lite.read(REG_DBG_DATA, count, resp);
          dbg.readout(core, state);
          if (state.refused || state.job != dbg.job_word(job) || state.count == 0) continue;
          if (resp != RESP_OKAY || count != state.count)
            slx_tb_error($sformatf(
                         "%s: count reads %0d (%0d) at the halt, then %0d", job.describe(), count, resp, state.count));
          if (state.count > traces[t].last_held())
            slx_tb_error($sformatf("%s: halted after %0d updates", job.describe(), state.count));
          else if (dbg.same(state, traces[t].rows[state.count], $sformatf("trace %0d halted in flight", t))) landed++;
        end
        dbg.halt_all(0);
        wait_record(job, 50000, seen);
        for (int unsigned i = 0; i < job.result_bytes(); i++)
        if (env.mem.peek(job.res_addr + i) != env.mem.peek(reference.res_addr + i)) begin
          slx_tb_error($sformatf("%s: result byte %0d differs from the undisturbed run", job.describe(), i));
          break;
        end
      end
    end

    // a constant-time job without a trace, halted again and again in flight
    ct_job = take_valid(1, "constant-time halted");
    env.submit(1 % used, ct_job);
    for (int unsigned round = 0; round < 40 && ct_job.record_cycle == 0; round++) begin
      cycles(rng.below(60));
      dbg.halt_all();
      for (int unsigned core = 0; core < env.num_cores; core++) begin
        slx_tb_dbg_state state;
        bit [31:0] value;
        int resp;
        dbg.status(core, value, resp);
        if (resp != RESP_OKAY || !value[0]) continue;
        dbg.readout(core, state);
        if (state.refused || state.job != dbg.job_word(ct_job) || state.count == 0) continue;
        if (state.count > ct_job.width + ct_job.width * 3 / 4)
          slx_tb_error($sformatf("%s: %0d updates, beyond N_ct", ct_job.describe(), state.count));
        if (dbg.identities(state, ct_job, "constant-time halted")) landed++;
      end
      dbg.halt_all(0);
    end
    slx_tb_note($sformatf("halt_resume: %0d halts landed in mid run", landed));
    if (landed < 3) slx_tb_error($sformatf("only %0d halts landed in mid run", landed));
    env.finish();
  endtask

  // REFUSED ACCESS
  task test_refused();
    int unsigned used = contexts(2);
    bit [31:0] value;
    wait_ready();
    for (int unsigned c = 0; c < used; c++) env.setup(c);

    // refused even while permitted
    strap(1);
    lite.expect_read(REG_STATUS, 32'h7, 32'hF);
    for (int unsigned core = 0; core < env.num_cores; core++) begin
      dbg.select(core);
      lite.expect_read(REG_DBG_STATUS, 32'h12, 32'hF7);
    end
    lite.write_ok(REG_DBG_SELECT, 32'h0000_0205);
    expect_refused_read(REG_DBG_DATA, "DBG_DATA with no core halted");
    if (env.num_cores < CoresMax) begin
      lite.write_refused(REG_DBG_CTRL, {26'h0, env.num_cores[1:0], 4'b0001});
      lite.expect_read(REG_DBG_CTRL, {26'h0, 2'(env.num_cores - 1), 4'b0000});
    end
    lite.write_refused(REG_DBG_STATUS, 32'h0000_0001);
    lite.write_refused(REG_DBG_DATA, 32'hFFFF_FFFF);
    lite.write_refused(12'h810, 32'h0000_0001);
    lite.write_refused(12'h8FC, 32'h0000_0001);
    expect_refused_read(12'h810, "0x810");
    expect_refused_read(12'h8FC, "0x8FC");
    lite.expect_read(REG_DBG_SELECT, 32'h0000_0205);
    strap(0);
    lite.expect_read(REG_STATUS, 32'h1, 32'hF);

    // strap low, with jobs and other register traffic running
    fork
      for (int unsigned i = 0; i < 6; i++) env.submit(i % used, env.take("strap low"));
      expect_refused("strap low");
    join
    lite.write_ok(REG_IRQ_MASK, 32'h0000_5A5A);
    lite.expect_read(REG_IRQ_MASK, 32'h0000_5A5A);
    lite.write_ok(REG_IRQ_MASK, 0);
    env.wait_all(200000);
    strap(1);
    expect_no_halt("after the refused writes");
    lite.expect_read(REG_DBG_SELECT, 32'h0000_0205, 32'h0000_FF0F);

    // lock set, cleared only by the reset at the end of the run
    lite.write_ok(REG_CTRL, 1);
    lite.expect_read(REG_STATUS, 32'hD, 32'hF);
    fork
      for (int unsigned i = 0; i < 6; i++) env.submit(i % used, env.take("locked"));
      expect_refused("lock set");
    join
    lite.read_ok(REG_COAL_COUNT, value);
    env.finish();
  endtask

  // A secret job staged or running makes its own core refuse every access,
  // and it is never dispatched to a halted core. Both need a key manager model.
  task test_secret();
    slx_tb_job job;
    slx_tb_key_plan plan;
    int unsigned refusals = 0;
    longint unsigned release_cycle;
    bit [31:0] value;
    int resp;
    strap(1);
    wait_ready();
    env.setup(0);
    lite.write_ok(REG_KEY_TIMEOUT, 32'd20000);
    job = take_valid(0, "secret");
    job.control[5] = 1'b1;
    job.key_handle = 32'h0DB6_0001;
    job.expect_rejected(ST_DONE);
    plan = env.key.expect_job(job);

    // every core halted, so the job must wait in the ring
    dbg.halt_all();
    env.submit(0, job);
    while (slx_tb_cycle - job.doorbell_cycle < 3000) begin
      for (int unsigned core = 0; core < env.num_cores; core++) begin
        dbg.status(core, value, resp);
        if (resp != RESP_OKAY) slx_tb_error($sformatf("secret job: core %0d refused while halted", core));
      end
      cycles(50);
    end
    if (job.record_cycle != 0) slx_tb_error("secret job completed with every core halted");
    if (plan.request != null) slx_tb_error("secret job sent its key request with every core halted");

    // released, the core that takes the job refuses and the others answer
    dbg.halt_all(0);
    release_cycle = slx_tb_cycle;
    while (job.record_cycle == 0 && slx_tb_cycle - release_cycle < 40000) begin
      int unsigned refused = 0;
      for (int unsigned core = 0; core < env.num_cores; core++) begin
        dbg.status(core, value, resp);
        if (resp == RESP_SLVERR) refused++;
      end
      if (refused != 0 && refused == env.num_cores && env.num_cores > 1) slx_tb_error("secret job: every core refused");
      refusals += refused;
      cycles(20);
    end
    if (refusals == 0) slx_tb_error("secret job: no debug access was refused while it was in the engine");
    slx_tb_note($sformatf("secret: %0d accesses refused while the job was in the engine", refusals));
    env.finish();
  endtask

  // PERMISSION, HALT AND ABORT
  task test_permission();
    int unsigned used = contexts(3);
    slx_tb_job held;
    slx_tb_job after;
    int core;
    bit seen;
    bit [31:0] value;
    longint unsigned abort_cycle;
    longint unsigned lock_cycle;
    longint unsigned start;
    int unsigned from;
    slx_tb_job waiting[$];
    slx_tb_dbg_state state;
    strap(1);
    wait_ready();
    for (int unsigned c = 0; c < used; c++) env.setup(c);

    // every core halted while several contexts submit
    dbg.halt_all();
    from = env.mem.log.size();
    for (int unsigned i = 0; i < 2 * used; i++) begin
      slx_tb_job job = env.take("behind halt");
      waiting.push_back(job);
      env.submit(i % used, job);
    end
    cycles(3000);
    foreach (env.ctx[c])
      if (env.ctx[c].on_bus != 0) slx_tb_error($sformatf("ctx %0d posted a record with every core halted", c));
    expect_not_started(waiting, from, "every core halted");
    slx_tb_note($sformatf("permission: %0d jobs held behind halts for 3000 cycles", env.outstanding()));

    // the strap drops and the waiting jobs start
    strap(0);
    env.wait_all(200000);
    strap(1);
    expect_no_halt("strap dropped while halted");

    // core 0 halted, its jobs go to the other cores or wait for the release
    dbg.halt(0);
    waiting.delete();
    from = env.mem.log.size();
    for (int unsigned i = 0; i < 2 * used; i++) begin
      slx_tb_job job = env.take("beside a halt");
      waiting.push_back(job);
      env.submit(i % used, job);
    end
    start = slx_tb_cycle;
    while (env.outstanding() != 0 && slx_tb_cycle - start < (env.num_cores > 1 ? 40000 : 3000)) begin
      int resp;
      dbg.status(0, value, resp);
      if (resp != RESP_OKAY || value[0] || value[7:4] != 1)
        slx_tb_error($sformatf("permission: halted core 0 reads status %h (%0d) beside waiting jobs", value, resp));
      cycles(20);
    end
    if (env.num_cores == 1) expect_not_started(waiting, from, "the only core halted");
    else if (env.outstanding() != 0)
      slx_tb_error($sformatf("permission: %0d jobs not done with core 0 halted", env.outstanding()));
    dbg.halt(0, 0);
    env.wait_all(200000);

    // abort of a context whose job sits on a halted core
    held = take_valid(1, "aborted on a halted core");
    held.may_abort = 1;
    hold_job(used - 1, held, core);
    after = env.take("behind the abort");
    env.submit(0, after);
    if (core >= 0) begin
      dbg.step(core);
      lite.write_ok(env.ctx[used-1].addr(REG_CTX_CTRL), 32'h0000_0103);
      abort_cycle = lite.write_cycle;
      wait_record(held, 4000, seen);
      if (!seen) slx_tb_error("abort did not end the job on the halted core");
      else if (held.record_cycle - abort_cycle > 2000 + 2 * MaxOutstanding * 32)
        slx_tb_error($sformatf("abort took %0d cycles on a halted core", held.record_cycle - abort_cycle));
      env.ctx[used-1].wait_idle(10000);
      env.ctx[used-1].consume();
      if (seen && held.seen_status != ST_ABORTED)
        slx_tb_error($sformatf("%s: status %h, abort must win over halt", held.describe(), held.seen_status));
      slx_tb_note($sformatf(
                  "permission: abort on a halted core, status %h, record %0d cycles after the abort",
                  held.seen_status,
                  held.record_cycle - abort_cycle
                  ));
      dbg.select(core);
      lite.expect_read(REG_DBG_CTRL, {26'h0, 2'(core), 4'b0001});
    end
    dbg.halt_all(0);
    env.wait_all(200000);

    // the lock set while a core is halted in mid job
    held = take_valid(0, "locked while halted");
    hold_job(0, held, core);
    if (core >= 0) begin
      dbg.step(core);
      dbg.step(core);
      dbg.readout(core, state);
      void'(dbg.identities(state, held, "halted before the lock"));
      lite.write_ok(REG_CTRL, 1);
      dbg.forget();
      lock_cycle = lite.write_cycle;
      wait_record(held, 20000, seen);
      if (!seen) slx_tb_error("the lock did not release the halted core");
      else slx_tb_note($sformatf("permission: record %0d cycles after the lock", held.record_cycle - lock_cycle));
      expect_refused("locked after a halt");
      lite.expect_read(REG_STATUS, 32'hD, 32'hF);
    end
    for (int unsigned i = 0; i < used; i++) env.submit(i, env.take("after the lock"));
    env.finish();
  endtask

  // RESET AND STRAP CHANGES
  task test_reset();
    int unsigned used = contexts(2);
    bit [31:0] value;
    int resp;
    int read_resp;
    longint unsigned release_cycle;
    strap(1);
    wait_ready();
    dbg.halt_all();

    // a debug read and write presented in the first cycle after reset
    @(negedge ctl.clk);
    env.consumer_on = 0;
    ctl.rst_n = 1'b0;
    cycles(6);
    env.forget();
    dbg.forget();
    lite.max_delay = 0;
    ctl.rst_n = 1'b1;
    release_cycle = slx_tb_cycle;
    fork
      lite.read(REG_DBG_STATUS, value, read_resp);
      lite.write(REG_DBG_CTRL, 32'h0000_0001, resp);
    join
    lite.max_delay = 2;
    slx_tb_note($sformatf(
                "reset: debug read taken at edge %0d and write at edge %0d after the release",
                lite.read_cycle - release_cycle,
                lite.write_cycle - release_cycle
                ));
    if (read_resp != RESP_SLVERR) slx_tb_error($sformatf("debug read in the sweep answered %0d", read_resp));
    if (resp != RESP_SLVERR) slx_tb_error($sformatf("debug write in the sweep answered %0d", resp));
    wait_ready();
    lite.read(REG_DBG_STATUS, value, resp);
    if (resp != RESP_OKAY || !value[1])
      slx_tb_error($sformatf("debug not permitted after the sweep (%0d, %h)", resp, value));
    expect_no_halt("after reset");
    env.consumer_on = 1;

    // strap changes while jobs run, with and without a halt
    for (int unsigned c = 0; c < used; c++) env.setup(c);
    for (int unsigned round = 0; round < 4; round++) begin
      for (int unsigned i = 0; i < 4; i++) env.submit(i % used, env.take("strap changes"));
      cycles(rng.below(400));
      strap(0);
      cycles(rng.below(200));
      strap(1);
      if (round % 2 == 1) begin
        dbg.halt_all();
        cycles(rng.below(300));
        strap(0);
        strap(1);
        expect_no_halt("strap pulse while halted");
      end
      env.wait_all(200000);
    end
    env.finish();
  endtask

endclass

task automatic slx_tb_dbg_run(slx_tb_env env, virtual slx_tb_ctl_if ctl, int unsigned seed, string name);
  slx_tb_dbg_tests tests = new(env, ctl, seed);
  tests.run(name);
endtask
