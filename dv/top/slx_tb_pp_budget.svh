  // PRE- AND POST-PROCESSING BUDGET
  // Jobs run one at a time against a memory of fixed latency without stalls,
  // so the span from a job's last operand beat on R to the first AW of its
  // result holds no queueing. The span less the T + 2 update cycles of the
  // model must stay within the budget.
  localparam int unsigned ProcessingBudget = 160;
  localparam int unsigned UpdateLag = 2;

  function automatic bit in_buffer(bit [63:0] addr, bit [63:0] base, int unsigned bytes);
    return addr >= base && addr < base + bytes;
  endfunction

  // Core whose result offer began inside the span, or -1.
  function automatic int offer_core(longint unsigned low, longint unsigned high);
    for (int unsigned c = 0; c < env.num_cores; c++) begin
      foreach (slx_tb_offers[c][k]) begin
        if (slx_tb_offers[c][k].first > low && slx_tb_offers[c][k].first <= high) return c;
      end
    end
    return -1;
  endfunction

  task test_pp_budget();
    slx_tb_ctx ctx0 = env.ctx[0];
    int unsigned jobs[int unsigned];
    int unsigned worst[int unsigned];
    longint unsigned total[int unsigned];
    int unsigned core_jobs[CoresMax];
    int unsigned opcodes[2] = '{OP_XGCD, OP_INV};

    if (env.build_width != 1024)
      slx_tb_error($sformatf("pp_budget: build width %0d, the budget is set at 1024", env.build_width));
    mem.set_latency(40, 40);
    mem.set_stalls(0);
    env.consumer_on = 0;
    wait_ready();
    env.setup(0);

    for (int unsigned n = 0; env.vectors.size() != 0; n++) begin
      slx_tb_job job = env.take("budget");
      longint unsigned start;
      longint unsigned last_read = 0;
      longint unsigned first_write = 0;
      longint spent;
      int core;
      int unsigned size = job.operand_bytes();

      if (job.ct || !(job.exp_status inside {ST_DONE, ST_NOT_INVERTIBLE}))
        slx_tb_error($sformatf("pp_budget: job %0d is not a fast job with a result", n));

      // one job, up to its record
      env.submit(0, job);
      start = slx_tb_cycle;
      while (job.record_cycle == 0 && slx_tb_cycle - start < 100000) cycles(10);
      while (ctx0.pending.size() != 0 && slx_tb_cycle - start < 100000) begin
        ctx0.consume();
        cycles(10);
      end
      if (ctx0.pending.size() != 0) begin
        slx_tb_error($sformatf("pp_budget: job %0d has no record after 100000 cycles", n));
        break;
      end

      // span at the ports
      for (int unsigned i = job.log_start; i < mem.log.size(); i++) begin
        slx_tb_access_t entry = mem.log[i];
        bit operand = in_buffer(entry.addr, job.a_addr, size) || in_buffer(entry.addr, job.b_addr, size);
        bit result = in_buffer(entry.addr, job.res_addr, job.result_bytes());
        if (entry.kind == ACC_R && operand) last_read = entry.cycle;
        if (entry.kind == ACC_AW && result && first_write == 0) first_write = entry.cycle;
      end
      if (last_read == 0 || first_write == 0) begin
        slx_tb_error($sformatf("pp_budget: job %0d shows no operand beat or no result AW", n));
        continue;
      end
      spent = longint'(first_write) - longint'(last_read) - longint'(job.iterations + UpdateLag);
      core  = offer_core(last_read, first_write);
      if (core >= 0) core_jobs[core]++;
      slx_tb_note($sformatf(
                  "pp_budget: job %0d op %0d core %0d T %0d, last R %0d, result AW %0d, %0d cycles beyond T + 2",
                  n,
                  job.opcode,
                  core,
                  job.iterations,
                  last_read,
                  first_write,
                  spent
                  ));
      if (spent < 0) begin
        slx_tb_error($sformatf("pp_budget: job %0d has its result AW inside its T + 2 update cycles", n));
        continue;
      end
      if (spent > ProcessingBudget)
        slx_tb_error($sformatf(
                     "pp_budget: job %0d op %0d T %0d spends %0d cycles, above %0d",
                     n,
                     job.opcode,
                     job.iterations,
                     spent,
                     ProcessingBudget
                     ));
      if (!jobs.exists(job.opcode)) begin
        jobs[job.opcode]  = 0;
        worst[job.opcode] = 0;
        total[job.opcode] = 0;
      end
      jobs[job.opcode]++;
      total[job.opcode] += spent;
      if (spent > worst[job.opcode]) worst[job.opcode] = spent;
    end

    // worst and mean per opcode
    foreach (core_jobs[c])
      if (c < env.num_cores) slx_tb_note($sformatf("pp_budget: core %0d ran %0d jobs", c, core_jobs[c]));
    foreach (opcodes[i]) begin
      int unsigned opcode = opcodes[i];
      string name = opcode == OP_XGCD ? "XGCD" : "INV";
      if (!jobs.exists(opcode)) begin
        slx_tb_error($sformatf("pp_budget: no %s job measured", name));
        continue;
      end
      slx_tb_note($sformatf(
                  "pp_budget: %s %0d jobs, worst %0d, mean %.1f cycles beyond T + 2, budget %0d",
                  name,
                  jobs[opcode],
                  worst[opcode],
                  real'(total[opcode]) / jobs[opcode],
                  ProcessingBudget
                  ));
    end
    env.finish();
  endtask
