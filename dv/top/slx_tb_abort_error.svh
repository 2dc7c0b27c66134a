  // ERRORS WHILE ABORTING
  // Context 0 posts more long jobs than its credit and is aborted while its
  // descriptor reads are still in flight. In the first round a CQ_HEAD write
  // out of range is refused during ABORTING. In the second the first ABORTED
  // record is answered SLVERR, and the later descriptor reads are slowed so
  // that they return after that response. Each fetched descriptor must get
  // one ABORTED record, and the abort must end in ACTIVE with the head at the
  // tail and the unfetched descriptors skipped. A second abort follows each
  // round and must also end in ACTIVE. Context 1 streams jobs from each abort on.
  function int unsigned descriptors_read(int unsigned c, int unsigned from);
    bit [63:0] low = env.ctx[c].sq_base;
    int unsigned count = 0;
    for (int unsigned i = from; i < mem.log.size(); i++)
    if (mem.log[i].kind == ACC_AR && mem.log[i].addr >= low && mem.log[i].addr < low + 64 * env.ctx[c].sq_size())
      count++;
    return count;
  endfunction

  task abort_error_round(string name, bit record_fault);
    slx_tb_ctx ctx0 = env.ctx[0];
    slx_tb_job jobs[$];
    slx_tb_job skipped[$];
    int unsigned posted = env.credit_jobs + 4;
    int unsigned log_start;
    int unsigned first_record = ctx0.on_bus;
    int unsigned reads;
    int unsigned written;
    bit [63:0] slot;
    bit [31:0] value;
    int resp;
    bit ended;
    longint unsigned start;

    env.wait_all(400000);
    for (int unsigned i = 0; i < posted; i++) begin
      slx_tb_job job = pick(1, name);
      expect_aborted_job(job, 0);
      job.may_skip = 1;
      jobs.push_back(job);
      env.submit(0, job, 0);
    end

    // Slow descriptors keep every fetch in flight at the abort, and those
    // after the second return after the first record's response.
    for (int unsigned i = 0; i < posted; i++) begin
      slot = ctx0.sq_base + 64 * (jobs[i].index % ctx0.sq_size());
      mem.add_slow(slot, slot + 64, i < 2 ? 2 * latency : 12 * latency);
    end
    if (record_fault) begin
      slot = ctx0.cq_base + 16 * (first_record % ctx0.cq_size());
      mem.add_error(1'b1, slot, slot + 16, RESP_SLVERR, 1);
      ctx0.polled = 0;
    end

    // abort with descriptor reads in flight
    log_start = mem.log.size();
    ctx0.ring();
    start = slx_tb_cycle;
    while (descriptors_read(0, log_start) < 4 && slx_tb_cycle - start < 200) cycles(1);
    reads = descriptors_read(0, log_start);
    if (beats_read(ctx0.sq_base, 64 * ctx0.sq_size(), log_start) != 0)
      slx_tb_error($sformatf("%s: a descriptor returned before the abort", name));
    abort_start(0, name);
    fork
      stream(1, 4, 100);
    join_none

    // refused completion head
    if (!record_fault) begin
      ctx0.lock.get();
      ctx0.read_status(value);
      if (value[1:0] != CTX_ABORTING)
        slx_tb_error($sformatf("%s: state %0d before the CQ_HEAD write", name, value[1:0]));
      lite.write(ctx0.addr(REG_CQ_HEAD), 2 * ctx0.cq_size(), resp);
      if (resp != RESP_SLVERR) slx_tb_error($sformatf("%s: CQ_HEAD out of range answered %0d", name, resp));
      ctx0.lock.put();
    end

    abort_wait(abort_timeout(), ended);
    if (!ended) abort_wait(400000, ended);
    lite.read_ok(ctx0.addr(REG_SQ_HEAD), value);
    if (value[15:0] != ctx0.tail)
      slx_tb_error($sformatf("%s: SQ_HEAD %0d after the abort, tail %0d", name, value[15:0], ctx0.tail));
    lite.read_ok(REG_IRQ_STATUS, value);
    if (!value[16]) slx_tb_error($sformatf("%s: error interrupt of ctx 0 not set (%h)", name, value));
    lite.write_ok(REG_IRQ_STATUS, 32'h1 << 16);
    ctx0.wait_idle(400000);
    ctx0.read_status(value);
    slx_tb_note($sformatf("%s: %0d descriptor reads in flight at the abort, state %0d once idle", name, reads,
                          value[1:0]));

    // one record per fetched descriptor, the failed one unchecked
    reads = descriptors_read(0, log_start);
    if (record_fault) begin
      ctx0.lock.get();
      lite.read_ok(ctx0.addr(REG_CQ_TAIL), value);
      written = (value[15:0] - first_record) & (2 * ctx0.cq_size() - 1);
      if (written != reads)
        slx_tb_error($sformatf("%s: CQ_TAIL moved by %0d for %0d fetched descriptors", name, written, reads));
      for (int unsigned i = 1; i < written && i < posted; i++) begin
        bit [127:0] record = mem.peek_value(ctx0.cq_base + 16 * ((first_record + i) % ctx0.cq_size()), 16);
        jobs[i].seen_status = record[87:80];
        if (record[79:64] != jobs[i].index || record[87:80] != ST_ABORTED)
          slx_tb_error($sformatf("%s: record index %0d status %h", jobs[i].describe(), record[79:64], record[87:80]));
      end
      for (int unsigned i = 0; i < written; i++) void'(ctx0.pending.pop_front());
      ctx0.records += written;
      ctx0.released = ctx0.records;
      lite.write_ok(ctx0.addr(REG_CQ_HEAD), ctx0.records & (2 * ctx0.cq_size() - 1));
      ctx0.polled = 1;
      ctx0.lock.put();
    end else begin
      ctx0.consume();
      written = ctx0.records - first_record;
      if (written != reads) slx_tb_error($sformatf("%s: %0d records for %0d fetched descriptors", name, written, reads));
    end

    mem.slow.delete();

    // a later abort ends in ACTIVE
    abort_measured(0, {name, ", second abort"});
    lite.expect_read(ctx0.addr(REG_SQ_HEAD), ctx0.tail);
    ctx0.settle(skipped);
    foreach (skipped[i])
    if (beats_read(ctx0.sq_base + 64 * (skipped[i].index % ctx0.sq_size()), 64, log_start) != 0)
      slx_tb_error($sformatf("%s: skipped descriptor was fetched", skipped[i].describe()));
    slx_tb_note($sformatf("%s: %0d records, %0d descriptors skipped", name, written, skipped.size()));
  endtask

  task test_abort_error();
    if (env.num_ctx < 2) begin
      slx_tb_error("abort_error needs two contexts");
      return;
    end
    mem.set_latency(latency, 2 * latency);
    mem.set_stalls(0);
    key.set_stalls(0);
    env.check_counters = 0;
    wait_ready();
    lite.write_ok(REG_IRQ_MASK, 32'hFFFF_0000);
    env.setup(0);
    env.setup(1);

    abort_error_round("abort_error cq_head", 0);
    abort_error_round("abort_error record", 1);

    // both contexts go on
    for (int unsigned i = 0; i < 3; i++) env.submit(0, pick(0, "after the aborts"), 0);
    env.ctx[0].ring();
    env.finish();
  endtask
