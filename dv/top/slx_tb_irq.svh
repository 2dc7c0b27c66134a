  // INTERRUPT COALESCING
  // Edges from the edge that closes an event's handshake to the edge after
  // which irq_o has its new value.
  localparam int unsigned IrqRecordDelay = 2;  // record B handshake, also for the timer
  localparam int unsigned IrqWriteDelay = 1;  // IRQ_STATUS or IRQ_MASK write
  localparam int unsigned IrqRefusedDelay = 3;  // refused SQ_TAIL or CQ_HEAD write
  localparam int unsigned IrqSettle = 16;  // quiet cycles between the events of a phase

  typedef struct {
    longint unsigned cycle;
    int unsigned bit_index;
    bit enabled;
  } irq_event_t;

  int unsigned coal_limit = 1;  // COAL_COUNT, with 0 read as 1
  int unsigned coal_timeout = 0;
  bit [31:0] irq_enable = 0;
  int unsigned coal_pending[CtxMax];
  longint unsigned coal_first[CtxMax];
  bit coal_flags[CtxMax][$];  // irq flag of each submitted job, in order
  int unsigned coal_log = 0;  // next memory log entry for the model
  irq_event_t irq_due[$];
  bit [31:0] irq_status_model = 0;
  longint unsigned irq_rises[$];
  longint unsigned irq_falls[$];
  longint unsigned lite_b_rise;  // last edge after which s_axil_bvalid_o rose
  bit [31:0] irq_taken[$];  // IRQ_STATUS read by the handler after each rise
  bit irq_handler_on = 0;

  // Every edge of irq_o, by the clock edge after which it has its new value.
  task watch_irq();
    bit last = 0;
    bit b_last = 0;
    forever begin
      @(negedge ctl.clk);
      if (lite.vif.bvalid === 1'b1 && !b_last) lite_b_rise = slx_tb_cycle;
      b_last = lite.vif.bvalid === 1'b1;
      if ($isunknown(ctl.irq) && ctl.rst_n) slx_tb_error("irq_o unknown outside reset");
      if (ctl.irq === 1'b1 && !last) irq_rises.push_back(slx_tb_cycle);
      if (ctl.irq !== 1'b1 && last) irq_falls.push_back(slx_tb_cycle);
      last = ctl.irq === 1'b1;
    end
  endtask

  // Reads IRQ_STATUS, clears the enabled bits and expects irq_o to fall in
  // exactly the cycle in which the write's B rises.
  task serve_irq();
    bit [31:0] status;
    longint unsigned fall;
    forever begin
      @(negedge ctl.clk);
      if (!irq_handler_on || ctl.irq !== 1'b1) continue;
      lite.read_ok(REG_IRQ_STATUS, status);
      irq_taken.push_back(status);
      if ((status & irq_enable) == 0)
        slx_tb_error($sformatf("irq_o high with IRQ_STATUS %h, mask %h", status, irq_enable));
      lite.write_ok(REG_IRQ_STATUS, status & irq_enable);
      irq_status_model &= ~(status & irq_enable);
      fall = lite.write_cycle + IrqWriteDelay;
      while (slx_tb_cycle < fall + 1) @(negedge ctl.clk);
      if (irq_falls.size() == 0 || irq_falls[$] != fall)
        slx_tb_error($sformatf(
                     "irq_o fell at %0d, expected %0d after the IRQ_STATUS clear accepted at %0d",
                     irq_falls.size() != 0 ? irq_falls[$] : 0,
                     fall,
                     lite.write_cycle
                     ));
      if (lite_b_rise != fall)
        slx_tb_error($sformatf("s_axil_bvalid_o of the IRQ_STATUS clear rose at %0d, not with irq_o at %0d",
                               lite_b_rise, fall));
    end
  endtask

  // MODEL OF THE RULE
  // An event is kept with the edge after which irq_o must be high for it.
  function void raise(int unsigned bit_index, longint unsigned cycle);
    irq_due.push_back('{cycle, bit_index, irq_enable[bit_index]});
    irq_status_model[bit_index] = 1'b1;
    if (bit_index < 16) coal_pending[bit_index] = 0;
  endfunction

  // A timer reports every record up to C edges after the first, so it fires
  // once the records up to that edge are known.
  function void coal_timers(longint unsigned known);
    if (coal_timeout == 0) return;
    for (int unsigned c = 0; c < env.num_ctx; c++)
    if (coal_pending[c] != 0 && coal_first[c] + coal_timeout <= known) begin
      slx_tb_cover_note(COVER_IRQ, 2, coal_limit, coal_timeout, irq_enable[c]);
      raise(c, coal_first[c] + coal_timeout + IrqRecordDelay);
    end
  endfunction

  // Applies the rule to the record responses logged up to the given edge.
  function void coalesce_until(longint unsigned now);
    while (coal_log < mem.log.size() && mem.log[coal_log].cycle <= now) begin
      slx_tb_access_t entry = mem.log[coal_log];
      coal_log++;
      if (entry.kind != ACC_B) continue;
      for (int unsigned c = 0; c < env.num_ctx; c++) begin
        slx_tb_ctx context_model = env.ctx[c];
        bit flag;
        if (!context_model.active || entry.addr < context_model.cq_base ||
            entry.addr >= context_model.cq_base + 16 * context_model.cq_size())
          continue;
        coal_timers(entry.cycle - 1);
        flag = coal_flags[c].size() != 0 ? coal_flags[c].pop_front() : 1'b0;

        // a record write answered with an error sets the error bit and does not count
        if (entry.resp != RESP_OKAY) begin
          raise(16 + c, entry.cycle + IrqRecordDelay);
          continue;
        end
        coal_pending[c]++;
        if (coal_pending[c] == 1) coal_first[c] = entry.cycle;
        if (flag || coal_pending[c] >= coal_limit) begin
          slx_tb_cover_note(COVER_IRQ, flag ? 1 : 0, coal_limit, coal_timeout, irq_enable[c]);
          raise(c, entry.cycle + IrqRecordDelay);
        end
      end
    end
    coal_timers(now);
  endfunction

  task model_irq();
    forever begin
      @(negedge ctl.clk);
      coalesce_until(slx_tb_cycle - 1);
    end
  endtask

  // SETTINGS
  task set_coalescing(int unsigned count, int unsigned timeout);
    for (int unsigned c = 0; c < env.num_ctx; c++)
      if (coal_pending[c] != 0)
        slx_tb_error($sformatf("ctx %0d has %0d records pending at a setting change", c, coal_pending[c]));
    lite.write_ok(REG_COAL_COUNT, count);
    lite.write_ok(REG_COAL_TIMEOUT, timeout);
    coal_limit   = count == 0 ? 1 : count;
    coal_timeout = timeout;
  endtask

  task set_irq_mask(bit [31:0] value);
    lite.write_ok(REG_IRQ_MASK, value);
    irq_enable = value;
  endtask

  // JOBS
  task irq_jobs(int unsigned c, int unsigned count, bit one_by_one = 0, bit flag_last = 0);
    for (int unsigned i = 0; i < count; i++) begin
      slx_tb_job job = env.take("coalescing");
      if (flag_last && i == count - 1) job.control[6] = 1'b1;
      coal_flags[c].push_back(job.control[6]);
      env.submit(c, job, one_by_one);
      if (one_by_one) begin
        env.wait_all(100000);
        cycles(4 * IrqSettle);
      end
    end
    if (!one_by_one) env.ctx[c].ring();
  endtask

  // Waits for every record and for settle more cycles, then matches the rises of
  // irq_o with the enabled events of the model, one for one and to the cycle.
  task irq_check(string phase, int unsigned settle = 4 * IrqSettle);
    bit [31:0] status;
    int unsigned matched = 0;
    env.wait_all(100000);
    cycles(settle);
    coalesce_until(slx_tb_cycle - 1);
    foreach (irq_due[i]) begin
      if (!irq_due[i].enabled) continue;
      if (matched >= irq_rises.size()) begin
        slx_tb_error($sformatf("%s: no irq_o rise for bit %0d due at %0d", phase, irq_due[i].bit_index, irq_due[i].cycle
                     ));
        continue;
      end
      if (irq_rises[matched] != irq_due[i].cycle)
        slx_tb_error($sformatf(
                     "%s: irq_o rose at %0d for bit %0d, expected at %0d",
                     phase,
                     irq_rises[matched],
                     irq_due[i].bit_index,
                     irq_due[i].cycle
                     ));
      else if (matched < irq_taken.size() && !irq_taken[matched][irq_due[i].bit_index])
        slx_tb_error($sformatf(
                     "%s: IRQ_STATUS %h after the rise at %0d lacks bit %0d",
                     phase,
                     irq_taken[matched],
                     irq_rises[matched],
                     irq_due[i].bit_index
                     ));
      matched++;
    end
    for (int unsigned i = matched; i < irq_rises.size(); i++)
      slx_tb_error($sformatf("%s: irq_o rose at %0d with no event due", phase, irq_rises[i]));
    lite.read_ok(REG_IRQ_STATUS, status);
    if (status != irq_status_model)
      slx_tb_error($sformatf("%s: IRQ_STATUS %h, expected %h", phase, status, irq_status_model));
    slx_tb_note($sformatf("%s: %0d events, %0d irq_o rises", phase, irq_due.size(), irq_rises.size()));
    irq_due.delete();
    irq_rises.delete();
    irq_falls.delete();
    irq_taken.delete();
  endtask

  // TEST
  task test_irq();
    bit [31:0] value;
    slx_tb_job rejected;
    slx_tb_job skipped[$];
    if (env.num_ctx < 2) begin
      slx_tb_error("irq needs two contexts");
      return;
    end
    mem.set_latency(20, 40);
    mem.set_stalls(10);
    lite.max_delay = 0;
    wait_ready();
    env.setup(0);
    env.setup(1);
    coal_log = mem.log.size();
    irq_handler_on = 1;
    fork
      watch_irq();
      serve_irq();
      model_irq();
    join_none
    set_irq_mask(32'h1);

    // every record raises the bit with a count of 1 or 0
    set_coalescing(1, 0);
    irq_jobs(0, 3, 1);
    irq_check("count 1");
    set_coalescing(0, 0);
    irq_jobs(0, 3, 1);
    irq_check("count 0");

    // count reached first, and the event restarts the timer
    set_coalescing(3, 3000);
    irq_jobs(0, 3);
    irq_check("count before timeout", 3000 + 4 * IrqSettle);

    // timer first, then a lone record on a fresh timer
    set_coalescing(8, 1500);
    irq_jobs(0, 2);
    irq_check("timeout before count", 1500 + 4 * IrqSettle);
    irq_jobs(0, 1);
    irq_check("timeout of one record", 1500 + 4 * IrqSettle);

    // a timeout of 0 waits for the count
    set_coalescing(3, 0);
    irq_jobs(0, 2);
    irq_check("timeout 0, count not reached", 3000);
    irq_jobs(0, 1);
    irq_check("timeout 0, count reached");

    // the irq flag reports at once and restarts the count
    set_coalescing(4, 0);
    irq_jobs(0, 2, 1, 1);
    irq_check("irq flag");
    irq_jobs(0, 4, 1);
    irq_check("count after irq flag");

    // a rejected descriptor's record counts like any other
    set_coalescing(2, 0);
    rejected = dummy("rejected");
    void'(corrupt(rejected, "opcode0"));
    coal_flags[0].push_back(1'b0);
    env.submit(0, rejected);
    env.wait_all(100000);
    irq_jobs(0, 1, 1);
    irq_check("rejected descriptor counted");

    // each context counts its own records
    set_coalescing(2, 0);
    set_irq_mask(32'h3);
    irq_jobs(0, 1, 1);
    irq_jobs(1, 1, 1);
    irq_check("one record per context");
    irq_jobs(0, 1, 1);
    irq_check("second record of ctx 0");
    irq_jobs(1, 1, 1);
    irq_check("second record of ctx 1");

    // masked bits are set but keep irq_o low, and W1C clears only the bits written
    set_coalescing(1, 0);
    set_irq_mask(32'h0);
    irq_jobs(0, 1, 1);
    irq_jobs(1, 1, 1);
    irq_check("masked");
    lite.write_ok(REG_IRQ_STATUS, 32'h0);
    lite.expect_read(REG_IRQ_STATUS, 32'h3);
    lite.write_ok(REG_IRQ_STATUS, 32'h2);
    irq_status_model[1] = 1'b0;
    lite.expect_read(REG_IRQ_STATUS, 32'h1);
    set_irq_mask(32'h1);
    irq_due.push_back('{lite.write_cycle + IrqWriteDelay, 0, 1'b1});
    irq_check("mask set on a pending bit");

    // a context error sets its bit at once, whatever the coalescing
    set_coalescing(255, 0);
    set_irq_mask(32'h1 << 17);
    lite.write_refused(env.ctx[1].addr(REG_SQ_TAIL), 2 * env.ctx[1].sq_size());
    irq_due.push_back('{lite.write_cycle + IrqRefusedDelay, 17, 1'b1});
    irq_status_model[17] = 1'b1;
    irq_check("error bit");
    env.ctx[1].expect_state(CTX_ERROR);
    env.ctx[1].wait_idle(20000);
    env.ctx[1].settle(skipped);
    env.ctx[1].disable_ctx();
    env.ctx[1].enable();

    irq_handler_on = 0;
    set_irq_mask(32'h0);
    lite.read_ok(REG_IRQ_STATUS, value);
    lite.write_ok(REG_IRQ_STATUS, value);
    env.finish();
  endtask
