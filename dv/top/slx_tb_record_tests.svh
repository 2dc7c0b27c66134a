// Top-level tests of operand reads behind a record, doorbell error bits and bad descriptors in small rings

class slx_tb_record_tests extends slx_tb_abort_tests;

  bit ar_varying;  // the AR ready share is being redrawn
  int unsigned ar_stall_saved;

  function new(slx_tb_env env, virtual slx_tb_ctl_if ctl, int unsigned seed);
    super.new(env, ctl, seed);
  endfunction

  task run(string name);
    case (name)
      "read_error_drain": test_read_error_drain();
      "abort_reads": test_abort_reads();
      "doorbell_disabled": test_doorbell_disabled();
      "doorbell_aborting": test_doorbell_aborting();
      "cq_two_bad": test_cq_two_bad();
      "halted_abort": test_halted_abort();
      "abort_cross_reads": test_abort_cross_reads();
      default: slx_tb_error($sformatf("unknown record test %s", name));
    endcase
    check_spans();
    key.finish();
  endtask

  // SLOW AR CHANNEL
  // ARREADY is high on low to high percent of cycles, with a new share drawn every 64 cycles.
  task vary_ar_ready(int unsigned low, int unsigned high);
    ar_stall_saved = mem.ar_stall;
    ar_varying = 1;
    while (ar_varying) begin
      mem.ar_stall = 100 - low - rng.below(high - low + 1);
      cycles(64);
    end
  endtask

  task stop_ar_varying();
    ar_varying = 0;
    cycles(64);
    mem.ar_stall = ar_stall_saved;
  endtask

  // OPERAND READS
  function bit in_operands(slx_tb_job job, bit [63:0] addr, int unsigned beats);
    bit [63:0] high = addr + 16 * beats;
    return (addr < job.a_addr + job.operand_bytes() && job.a_addr < high) ||
        (addr < job.b_addr + job.operand_bytes() && job.b_addr < high);
  endfunction

  function int unsigned operand_reads_accepted(slx_tb_job jobs[$], int unsigned from);
    int unsigned count = 0;
    for (int unsigned i = from; i < mem.log.size(); i++)
    if (mem.log[i].kind == ACC_AR)
      foreach (jobs[j]) if (in_operands(jobs[j], mem.log[i].addr, mem.log[i].beats)) count++;
    return count;
  endfunction

  function int unsigned operand_reads_open(slx_tb_job jobs[$]);
    int unsigned count = 0;
    foreach (mem.read_q[i])
    foreach (jobs[j]) if (in_operands(jobs[j], mem.read_q[i].addr, mem.read_q[i].beats)) count++;
    return count;
  endfunction

  function bit operand_read_queued(slx_tb_job jobs[$]);
    if (mem.vif.arvalid !== 1'b1) return 0;
    foreach (jobs[j]) if (in_operands(jobs[j], mem.vif.araddr, mem.vif.arlen + 1)) return 1;
    return 0;
  endfunction

  // ERROR INTERRUPT BIT
  // The register write must be refused. With the error bit of ctx c enabled in
  // IRQ_MASK, irq_o rises exactly IrqRefusedDelay edges after the write is
  // accepted when the bit is set, and stays low when it is not.
  task refused_write(int unsigned c, bit [11:0] offset, bit [31:0] value, bit sets_error, string where);
    bit [31:0] status;
    int resp;
    int unsigned rises;
    longint unsigned due;
    if (ctl.irq !== 1'b0) slx_tb_error($sformatf("%s: irq_o is not low before the write", where));
    rises = irq_rises.size();
    lite.write(env.ctx[c].addr(offset), value, resp);
    due = lite.write_cycle + IrqRefusedDelay;
    if (resp != RESP_SLVERR)
      slx_tb_error($sformatf(
                   "%s: write of %h at edge %0d answered %0d, not SLVERR", where, value, lite.write_cycle, resp));
    while (slx_tb_cycle < due + 8) cycles(1);
    if (sets_error) begin
      if (irq_rises.size() == rises)
        slx_tb_error($sformatf(
                     "%s: write accepted at edge %0d, error bit %0d not set (irq_o low, expected high after edge %0d)",
                     where,
                     lite.write_cycle,
                     16 + c,
                     due
                     ));
      else if (irq_rises[rises] != due)
        slx_tb_error($sformatf(
                     "%s: write accepted at edge %0d, irq_o rose after edge %0d, expected %0d",
                     where,
                     lite.write_cycle,
                     irq_rises[rises],
                     due
                     ));
    end else if (irq_rises.size() != rises) begin
      slx_tb_error($sformatf(
                   "%s: write accepted at edge %0d set the error bit (irq_o rose after edge %0d)",
                   where,
                   lite.write_cycle,
                   irq_rises[rises]
                   ));
    end
    lite.read_ok(REG_IRQ_STATUS, status);
    if (status[16+c] != sets_error)
      slx_tb_error($sformatf("%s: IRQ_STATUS %h, error bit %0d expected %0d", where, status, 16 + c, sets_error));
    if (status[16+c]) lite.write_ok(REG_IRQ_STATUS, 32'h1 << (16 + c));
  endtask

  task expect_aborting(int unsigned c, string where);
    bit [31:0] value;
    env.ctx[c].read_status(value);
    if (value[1:0] != CTX_ABORTING)
      slx_tb_error($sformatf("%s: ctx %0d in state %0d, not ABORTING, so the case was not reached", where, c, value[1:0]
                   ));
  endtask

  // READ ERROR WITH OPERAND READS IN FLIGHT
  // Ten fast jobs are posted on one doorbell, and the first beat of every A
  // operand is answered SLVERR. The slow AR channel keeps the B read of a job
  // in flight while its A error returns. The rule of the memory model checks
  // that each READ_ERROR record follows every read of its operands.
  task test_read_error_drain();
    slx_tb_ctx ctx0 = env.ctx[0];
    slx_tb_job jobs[$];
    int unsigned log_start;
    int unsigned b_open = 0;

    mem.set_latency(20, 100);
    mem.set_stalls(10);
    wait_ready();
    env.setup(0);
    for (int unsigned i = 0; i < 10; i++) begin
      slx_tb_job job = env.take("SLVERR on A");
      mem.add_error(1'b0, job.a_addr, job.a_addr + 16, RESP_SLVERR);
      job.expect_rejected(ST_READ_ERROR);
      job.no_access = 0;
      jobs.push_back(job);
      env.submit(0, job, 0);
    end
    log_start = mem.log.size();
    fork
      vary_ar_ready(2, 20);
    join_none
    ctx0.ring();
    env.wait_all(400000);
    stop_ar_varying();

    // jobs whose B read was accepted and not yet answered when the A error came back
    foreach (jobs[j]) begin
      longint unsigned error_beat = 0;
      longint unsigned b_accepted = 0;
      longint unsigned b_answered = 0;
      for (int unsigned i = log_start; i < mem.log.size(); i++) begin
        if (mem.log[i].kind == ACC_R && mem.log[i].addr == jobs[j].a_addr && error_beat == 0)
          error_beat = mem.log[i].cycle;
        if (mem.log[i].kind == ACC_AR && mem.log[i].addr == jobs[j].b_addr && b_accepted == 0)
          b_accepted = mem.log[i].cycle;
        if (mem.log[i].kind == ACC_R && mem.log[i].addr == jobs[j].b_addr) b_answered = mem.log[i].cycle;
      end
      if (error_beat == 0) slx_tb_error($sformatf("%s: the A operand was never answered", jobs[j].describe()));
      if (b_accepted != 0 && b_accepted < error_beat && b_answered > error_beat) b_open++;
    end
    slx_tb_note($sformatf(
                "read_error_drain: %0d of %0d jobs had the B read in flight at the A error", b_open, jobs.size()));

    // the context goes on
    while (env.vectors.size() != 0) env.submit(0, env.take("after the read errors"));
    env.finish();
  endtask

  // ABORT WITH OPERAND READS QUEUED AND OUTSTANDING
  // Each round posts four fast jobs, waits until some of their operand reads
  // are accepted while another waits on AR, and aborts. Every fetched job
  // ends ABORTED or with its real status, and the context may read ACTIVE
  // only once every read of the jobs has had its last beat.
  task test_abort_reads();
    slx_tb_ctx   ctx0 = env.ctx[0];
    int unsigned rounds = 8;
    int unsigned reached = 0;

    mem.set_latency(100, 150);
    mem.set_stalls(10);
    wait_ready();
    env.setup(0);
    fork
      vary_ar_ready(1, 5);
    join_none

    for (int unsigned round = 0; round < rounds; round++) begin
      slx_tb_job jobs[$];
      slx_tb_job skipped[$];
      string name = $sformatf("abort_reads round %0d", round);
      int unsigned log_start;
      int unsigned wanted = 1 + round % 4;
      int unsigned accepted;
      int unsigned open;
      bit queued;
      longint unsigned start;
      longint unsigned active_edge;
      bit ended;

      for (int unsigned i = 0; i < 4; i++) begin
        slx_tb_job job = env.take("in flight at the abort");
        job.may_abort = 1;
        job.may_skip  = 1;
        jobs.push_back(job);
        env.submit(0, job, 0);
      end
      log_start = mem.log.size();
      ctx0.ring();

      // some operand reads accepted and open, another one waiting on AR
      start = slx_tb_cycle;
      forever begin
        accepted = operand_reads_accepted(jobs, log_start);
        open = operand_reads_open(jobs);
        queued = operand_read_queued(jobs);
        if ((accepted >= wanted && open != 0 && queued) || slx_tb_cycle - start >= 40000) break;
        cycles(1);
      end
      if (open != 0 && queued) reached++;
      slx_tb_note(
          $sformatf(
          "%s: abort with %0d operand reads accepted, %0d open and %0d waiting on AR", name, accepted, open, queued));
      abort_start(0, name);
      abort_wait(abort_timeout(), ended);

      // ACTIVE only after the last read of the jobs
      active_edge = spans[$].ended;
      if (ended) begin
        foreach (mem.read_q[i])
        foreach (jobs[j])
        if (in_operands(jobs[j], mem.read_q[i].addr, mem.read_q[i].beats))
          slx_tb_error($sformatf(
                       "%s: %s, ctx 0 read ACTIVE at edge %0d with the read of %h accepted at %0d unanswered",
                       name,
                       jobs[j].describe(),
                       active_edge,
                       mem.read_q[i].addr,
                       mem.read_q[i].accepted
                       ));
        for (int unsigned i = log_start; i < mem.log.size(); i++)
        if (mem.log[i].kind inside {ACC_AR, ACC_R} && mem.log[i].cycle > active_edge)
          foreach (jobs[j])
          if (in_operands(jobs[j], mem.log[i].addr, mem.log[i].beats))
            slx_tb_error($sformatf(
                         "%s: %s, ctx 0 read ACTIVE at edge %0d, %s of %h at %0d",
                         name,
                         jobs[j].describe(),
                         active_edge,
                         mem.log[i].kind == ACC_AR ? "AR" : "R beat",
                         mem.log[i].addr,
                         mem.log[i].cycle
                         ));
      end else begin
        abort_wait(400000, ended);
      end

      // one record for every fetched descriptor
      ctx0.wait_idle(100000);
      ctx0.settle(skipped);
      foreach (jobs[j])
      if (fetched(jobs[j]) && jobs[j].record_cycle == 0)
        slx_tb_error($sformatf("%s: %s fetched and without a record", name, jobs[j].describe()));
      slx_tb_note($sformatf("%s: %0d records, %0d descriptors skipped", name, 4 - skipped.size(), skipped.size()));
    end
    if (reached == 0) slx_tb_error("abort_reads: no abort came with an operand read open and another waiting on AR");
    stop_ar_varying();

    // the context runs again
    while (env.vectors.size() != 0) env.submit(0, env.take("after the aborts"));
    env.finish();
  endtask

  // DOORBELL AND COMPLETION HEAD OF A DISABLED CONTEXT
  // Every SQ_TAIL and CQ_HEAD write to a DISABLED context is refused and sets
  // its error bit, whatever the value, also the value the register holds.
  task test_doorbell_disabled();
    slx_tb_ctx ctx0 = env.ctx[0];
    bit [31:0] value;
    slx_tb_job skipped[$];
    int unsigned held;

    mem.set_latency(20, 60);
    fork
      watch_irq();
    join_none
    wait_ready();
    lite.write_ok(REG_IRQ_MASK, 32'hFFFF_0000);

    // never enabled, ring sizes written
    lite.write_ok(ctx0.addr(REG_RING_SIZE), 32'h0000_0202);
    refused_write(0, REG_CQ_HEAD, 0, 1, "CQ_HEAD = 0 after reset");
    ctx0.expect_state(CTX_DISABLED);
    refused_write(0, REG_CQ_HEAD, 1, 1, "CQ_HEAD = 1 after reset");
    refused_write(0, REG_CQ_HEAD, 8, 1, "CQ_HEAD = 2Sc after reset");
    refused_write(0, REG_CQ_HEAD, 32'hFFFF, 1, "CQ_HEAD = FFFF after reset");
    refused_write(0, REG_SQ_TAIL, 0, 1, "SQ_TAIL = 0 after reset");
    refused_write(0, REG_SQ_TAIL, 1, 1, "SQ_TAIL = 1 after reset");
    refused_write(0, REG_SQ_TAIL, 8, 1, "SQ_TAIL = 2S after reset");
    ctx0.expect_state(CTX_DISABLED);
    lite.expect_read(ctx0.addr(REG_CQ_HEAD), 0);
    lite.expect_read(ctx0.addr(REG_SQ_TAIL), 0);
    if (env.num_ctx > 1) begin
      refused_write(1, REG_CQ_HEAD, 0, 1, "CQ_HEAD = 0, ring sizes never written");
      refused_write(1, REG_SQ_TAIL, 0, 1, "SQ_TAIL = 0, ring sizes never written");
      env.ctx[1].expect_state(CTX_DISABLED);
    end

    // disabled after jobs, with the values the registers hold
    env.setup(0, 2, 2);
    for (int unsigned i = 0; i < 3; i++) env.submit(0, env.take("before disable"));
    env.wait_all(100000);
    ctx0.wait_idle(20000);
    ctx0.settle(skipped);
    ctx0.disable_ctx();
    ctx0.expect_state(CTX_DISABLED);
    lite.read_ok(ctx0.addr(REG_CQ_HEAD), value);
    held = value[15:0];
    if (held != 3) slx_tb_error($sformatf("CQ_HEAD reads %0d after three records, expected 3", held));
    refused_write(0, REG_CQ_HEAD, held, 1, "CQ_HEAD as held, disabled");
    refused_write(0, REG_SQ_TAIL, 3, 1, "SQ_TAIL as held, disabled");
    refused_write(0, REG_SQ_TAIL, 4, 1, "SQ_TAIL one ahead, disabled");
    ctx0.expect_state(CTX_DISABLED);
    lite.expect_read(ctx0.addr(REG_CQ_HEAD), held);
    lite.expect_read(ctx0.addr(REG_SQ_TAIL), 3);

    // enabled again
    lite.write_ok(REG_IRQ_MASK, 0);
    ctx0.enable();
    while (env.vectors.size() != 0) env.submit(0, env.take("after disable"));
    env.finish();
  endtask

  // DOORBELLS DURING ABORTING
  // Record responses are held back 400 to 500 cycles, so the abort of four
  // jobs lasts. A well-formed doorbell is refused without the error bit, and
  // one that would enter ERROR in ACTIVE is refused with it. The abort comes
  // once every operand has been read, so no read is left behind a record.
  task test_doorbell_aborting();
    slx_tb_ctx ctx0 = env.ctx[0];
    slx_tb_job jobs[$];
    int unsigned ring;
    bit ended;

    mem.set_latency(20, 100);
    mem.set_stalls(10);
    fork
      watch_irq();
    join_none
    wait_ready();
    env.setup(0, 4, 4);
    ring = 2 * ctx0.sq_size();
    mem.add_slow(ctx0.cq_base, ctx0.cq_base + 16 * ctx0.cq_size(), 400);
    lite.write_ok(REG_IRQ_MASK, 32'h0001_0000);

    for (int unsigned round = 0; round < 2; round++) begin
      string name = $sformatf("doorbell_aborting round %0d", round);
      int unsigned tail;
      jobs.delete();
      for (int unsigned i = 0; i < 4; i++) begin
        slx_tb_job job = env.take("in flight at the abort");
        job.may_abort = 1;
        jobs.push_back(job);
        env.submit(0, job, 0);
      end
      ctx0.ring();
      foreach (jobs[j]) wait_until_staged(jobs[j]);
      tail = ctx0.tail;
      abort_start(0, name);
      expect_aborting(0, name);

      // well formed, refused without the bit
      refused_write(0, REG_SQ_TAIL, tail, 0, $sformatf("%s, SQ_TAIL = T", name));
      refused_write(0, REG_SQ_TAIL, (tail + 1) % ring, 0, $sformatf("%s, SQ_TAIL = T + 1", name));
      expect_aborting(0, name);

      // malformed, refused with the bit
      refused_write(0, REG_SQ_TAIL, ring, 1, $sformatf("%s, SQ_TAIL = 2S", name));
      expect_aborting(0, name);
      refused_write(0, REG_SQ_TAIL, 32'hFFFF, 1, $sformatf("%s, SQ_TAIL = FFFF", name));
      refused_write(0, REG_SQ_TAIL, (tail + ctx0.sq_size() + 1) % ring, 1, $sformatf("%s, SQ_TAIL past S", name));
      refused_write(0, REG_CQ_HEAD, 2 * ctx0.cq_size(), 1, $sformatf("%s, CQ_HEAD = 2Sc", name));
      expect_aborting(0, name);

      // the abort ends in ACTIVE with the head at the tail
      abort_wait(abort_timeout(), ended);
      if (!ended) abort_wait(400000, ended);
      ctx0.expect_state(CTX_ACTIVE);
      lite.expect_read(ctx0.addr(REG_SQ_HEAD), ctx0.tail);
      env.wait_all(100000);
    end

    lite.write_ok(REG_IRQ_MASK, 0);
    while (env.vectors.size() != 0) env.submit(0, env.take("after the aborts"));
    env.finish();
  endtask

  // BAD DESCRIPTORS IN A TWO-ENTRY COMPLETION RING
  // One valid job, two BAD_OPCODE descriptors, two valid jobs, with the
  // completion head released after each batch, then random traffic of the
  // same kinds.
  function slx_tb_job bad_opcode(string name);
    slx_tb_job job = dummy(name);
    void'(corrupt(job, "opcode3"));
    job.name = name;
    return job;
  endfunction

  task test_cq_two_bad();
    slx_tb_ctx ctx0 = env.ctx[0];

    mem.set_latency(20, 80);
    mem.set_stalls(10);
    wait_ready();
    env.setup(0, 4, 1);
    if (env.num_ctx > 1) env.setup(1, 4, 1);

    for (int unsigned lap = 0; lap < 3; lap++) begin
      env.submit(0, env.take("valid, alone"));
      env.wait_all(100000);
      env.submit(0, bad_opcode("bad opcode"), 0);
      env.submit(0, bad_opcode("bad opcode"), 0);
      ctx0.ring();
      env.wait_all(100000);
      slx_tb_note($sformatf("cq_two_bad lap %0d: two valid jobs after the two BAD_OPCODE records", lap));
      env.submit(0, env.take("valid, after two bad"), 0);
      env.submit(0, env.take("valid, after two bad"), 0);
      ctx0.ring();
      env.wait_all(100000);
    end

    // random traffic on every context
    slx_tb_note("cq_two_bad: random traffic");
    while (env.vectors.size() != 0) begin
      int unsigned c = rng.below(contexts(2));
      int unsigned batch = 1 + rng.below(3);
      for (int unsigned i = 0; i < batch && env.vectors.size() != 0; i++)
      env.submit(c, rng.chance(35) ? bad_opcode("bad opcode, random") : env.take("valid, random"), 0);
      env.ctx[c].ring();
      cycles(rng.below(200));
    end
    env.finish();
  endtask

  // ABORT WITH EVERY CORE HALTED
  // Four valid descriptors are fetched while every core is halted and go to
  // the record path as ABORTED. The halts are released and two more jobs run.
  task test_halted_abort();
    slx_tb_ctx ctx0 = env.ctx[0];

    mem.set_latency(20, 80);
    mem.set_stalls(10);
    ctl.debug_en = 1'b1;
    wait_ready();
    env.setup(0, 4, 2);

    for (int unsigned lap = 0; lap < 2; lap++) begin
      slx_tb_job jobs[$];
      string name = $sformatf("halted_abort lap %0d", lap);
      for (int unsigned core = 0; core < env.num_cores; core++) halt_core(core, 1);
      for (int unsigned i = 0; i < 4; i++) begin
        slx_tb_job job = env.take("fetched behind halted cores");
        expect_aborted_job(job, 0);
        jobs.push_back(job);
        env.submit(0, job, 0);
      end
      ctx0.ring();
      foreach (jobs[j]) wait_until_fetched(jobs[j], 20000);
      cycles(50);
      abort_measured(0, name);
      env.wait_all(100000);
      for (int unsigned core = 0; core < env.num_cores; core++) halt_core(core, 0);
      slx_tb_note($sformatf("%s: halts released, two valid jobs follow", name));
      env.submit(0, env.take("after the halts"), 0);
      env.submit(0, env.take("after the halts"), 0);
      ctx0.ring();
      env.wait_all(100000);
    end
    env.finish();
  endtask

  // ABORTS OF TWO CONTEXTS IN ONE STAGE
  // Both jobs of a round are fetched while every core is halted. Core 0 is
  // then released, and from then on every read burst is answered 1,500
  // cycles after its AR. The public job of context 0 takes one slot of the
  // stage of core 0 and issues its operand reads. The secret job of context 1
  // takes the other slot, and its key request is granted while the key
  // manager sends no word, so it issues no read. The first abort comes 50
  // cycles later and the second 20 cycles after the first write is answered,
  // context 0 first in one round and context 1 first in the other.
  localparam int unsigned CrossReadDelay = 1500;

  // Context 1 has no read of its own and one record burst to write, and no
  // write is in flight at its abort. Of C + k*L this leaves the 200 cycles
  // for the register write and the pipelines, the clearing of its staging
  // slot, 16 cycles for the burst and one write latency.
  function int unsigned unread_abort_bound();
    return 200 + (env.build_width + 127) / 128 + 1 + 16 + mem.worst_write;
  endfunction

  task cross_reads_round(string name, bit reader_first);
    slx_tb_job reader;
    slx_tb_job readers[$];
    slx_tb_key_plan holder;
    int unsigned log_start;
    int unsigned accepted;
    int unsigned open;
    int words;
    int unsigned size;
    bit staged;
    int unsigned reader_span;
    int unsigned holder_span;
    int unsigned bound;
    longint unsigned start;
    longint unsigned holder_start;
    longint unsigned first_beat = 0;
    longint unsigned last_beat = 0;
    bit ended;

    // both fetched behind halted cores
    mem.read_extra = 0;
    for (int unsigned core = 0; core < env.num_cores; core++) halt_core(core, 1);
    reader = env.take("operand reads in flight");
    expect_aborted_job(reader, 1);
    readers.push_back(reader);
    size   = reader.operand_bytes();
    holder = secret("key words held back", KEY_SILENT);
    expect_aborted(holder);
    env.submit(0, reader);
    env.submit(1, holder.job);
    wait_until_fetched(reader, 20000);
    wait_until_fetched(holder.job, 20000);
    if (holder.request != null) slx_tb_error($sformatf("%s: key request while every core is halted", name));

    // core 0 takes both, with slow reads
    mem.read_extra = CrossReadDelay;
    log_start = mem.log.size();
    halt_core(0, 0);
    start = slx_tb_cycle;
    do begin
      cycles(1);
      staged = mem.touched(reader.a_addr, size, log_start) && mem.touched(reader.b_addr, size, log_start);
    end while (!(staged && holder.request != null) && slx_tb_cycle - start < 2000);
    cycles(50);
    accepted = operand_reads_accepted(readers, log_start);
    open = operand_reads_open(readers);
    words = holder.request == null ? -1 : int'(holder.request.sent);
    if (accepted < 2 || open == 0 || words != 0)
      slx_tb_error($sformatf(
                   "%s: at the first abort %0d operand reads of ctx 0 accepted and %0d open, %0d key words of ctx 1 taken (-1 without a request)",
                   name,
                   accepted,
                   open,
                   words
                   ));

    // the two aborts
    if (reader_first) begin
      abort_start(0, {name, ", ctx 0"});
      reader_span = spans.size() - 1;
      cycles(20);
      abort_start(1, {name, ", ctx 1"});
      holder_span = spans.size() - 1;
    end else begin
      abort_start(1, {name, ", ctx 1"});
      holder_span = spans.size() - 1;
      cycles(20);
      abort_start(0, {name, ", ctx 0"});
      reader_span = spans.size() - 1;
    end
    abort_wait(abort_timeout(), ended, holder_span);
    abort_wait(abort_timeout(), ended, reader_span);
    env.wait_all(20000);
    wait_quiet();

    // context 1 within its own bound, before any read of context 0 is answered
    for (int unsigned i = log_start; i < mem.log.size(); i++)
      if (mem.log[i].kind == ACC_R && in_operands(reader, mem.log[i].addr, 1)) begin
        if (first_beat == 0) first_beat = mem.log[i].cycle;
        last_beat = mem.log[i].cycle;
      end
    bound = unread_abort_bound();
    holder_start = spans[holder_span].start;
    if (holder.job.record_cycle == 0 || holder.job.record_cycle > holder_start + bound)
      slx_tb_error($sformatf(
                   "%s: ABORTED record of ctx 1 on AW %0d cycles after its abort write, bound %0d",
                   name,
                   holder.job.record_cycle == 0 ? -1 : int'(holder.job.record_cycle - holder_start),
                   bound
                   ));
    if (spans[holder_span].ended == 0 || spans[holder_span].last_aborting > holder_start + bound)
      slx_tb_error($sformatf(
                   "%s: ctx 1 read ABORTING %0d cycles after its abort write, bound %0d",
                   name,
                   spans[holder_span].last_aborting - holder_start,
                   bound
                   ));
    if (first_beat == 0 || spans[holder_span].ended == 0 || spans[holder_span].ended >= first_beat)
      slx_tb_error($sformatf(
                   "%s: abort of ctx 1 ended at %0d, first R beat of the operand reads of ctx 0 at %0d",
                   name,
                   spans[holder_span].ended,
                   first_beat
                   ));

    // context 0 only after its last R beat
    if (reader.record_cycle <= last_beat || spans[reader_span].ended <= last_beat)
      slx_tb_error($sformatf(
                   "%s: ctx 0 record on AW at %0d and ACTIVE at %0d, last R beat of its operand reads at %0d",
                   name,
                   reader.record_cycle,
                   spans[reader_span].ended,
                   last_beat
                   ));
    slx_tb_note($sformatf(
                "%s: ctx 1 record %0d and ACTIVE %0d cycles after its abort write (bound %0d), ctx 0 reads answered at %0d to %0d, its record at %0d and ACTIVE at %0d",
                name,
                holder.job.record_cycle - holder_start,
                spans[holder_span].ended - holder_start,
                bound,
                first_beat,
                last_beat,
                reader.record_cycle,
                spans[reader_span].ended
                ));
  endtask

  task test_abort_cross_reads();
    if (env.num_ctx < 2 || env.num_cores < 2) begin
      slx_tb_error("abort_cross_reads needs two cores and two contexts");
      return;
    end
    if (env.build_width < 256) begin
      slx_tb_error("abort_cross_reads: the job of ctx 0 is declared at w = 256, above the build width");
      return;
    end
    mem.set_latency(1, 8);
    mem.set_stalls(0);
    key.set_latency(5, 20);
    key.set_stalls(0);
    ctl.debug_en = 1'b1;
    wait_ready();
    env.setup(0);
    env.setup(1);

    cross_reads_round("abort_cross_reads ctx 0 first", 1);
    cross_reads_round("abort_cross_reads ctx 1 first", 0);

    // both contexts go on
    mem.read_extra = 0;
    for (int unsigned core = 0; core < env.num_cores; core++) halt_core(core, 0);
    env.submit(0, env.take("after the aborts"));
    env.submit(1, secret("after the aborts").job);
    env.submit(1, env.take("after the aborts"));
    env.finish();
  endtask

endclass
