// Top-level test of malformed pointer writes placed across the end of an abort

class slx_tb_race_tests extends slx_tb_record_tests;

  localparam int RaceBefore = 8;  // check cycle of the first write, in cycles before the first ACTIVE cycle
  localparam int RaceAfter = 4;  // check cycle of the last write, in cycles after it
  localparam int unsigned RaceJobs = 4;
  localparam int unsigned RingBits = 4;  // log2 of both ring sizes
  localparam int unsigned RaceLatency = 20;
  localparam int unsigned RecordDelay = 200;  // extra latency of record writes, so that the abort lasts

  typedef struct {
    slx_tb_access_e kind;
    bit [63:0] addr;
    longint offset;  // edges after the abort write
  } race_access_t;

  slx_tb_job race_jobs[$];
  longint unsigned abort_edge;  // edge at which the abort write had AW and W
  longint unsigned abort_lead;  // edges from the reset release to the abort write
  int unsigned abort_log;  // first memory log entry after the abort write
  race_access_t reference[$];  // memory accesses of the first run, by edges after the abort
  longint reference_lead;
  longint end_offset;  // first edge after which CTX_STATUS holds ACTIVE, counted from the abort write
  longint window_end;  // last edge compared with the first run, counted from the abort write

  function new(slx_tb_env env, virtual slx_tb_ctl_if ctl, int unsigned seed);
    super.new(env, ctl, seed);
  endfunction

  task run(string name);
    case (name)
      "abort_pointer_race": test_abort_pointer_race();
      default: slx_tb_error($sformatf("unknown race test %s", name));
    endcase
    key.finish();
  endtask

  // EXACT REGISTER ACCESSES
  // Valid is raised for the cycle that closes at the given edge, with the
  // response ready already high. The handshake edge is reported, which is
  // later than asked when ready was low.
  task write_at(longint unsigned target, bit [11:0] addr, bit [31:0] data, output longint unsigned accepted,
                output longint unsigned b_rise, output int resp);
    virtual slx_tb_axil_if vif = lite.vif;
    longint unsigned aw_edge = 0;
    longint unsigned w_edge = 0;
    lite.write_lock.get();
    if (slx_tb_cycle >= target)
      slx_tb_error($sformatf("write of %h asked for edge %0d at edge %0d", addr, target, slx_tb_cycle));
    while (slx_tb_cycle + 1 < target) @(negedge vif.clk);
    vif.awvalid = 1'b1;
    vif.awaddr = addr;
    vif.wvalid = 1'b1;
    vif.wdata = data;
    vif.wstrb = 4'hF;
    vif.bready = 1'b1;
    resp = RESP_RESET;
    b_rise = 0;
    for (int unsigned count = 0; count <= lite.timeout; count++) begin
      @(negedge vif.clk);
      if (vif.awvalid && vif.aw_fire_q) begin
        aw_edge = slx_tb_cycle;
        vif.awvalid = 1'b0;
      end
      if (vif.wvalid && vif.w_fire_q) begin
        w_edge = slx_tb_cycle;
        vif.wvalid = 1'b0;
      end
      if (vif.bvalid === 1'b1 && b_rise == 0) b_rise = slx_tb_cycle;
      if (vif.b_fire_q) begin
        resp = vif.bresp_q;
        break;
      end
    end
    if (resp == RESP_RESET) slx_tb_error($sformatf("register write %h: no B response", addr));
    accepted = aw_edge > w_edge ? aw_edge : w_edge;
    vif.awvalid = 1'b0;
    vif.wvalid = 1'b0;
    vif.bready = 1'b0;
    lite.write_lock.put();
  endtask

  task read_at(longint unsigned target, bit [11:0] addr, output longint unsigned accepted, output bit [31:0] data);
    virtual slx_tb_axil_if vif = lite.vif;
    int resp = RESP_RESET;
    lite.read_lock.get();
    if (slx_tb_cycle >= target)
      slx_tb_error($sformatf("read of %h asked for edge %0d at edge %0d", addr, target, slx_tb_cycle));
    while (slx_tb_cycle + 1 < target) @(negedge vif.clk);
    vif.arvalid = 1'b1;
    vif.araddr = addr;
    vif.rready = 1'b1;
    accepted = 0;
    data = '0;
    for (int unsigned count = 0; count <= lite.timeout; count++) begin
      @(negedge vif.clk);
      if (vif.arvalid && vif.ar_fire_q) begin
        accepted = slx_tb_cycle;
        vif.arvalid = 1'b0;
      end
      if (vif.r_fire_q) begin
        resp = vif.rresp_q;
        data = vif.rdata_q;
        break;
      end
    end
    if (resp != RESP_OKAY) slx_tb_error($sformatf("register read %h answered %0d", addr, resp));
    vif.arvalid = 1'b0;
    vif.rready  = 1'b0;
    lite.read_lock.put();
  endtask

  // ONE RUN
  // Every run starts from reset with the same jobs in the same buffers and a
  // memory without stalls or random latency, so that the abort ends at the
  // same edge in every run. Four jobs are posted, and the abort is written
  // once the operands of the first are read.
  task race_start(string name);
    longint unsigned b_rise;
    int resp;
    reset_engine(8);
    wait_ready();
    env.setup(0, RingBits, RingBits);
    lite.write_ok(REG_IRQ_MASK, 32'h0001_0000);
    foreach (race_jobs[i]) env.submit(0, race_jobs[i], 0);
    env.ctx[0].ring();
    wait_until_staged(race_jobs[0]);
    abort_log = mem.log.size();
    write_at(slx_tb_cycle + 2, env.ctx[0].addr(REG_CTX_CTRL), 32'h0000_0103, abort_edge, b_rise, resp);
    if (resp != RESP_OKAY) slx_tb_error($sformatf("%s: abort write answered %0d", name, resp));
    abort_lead = abort_edge - release_cycle;
  endtask

  function void log_accesses(longint unsigned last, output race_access_t accesses[$]);
    accesses.delete();
    for (int unsigned i = abort_log; i < mem.log.size(); i++)
    if (mem.log[i].cycle <= last)
      accesses.push_back('{mem.log[i].kind, mem.log[i].addr, longint'(mem.log[i].cycle - abort_edge)});
  endfunction

  // The run must repeat the first one up to the end of the window, or its
  // expectation, taken from the first run, does not hold.
  task check_identical(string name);
    race_access_t accesses[$];
    longint unsigned last = abort_edge + window_end;
    while (slx_tb_cycle <= last + 2) cycles(1);
    log_accesses(last, accesses);
    if (abort_lead != reference_lead)
      slx_tb_error(
          $sformatf(
          "%s: abort written %0d edges after the release, %0d in the first run", name, abort_lead, reference_lead));
    if (accesses.size() != reference.size()) begin
      slx_tb_error(
          $sformatf(
          "%s: %0d memory accesses in the window, %0d in the first run", name, accesses.size(), reference.size()));
      return;
    end
    foreach (accesses[i])
      if (accesses[i].kind != reference[i].kind || accesses[i].addr != reference[i].addr ||
        accesses[i].offset != reference[i].offset) begin
        slx_tb_error($sformatf(
                     "%s: memory access %0d (%s %h at abort + %0d) differs from the first run (%s %h at abort + %0d)",
                     name,
                     i,
                     accesses[i].kind.name(),
                     accesses[i].addr,
                     accesses[i].offset,
                     reference[i].kind.name(),
                     reference[i].addr,
                     reference[i].offset
                     ));
        return;
      end
  endtask

  // END OF THE ABORT
  // A read accepted at edge e returns the state held in the cycle after e,
  // which is also the check cycle of a pointer write accepted at e. The
  // first run polls CTX_STATUS back to back, and further runs read once at
  // each edge the polling skipped.
  task measure_end();
    bit [31:0] value;
    longint unsigned accepted;
    longint unsigned last_aborting = 0;
    longint unsigned first_active = 0;
    longint last_offset;
    longint active_offset;
    longint last_response = 0;

    race_start("end of the abort, polled");
    reference_lead = abort_lead;
    forever begin
      read_at(slx_tb_cycle + 1, env.ctx[0].addr(REG_CTX_STATUS), accepted, value);
      if (value[1:0] != CTX_ABORTING) break;
      last_aborting = accepted;
      if (accepted - abort_edge > abort_timeout()) break;
    end
    if (value[1:0] != CTX_ACTIVE) begin
      slx_tb_error($sformatf("the abort did not end in ACTIVE (status %h at edge %0d)", value, accepted));
      return;
    end
    if (last_aborting == 0) slx_tb_error("no read saw ABORTING");
    first_active = accepted;
    end_offset   = first_active - abort_edge;
    window_end   = end_offset + RaceAfter + 8;
    while (slx_tb_cycle <= abort_edge + window_end + 2) cycles(1);
    log_accesses(abort_edge + window_end, reference);

    last_offset   = last_aborting - abort_edge;
    active_offset = end_offset;
    for (longint offset = last_offset + 1; offset < active_offset; offset++) begin
      string name = $sformatf("end of the abort, read at abort + %0d", offset);
      race_start(name);
      read_at(abort_edge + offset, env.ctx[0].addr(REG_CTX_STATUS), accepted, value);
      if (accepted != abort_edge + offset)
        slx_tb_error($sformatf("%s: AR accepted at abort + %0d", name, accepted - abort_edge));
      if (value[1:0] == CTX_ACTIVE && offset < end_offset) end_offset = offset;
      else if (value[1:0] == CTX_ABORTING && offset > end_offset)
        slx_tb_error($sformatf("%s: ABORTING after ACTIVE was read at abort + %0d", name, end_offset));
      else if (value[1:0] != CTX_ABORTING && value[1:0] != CTX_ACTIVE)
        slx_tb_error($sformatf("%s: status %h", name, value));
      check_identical(name);
    end
    foreach (reference[i]) if (reference[i].kind == ACC_B) last_response = reference[i].offset;
    slx_tb_note($sformatf(
                "abort_pointer_race: abort written %0d edges after the release, last record B at abort + %0d",
                reference_lead,
                last_response
                ));
    slx_tb_note($sformatf(
                "abort_pointer_race: polled ABORTING at abort + %0d and ACTIVE at abort + %0d, E after edge abort + %0d",
                last_offset,
                active_offset,
                end_offset
                ));
  endtask

  // Cycle named from E, the first cycle in which CTX_STATUS holds ACTIVE.
  function string from_end(longint cycles_after);
    if (cycles_after < 0) return $sformatf("E - %0d", -cycles_after);
    return $sformatf("E + %0d", cycles_after);
  endfunction

  // POINTER WRITE ACROSS THE END
  // The write and a CTX_STATUS read are placed at the same edge e. The state
  // of the check cycle decides: ABORTING refuses the write without a state
  // change, ACTIVE refuses it and enters ERROR. Either way the error bit is
  // set, so irq_o rises exactly IrqRefusedDelay edges after e and B is SLVERR.
  task race_write(bit [11:0] offset, bit [31:0] value, string label, longint delta);
    string name = $sformatf("%s, check cycle %s", label, from_end(delta));
    longint unsigned target;
    longint unsigned accepted;
    longint unsigned read_edge;
    longint unsigned b_rise;
    longint unsigned irq_edge = 0;
    bit [31:0] check_state;
    bit [31:0] status;
    bit [31:0] control;
    bit [31:0] irq_status;
    int resp;
    int unsigned rises;
    bit check_active;
    slx_ctx_state_e expected;
    slx_ctx_state_e seen_state;
    string seen_irq;
    string seen_response;
    string check_name;

    race_start(name);
    target = abort_edge + end_offset + delta;
    if (ctl.irq !== 1'b0) slx_tb_error($sformatf("%s: irq_o high before the write", name));
    rises = irq_rises.size();
    fork
      write_at(target, env.ctx[0].addr(offset), value, accepted, b_rise, resp);
      read_at(target, env.ctx[0].addr(REG_CTX_STATUS), read_edge, check_state);
    join
    check_active = accepted >= abort_edge + end_offset;
    expected = check_active ? CTX_ERROR : CTX_ACTIVE;
    if (check_active) check_name = "ACTIVE";
    else check_name = "ABORTING";

    // response and error bit
    while (slx_tb_cycle < accepted + IrqRefusedDelay + 8) cycles(1);
    check_identical(name);
    if (irq_rises.size() > rises) irq_edge = irq_rises[rises];
    if (resp != RESP_SLVERR)
      slx_tb_error($sformatf("%s: write accepted at edge %0d answered %0d", name, accepted, resp));
    if (b_rise != accepted + 2)
      slx_tb_error($sformatf("%s: BVALID rose after edge %0d, expected %0d", name, b_rise, accepted + 2));
    if (irq_rises.size() != rises + 1 || irq_edge != accepted + IrqRefusedDelay)
      slx_tb_error($sformatf(
                   "%s: write accepted at edge %0d, irq_o rose %0d times, first after edge %0d, expected once after %0d",
                   name,
                   accepted,
                   irq_rises.size() - rises,
                   irq_edge,
                   accepted + IrqRefusedDelay
                   ));
    if (accepted != target) slx_tb_note($sformatf("%s: write accepted %0d edges late", name, accepted - target));
    if (read_edge != accepted)
      slx_tb_note($sformatf("%s: CTX_STATUS read accepted at edge %0d, the write at %0d", name, read_edge, accepted));
    else if (check_state[1:0] != (check_active ? CTX_ACTIVE : CTX_ABORTING))
      slx_tb_error($sformatf(
                   "%s: CTX_STATUS read with the write reads %h, the first run gave state %0d for that cycle",
                   name,
                   check_state,
                   check_active ? CTX_ACTIVE : CTX_ABORTING
                   ));

    // state some cycles later
    cycles(32);
    env.ctx[0].read_status(status);
    lite.read_ok(env.ctx[0].addr(REG_CTX_CTRL), control);
    lite.read_ok(REG_IRQ_STATUS, irq_status);
    if (status[1:0] != expected)
      slx_tb_error($sformatf(
                   "%s: write accepted at edge %0d with the check cycle in %s, ctx 0 in state %0d, expected %0d",
                   name,
                   accepted,
                   check_name,
                   status[1:0],
                   expected
                   ));
    if (control[1]) slx_tb_error($sformatf("%s: CTX_CTRL.abort still reads 1", name));
    if (!irq_status[16]) slx_tb_error($sformatf("%s: IRQ_STATUS %h without the error bit of ctx 0", name, irq_status));
    seen_state = slx_ctx_state_e'(status[1:0]);
    seen_irq = irq_edge == 0 ? "none" : $sformatf("t + %0d", irq_edge - accepted + 1);
    seen_response = resp == RESP_SLVERR ? "SLVERR" : $sformatf("response %0d", resp);
    $display("SLX_RACE %s: t = %s, check cycle in %s, expected %s SLVERR irq t + %0d, seen %s %s irq %s", name,
             from_end(longint'(accepted - abort_edge) - end_offset - 1), check_name, expected.name(),
             IrqRefusedDelay + 1, seen_state.name(), seen_response, seen_irq);
  endtask

  task test_abort_pointer_race();
    lite.max_delay = 0;
    mem.set_latency(RaceLatency, RaceLatency);
    mem.set_stalls(0);
    fork
      watch_irq();
    join_none
    for (int unsigned i = 0; i < RaceJobs; i++) begin
      slx_tb_job job = env.take("in flight at the abort");
      job.may_abort = 1;
      job.may_skip  = 1;
      race_jobs.push_back(job);
    end
    mem.add_slow(env.ring_base(0, 1), env.ring_base(0, 1) + (16 << RingBits), RecordDelay);

    measure_end();
    if (end_offset < RaceBefore + 4) begin
      slx_tb_error($sformatf("the abort ends %0d edges after its write, too early for the sweep", end_offset));
      return;
    end

    // malformed completion head, then malformed doorbell
    for (longint delta = -RaceBefore; delta <= RaceAfter; delta++)
      race_write(REG_CQ_HEAD, 2 << RingBits, "CQ_HEAD = 2Sc", delta);
    for (longint delta = -RaceBefore; delta <= RaceAfter; delta++)
      race_write(REG_SQ_TAIL, 2 << RingBits, "SQ_TAIL = 2S", delta);
    if (!mem.idle()) slx_tb_error("memory transfers still open at the end");
  endtask

endclass
