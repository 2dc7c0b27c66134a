  // REORDER ACROSS CORES
  // The first vector is the long constant-time job of context 0. Short jobs of
  // both contexts follow while it runs, so the other core finishes some of them
  // first and context 0 must hold their records back.
  task test_reorder();
    int unsigned short_count = 3;
    slx_tb_ctx ctx0 = env.ctx[0];
    slx_tb_ctx ctx1;
    slx_tb_job long_job;
    slx_tb_job short_jobs[$];
    longint unsigned start;
    longint unsigned last_record = 0;
    int unsigned finished_first = 0;
    int unsigned other_first = 0;

    if (env.num_cores < 2 || env.num_ctx < 2) begin
      slx_tb_error("reorder needs two cores and two contexts");
      return;
    end
    ctx1 = env.ctx[1];
    mem.set_latency(8, 16);
    mem.set_stalls(0);
    wait_ready();
    env.setup(0);
    env.setup(1);
    coal_log = mem.log.size();
    fork
      watch_irq();
    join_none
    lite.write_ok(REG_COAL_COUNT, short_count + 1);
    lite.write_ok(REG_COAL_TIMEOUT, 0);
    lite.write_ok(REG_IRQ_MASK, 32'h1);

    // long job on one core
    long_job = env.take("long constant-time");
    if (!long_job.ct) slx_tb_error("reorder: the first vector is not a constant-time job");
    env.submit(0, long_job);
    start = slx_tb_cycle;
    while (!mem.touched(long_job.b_addr, 16) && slx_tb_cycle - start < 20000) cycles(1);
    cycles(20);

    // short jobs of both contexts behind it
    for (int unsigned i = 0; i < short_count; i++) begin
      slx_tb_job job = env.take("short");
      short_jobs.push_back(job);
      env.submit(0, job, 0);
      env.submit(1, env.take("other context"), 0);
    end
    ctx0.ring();
    ctx1.ring();
    env.wait_all(400000);
    cycles(4 * IrqSettle);

    // results finished ahead of the long job's record
    foreach (short_jobs[j]) begin
      longint unsigned written = 0;
      for (int unsigned i = short_jobs[j].log_start; i < mem.log.size(); i++)
      if (mem.log[i].kind == ACC_B && mem.log[i].addr >= short_jobs[j].res_addr &&
          mem.log[i].addr < short_jobs[j].res_addr + short_jobs[j].result_bytes())
        written = mem.log[i].cycle;
      if (written != 0 && written < long_job.record_cycle) finished_first++;
      if (short_jobs[j].record_cycle <= long_job.record_cycle)
        slx_tb_error($sformatf(
                     "%s: record written at %0d, before the long job's at %0d",
                     short_jobs[j].describe(),
                     short_jobs[j].record_cycle,
                     long_job.record_cycle
                     ));
    end
    foreach (ctx1.completed[j]) if (ctx1.completed[j].record_cycle < long_job.record_cycle) other_first++;
    slx_tb_note($sformatf(
                "reorder: long record at %0d, %0d of %0d short results written before it, %0d records of ctx 1",
                long_job.record_cycle,
                finished_first,
                short_count,
                other_first
                ));
    if (finished_first == 0) slx_tb_error("reorder: no short job of ctx 0 finished before the long job");
    if (other_first == 0) slx_tb_error("reorder: ctx 1 waited for the long job of ctx 0");

    // one interrupt, after the last record of ctx 0
    for (int unsigned i = coal_log; i < mem.log.size(); i++)
      if (mem.log[i].kind == ACC_B && mem.log[i].addr >= ctx0.cq_base && mem.log[i].addr < ctx0.cq_base + 16 * ctx0.cq_size())
        last_record = mem.log[i].cycle;
    if (irq_rises.size() != 1)
      slx_tb_error($sformatf("reorder: %0d irq_o rises, expected one after the last record", irq_rises.size()));
    else if (irq_rises[0] != last_record + IrqRecordDelay)
      slx_tb_error($sformatf(
                   "reorder: irq_o rose at %0d, expected %0d after the last record response at %0d",
                   irq_rises[0],
                   last_record + IrqRecordDelay,
                   last_record
                   ));
    lite.expect_read(REG_IRQ_STATUS, 32'h1);
    lite.write_ok(REG_IRQ_MASK, 32'h0);
    lite.write_ok(REG_IRQ_STATUS, 32'h1);
    env.finish();
  endtask
