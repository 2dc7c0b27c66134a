  // ABORT BESIDE A FLOOD OF RECORDS OF OTHER CONTEXTS
  // Job 0 of context 0 is held on halted core 0, and the rest of the credit
  // of context 0 completes behind it, so its records wait in the reorder
  // storage. Every other context then keeps invalid descriptors posted,
  // with every ninth a short job where another core is free. Their records
  // arrive in order, or behind such a job, while the W channel is stalled
  // 95% of the time. Context 0 is aborted once the writes are saturated, and
  // the feed goes on until the abort ends. The test also counts how often an
  // in-order record reaches the reorder storage with one post FIFO place
  // left while a stored record is ready. The record must be stored then,
  // which StoredReadInTurn checks, and the count is reported. Records 1 to
  // J - 1 of context 0 are all stored before the abort, so at most one
  // record of every other context may be written between two of them.
  bit flood_on;
  longint unsigned flood_cut;  // edge at which the feed stopped on its limit, zero if it did not
  int unsigned flood_posted;
  int unsigned flood_kind;

  // More short jobs than this fill the fetch buffer while they wait for
  // the free cores, and the invalid descriptors then stop.
  function slx_tb_job flood_job();
    string kinds[$] = '{"opcode3", "width_over", "res_zero", "ctl_bit7", "b_align", "opcode15"};
    slx_tb_job job;
    flood_posted++;
    if (env.num_cores > 1 && flood_posted % 9 == 0) return pick(0, "flood");
    job = dummy("flood");
    void'(corrupt(job, kinds[flood_kind%kinds.size()]));
    flood_kind++;
    return job;
  endfunction

  task flood_feed(int unsigned backlog);
    while (flood_on) begin
      for (int unsigned c = 1; c < env.num_ctx && flood_on; c++) begin
        bit posted = 0;
        while (env.ctx[c].pending.size() < backlog) begin
          env.submit(c, flood_job(), 0);
          posted = 1;
        end
        if (posted) env.ctx[c].ring();
      end
      cycles(16);
    end
  endtask

  function int context_of_record(bit [63:0] addr);
    foreach (env.ctx[c])
    if (addr >= env.ctx[c].cq_base && addr < env.ctx[c].cq_base + 16 * env.ctx[c].cq_size()) return c;
    return -1;
  endfunction

  // Write responses logged from index from on, up to and including edge last_cycle.
  function int unsigned writes_answered(int unsigned from, longint unsigned last_cycle,
                                        output int unsigned other_records);
    int unsigned count = 0;
    other_records = 0;
    for (int unsigned i = from; i < mem.log.size() && mem.log[i].cycle <= last_cycle; i++) begin
      if (mem.log[i].kind != ACC_B) continue;
      count++;
      if (context_of_record(mem.log[i].addr) > 0) other_records++;
    end
    return count;
  endfunction

  function longint unsigned last_record_answer(int unsigned c, int unsigned from);
    longint unsigned last = 0;
    for (int unsigned i = from; i < mem.log.size(); i++)
    if (mem.log[i].kind == ACC_B && context_of_record(mem.log[i].addr) == c) last = mem.log[i].cycle;
    return last;
  endfunction

  // Records of other contexts written before the first record of ctx 0, and
  // most of them in a row between two of its records.
  function void record_runs(int unsigned from, longint unsigned last_cycle, output int unsigned lead,
                            output int unsigned longest);
    int unsigned run = 0;
    bit seen = 0;
    lead = 0;
    longest = 0;
    for (int unsigned i = from; i < mem.log.size() && mem.log[i].cycle <= last_cycle; i++) begin
      int c;
      if (mem.log[i].kind != ACC_AW) continue;
      c = context_of_record(mem.log[i].addr);
      if (c == 0) begin
        if (seen && run > longest) longest = run;
        if (!seen) lead = run;
        seen = 1;
        run  = 0;
      end else if (c > 0) run++;
    end
  endfunction

  function bit result_answered(slx_tb_job job);
    for (int unsigned i = job.log_start; i < mem.log.size(); i++)
    if (mem.log[i].kind == ACC_B && mem.log[i].addr >= job.res_addr &&
        mem.log[i].addr < job.res_addr + job.result_bytes())
      return 1;
    return 0;
  endfunction

  // The write bursts that the records of the aborting context can wait
  // behind, the write terms of k in the interface specification.
  function int unsigned bound_k_writes();
    return slx_tb_bound_k_writes(env.build_width, env.num_cores, env.num_ctx, env.credit_jobs);
  endfunction

  task wait_halted(int unsigned core, int unsigned timeout);
    bit [31:0] value;
    int resp;
    longint unsigned start = slx_tb_cycle;
    forever begin
      lite.read(REG_DBG_STATUS, value, resp);
      if (resp == RESP_OKAY && value[0]) return;
      if (slx_tb_cycle - start > timeout) begin
        slx_tb_error($sformatf("abort_flood: core %0d not halted after %0d cycles", core, timeout));
        return;
      end
      cycles(4);
    end
  endtask

  task test_abort_flood();
    int unsigned cores = env.num_cores;
    int unsigned backlog = env.credit_jobs + 8;
    int unsigned write_terms = bound_k_writes();
    int unsigned flood_limit = write_terms + write_terms / 2;
    slx_tb_ctx ctx0 = env.ctx[0];
    slx_tb_job held;
    slx_tb_job stored[$];
    slx_tb_job unfetched[$];
    slx_tb_job skipped[$];
    slx_tb_job job;
    int unsigned flood_log;
    int unsigned abort_log;
    int unsigned ahead;
    int unsigned lead;
    int unsigned longest;
    int unsigned other_records;
    int unsigned unused;
    int unsigned meets;
    int unsigned meets_ctx0;
    longint unsigned start;
    longint unsigned last_answer;
    bit ended;
    bit flood_at_end;
    string feed;

    if (env.num_ctx < 2) begin
      slx_tb_error("abort_flood needs two contexts");
      return;
    end
    mem.set_latency(8, 16);
    mem.set_stalls(0);
    ctl.debug_en = 1'b1;
    wait_ready();
    env.setup(0);
    for (int unsigned c = 1; c < env.num_ctx; c++) env.setup(c, 6, 6);

    // job 0 held on core 0
    for (int unsigned core = 1; core < cores; core++) halt_core(core, 1);
    held = pick(1, "held on core 0");
    expect_aborted_job(held, 1);
    env.submit(0, held);
    wait_until_staged(held);
    halt_core(0, 1);
    wait_halted(0, 4000);
    for (int unsigned core = 1; core < cores; core++) halt_core(core, 0);

    // the rest of the credit behind it, two descriptors past the credit
    for (int unsigned i = 1; i < env.credit_jobs; i++) begin
      if (cores > 1 && i % 2 == 1) job = pick(0, "stored behind job 0");
      else begin
        job = dummy("stored behind job 0");
        void'(corrupt(job, i % 4 == 0 ? "width_over" : "opcode3"));
      end
      stored.push_back(job);
      env.submit(0, job, 0);
    end
    for (int unsigned i = 0; i < 2; i++) begin
      job = dummy("past the credit");
      job.may_skip = 1;
      unfetched.push_back(job);
      env.submit(0, job, 0);
    end
    ctx0.ring();
    foreach (stored[i]) begin
      wait_until_fetched(stored[i]);
      start = slx_tb_cycle;
      while (!stored[i].no_access && !result_answered(stored[i]) && slx_tb_cycle - start < 40000) cycles(8);
      if (!stored[i].no_access && !result_answered(stored[i]))
        slx_tb_error($sformatf("%s: result not written behind the held job", stored[i].describe()));
    end
    cycles(200);
    if (ctx0.on_bus != 0) slx_tb_error("abort_flood: a record of ctx 0 was written while job 0 was held");
    foreach (unfetched[i])
      if (fetched(unfetched[i])) slx_tb_error($sformatf("%s: fetched past the credit", unfetched[i].describe()));

    // other contexts' records back to back
    mem.w_stall = 95;
    mem.aw_stall = 20;
    flood_log = mem.log.size();
    slx_tb_last_place_meets = 0;
    slx_tb_last_place_ctx0 = 0;
    flood_on = 1;
    flood_cut = 0;
    fork
      flood_feed(backlog);
    join_none
    start = slx_tb_cycle;
    while ((mem.writes_open < MaxOutstanding || writes_answered(
        flood_log, slx_tb_cycle, other_records
    ) < backlog) && slx_tb_cycle - start < 40000)
      cycles(4);
    slx_tb_note($sformatf(
                "abort_flood: abort %0d cycles after the feed started, %0d records of other contexts written, %0d write bursts open",
                slx_tb_cycle - start,
                other_records,
                mem.writes_open
                ));
    if (mem.writes_open < MaxOutstanding) slx_tb_error("abort_flood: the writes are not saturated at the abort");

    // The feed stops when the abort ends, or past the write terms of k with
    // half of them again to spare, so that a starved abort still ends.
    abort_log = mem.log.size();
    abort_start(0, "abort_flood");
    fork
      while (flood_on) begin
        if (writes_answered(abort_log, slx_tb_cycle, unused) > flood_limit) begin
          flood_cut = slx_tb_cycle;
          flood_on  = 0;
        end
        cycles(8);
      end
    join_none
    abort_wait(abort_timeout(), ended);
    if (!ended) abort_wait(400000, ended);
    meets = slx_tb_last_place_meets;
    meets_ctx0 = slx_tb_last_place_ctx0;
    flood_at_end = flood_on;
    flood_on = 0;
    mem.w_stall = 10;
    mem.aw_stall = 10;

    // records of ctx 0 and the skipped descriptors
    halt_core(0, 0);
    ctx0.settle(skipped);
    if (skipped.size() != unfetched.size())
      slx_tb_error(
          $sformatf(
          "abort_flood: %0d descriptors of ctx 0 without a record, expected %0d", skipped.size(), unfetched.size()));
    lite.expect_read(ctx0.addr(REG_SQ_HEAD), ctx0.tail);
    foreach (unfetched[i]) if (fetched(unfetched[i])) slx_tb_error($sformatf("%s: fetched", unfetched[i].describe()));

    // write bursts ahead of the last record
    feed = flood_at_end ? "running at the end" : $sformatf("stopped on its limit at %0d", flood_cut);
    last_answer = last_record_answer(0, abort_log);
    ahead = last_answer == 0 ? 0 : writes_answered(abort_log, last_answer - 1, other_records);
    record_runs(abort_log, last_answer, lead, longest);
    slx_tb_note($sformatf(
                "abort_flood: %0d write bursts answered between the abort write and the last record of ctx 0, %0d of them records of other contexts, %0d before its first record and at most %0d in a row after it, write terms of k %0d, feed %s",
                ahead,
                other_records,
                lead,
                longest,
                write_terms,
                feed
                ));
    slx_tb_note($sformatf(
                "abort_flood: %0d edges with an in-order record at the last post FIFO place while a stored record was ready, %0d of them with a ready record of ctx 0",
                meets,
                meets_ctx0
                ));
    $display("SLX_ABORT_FLOOD W %0d cores %0d contexts %0d writes_ahead %0d write_terms %0d last_place %0d last_place_ctx0 %0d",
             env.build_width, cores, env.num_ctx, ahead, write_terms, meets, meets_ctx0);
    if (last_answer == 0) slx_tb_error("abort_flood: no record of ctx 0 answered after the abort write");
    if (longest > env.num_ctx - 1)
      slx_tb_error($sformatf(
                   "abort_flood: %0d records of other contexts were written between two stored records of ctx 0, at most %0d allowed",
                   longest,
                   env.num_ctx - 1
                   ));
    else if (ahead > write_terms)
      slx_tb_error($sformatf(
                   "abort_flood: the last record of ctx 0 waited behind %0d write bursts, the write terms of k allow %0d",
                   ahead,
                   write_terms
                   ));

    // ctx 0 runs again
    env.submit(0, pick(0, "after the abort"), 0);
    job = dummy("after the abort");
    void'(corrupt(job, "opcode3"));
    env.submit(0, job, 0);
    ctx0.ring();
    env.finish();
  endtask
