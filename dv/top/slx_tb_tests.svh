// Top-level tests, selected by name

typedef class slx_tb_abort_tests;
typedef class slx_tb_key_race_tests;
typedef class slx_tb_slot_tests;
typedef class slx_tb_key_out_tests;
typedef class slx_tb_key_out_edge_tests;
typedef class slx_tb_record_tests;
typedef class slx_tb_race_tests;
typedef class slx_tb_regs_tests;

class slx_tb_tests;

  slx_tb_env env;
  slx_tb_mem mem;
  slx_tb_lite lite;
  virtual slx_tb_ctl_if ctl;
  slx_tb_rng rng;

  function new(slx_tb_env env, virtual slx_tb_ctl_if ctl, int unsigned seed);
    this.env = env;
    this.mem = env.mem;
    this.lite = env.lite;
    this.ctl = ctl;
    rng = new(seed * 7 + 3);
  endfunction

  task run(string name);
    case (name)
      "smoke": test_smoke();
      "regs": test_regs();
      "directed": test_directed();
      "random_jobs": test_random_jobs();
      "bad_operands": test_bad_operands();
      "bad_desc": test_bad_desc();
      "read_errors": test_read_errors();
      "write_errors": test_write_errors();
      "bad_doorbell": test_bad_doorbell();
      "cq_full": test_cq_full();
      "abort": test_abort();
      "abort_idle": test_abort_idle();
      "record_decerr": test_record_decerr();
      "ring_two": test_ring_two();
      "reset_traffic": test_reset_traffic();
      "finding2": test_finding2();
      "finding4": test_finding4();
      "ct_compare": test_ct_compare();
      "sustained": test_sustained();
      "pp_budget": test_pp_budget();
      "debug_regs": test_debug_regs();
      "key_basic", "key_framing", "key_dropped", "key_timeout", "key_abort", "key_result_id", "key_reset_sweep",
      "key_slverr", "key_ct", "key_debug", "key_stale", "key_halt_race", "key_withdraw",
      "key_timeout_edge": begin
        slx_tb_key_tests key_tests = new(env, ctl, rng.next32());
        key_tests.run(name);
      end
      "debug_step", "debug_halt_resume", "debug_refused", "debug_secret", "debug_permission", "debug_reset":
      slx_tb_dbg_run(env, ctl, rng.next32(), name);
      "zeroize": begin
        slx_tb_zero_tests zero_tests = new(env, ctl, rng.next32());
        zero_tests.test_zeroize();
      end
      "zeroize_scan": begin
        slx_tb_zero_tests zero_tests = new(env, ctl, rng.next32());
        zero_tests.test_zeroize_scan();
      end
      "irq": test_irq();
      "irq_race": test_irq_race();
      "irq_timeout": test_irq_timeout();
      "irq_timeout_edit": test_irq_timeout_edit();
      "irq_count": test_irq_count();
      "irq_wrap": test_irq_wrap();
      "reorder": test_reorder();
      "abort_blocked", "abort_key", "abort_halted", "abort_flood", "abort_error", "weights": begin
        slx_tb_abort_tests abort_tests = new(env, ctl, rng.next32());
        abort_tests.run(name);
      end
      "key_stale_wait", "key_stale_held", "key_halt_cycle", "key_abort_held", "key_stale_reuse": begin
        slx_tb_key_race_tests race_tests = new(env, ctl, rng.next32());
        race_tests.run(name);
      end
      "result_slots": begin
        slx_tb_slot_tests slot_tests = new(env, ctl, rng.next32());
        slot_tests.run(name);
      end
      "key_out_stuck", "key_out_stuck_mid", "key_out_abort": begin
        slx_tb_key_out_tests out_tests = new(env, ctl, rng.next32());
        out_tests.run(name);
      end
      "key_out_edge", "key_out_ct": begin
        slx_tb_key_out_edge_tests edge_tests = new(env, ctl, rng.next32());
        edge_tests.run(name);
      end
      "read_error_drain", "abort_reads", "doorbell_disabled", "doorbell_aborting", "cq_two_bad", "halted_abort",
      "abort_cross_reads": begin
        slx_tb_record_tests record_tests = new(env, ctl, rng.next32());
        record_tests.run(name);
      end
      "abort_pointer_race": begin
        slx_tb_race_tests pointer_tests = new(env, ctl, rng.next32());
        pointer_tests.run(name);
      end
      "regs_order": begin
        slx_tb_regs_tests regs_tests = new(env, ctl, rng.next32());
        regs_tests.run(name);
      end
      default: slx_tb_error($sformatf("unknown test %s", name));
    endcase
  endtask

  // HELPERS
  task cycles(int unsigned count);
    repeat (count) @(negedge ctl.clk);
  endtask

  longint unsigned release_cycle;  // last rising edge before reset was released

  task reset_engine(int unsigned length);
    @(negedge ctl.clk);
    env.consumer_on = 0;
    ctl.rst_n = 1'b0;
    repeat (length) @(negedge ctl.clk);
    env.forget();
    ctl.rst_n = 1'b1;
    release_cycle = slx_tb_cycle;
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

  task wait_state(int unsigned c, slx_ctx_state_e state, int unsigned timeout);
    bit [31:0] value;
    longint unsigned start = slx_tb_cycle;
    forever begin
      env.ctx[c].read_status(value);
      if (value[1:0] == state) break;
      if (slx_tb_cycle - start > timeout) begin
        slx_tb_error($sformatf("ctx %0d state %0d, expected %0d within %0d cycles", c, value[1:0], state, timeout));
        break;
      end
      cycles(10);
    end
  endtask

  // A job whose descriptor is never run, on width 64 buffers of its own.
  function slx_tb_job dummy(string name);
    slx_tb_job job = new();
    void'(job.parse("1 0 40 3 5 0 1 0 2 1 1 0 3 0 0"));
    job.name = name;
    env.place(job);
    return job;
  endfunction

  // Breaks one descriptor field and returns the status that must be reported.
  function int unsigned corrupt(slx_tb_job job, string kind);
    int unsigned code;
    case (kind)
      "opcode0": begin
        job.control[3:0] = 4'd0;
        code = ST_BAD_OPCODE;
      end
      "opcode3": begin
        job.control[3:0] = 4'd3;
        code = ST_BAD_OPCODE;
      end
      "opcode15": begin
        job.control[3:0] = 4'd15;
        code = ST_BAD_OPCODE;
      end
      "width0": begin
        job.control[27:16] = 12'd0;
        code = ST_BAD_WIDTH;
      end
      "width63": begin
        job.control[27:16] = 12'd63;
        code = ST_BAD_WIDTH;
      end
      "width_over": begin
        job.control[27:16] = env.build_width + 1;
        code = ST_BAD_WIDTH;
      end
      "width_max": begin
        job.control[27:16] = 12'hFFF;
        code = ST_BAD_WIDTH;
      end
      "a_align": begin
        job.a_addr += 8;
        code = ST_BAD_BUFFER;
      end
      "b_align": begin
        job.b_addr += 4;
        code = ST_BAD_BUFFER;
      end
      "res_align": begin
        job.res_addr += 1;
        code = ST_BAD_BUFFER;
      end
      "a_zero": begin
        job.a_len = 0;
        code = ST_BAD_BUFFER;
      end
      "b_zero": begin
        job.b_len = 0;
        code = ST_BAD_BUFFER;
      end
      "res_zero": begin
        job.res_len = 0;
        code = ST_BAD_BUFFER;
      end
      "a_short": begin
        job.a_len = job.operand_bytes() - 1;
        code = ST_BAD_BUFFER;
      end
      "b_short": begin
        job.b_len = job.operand_bytes() - 1;
        code = ST_BAD_BUFFER;
      end
      "res_short": begin
        job.res_len = job.result_bytes() - 1;
        code = ST_BAD_BUFFER;
      end
      "res_short16": begin
        job.res_len = job.result_bytes() - 16;
        code = ST_BAD_BUFFER;
      end
      "ctl_bit7": begin
        job.control[7] = 1'b1;
        code = ST_RESERVED_SET;
      end
      "ctl_bit15": begin
        job.control[15] = 1'b1;
        code = ST_RESERVED_SET;
      end
      "ctl_bit28": begin
        job.control[28] = 1'b1;
        code = ST_RESERVED_SET;
      end
      "ctl_bit31": begin
        job.control[31] = 1'b1;
        code = ST_RESERVED_SET;
      end
      "byte52": begin
        job.reserved[0] = 1'b1;
        code = ST_RESERVED_SET;
      end
      "byte63": begin
        job.reserved[95] = 1'b1;
        code = ST_RESERVED_SET;
      end
      // precedence
      "reserved_and_opcode": begin
        job.control[31] = 1'b1;
        job.control[3:0] = 4'd7;
        code = ST_RESERVED_SET;
      end
      "opcode_and_width": begin
        job.control[3:0] = 4'd0;
        job.control[27:16] = 12'd8;
        code = ST_BAD_OPCODE;
      end
      "width_and_buffer": begin
        job.control[27:16] = 12'd16;
        job.a_addr += 8;
        code = ST_BAD_WIDTH;
      end
      "opcode_and_buffer": begin
        job.control[3:0] = 4'd9;
        job.res_len = 0;
        code = ST_BAD_OPCODE;
      end
      default: begin
        slx_tb_error($sformatf("unknown corruption %s", kind));
        code = ST_DONE;
      end
    endcase
    job.name = kind;
    job.expect_rejected(code);
    return code;
  endfunction

  // Submits count jobs from the vectors to one context, with random gaps.
  task stream(int unsigned c, int unsigned count, int unsigned gap = 200);
    for (int unsigned i = 0; i < count; i++) begin
      env.submit(c, env.take("stream"));
      cycles(rng.below(gap));
    end
  endtask

  // Leaves ERROR: checks the error interrupt, waits for idle and enables the context again.
  task recover(int unsigned c, string reason);
    bit [31:0] value;
    slx_tb_job skipped[$];
    env.ctx[c].expect_state(CTX_ERROR);
    lite.read_ok(REG_IRQ_STATUS, value);
    if (!value[16+c]) slx_tb_error($sformatf("%s: error interrupt of ctx %0d not set (%h)", reason, c, value));
    if (!ctl.irq) slx_tb_error($sformatf("%s: irq_o low with the error bit set and enabled", reason));
    lite.write_ok(REG_IRQ_STATUS, 32'h1 << (16 + c));
    lite.read_ok(REG_IRQ_STATUS, value);
    if (value[16+c]) slx_tb_error($sformatf("%s: error interrupt of ctx %0d not cleared", reason, c));
    env.ctx[c].wait_idle(20000);
    env.ctx[c].settle(skipped);
    env.ctx[c].disable_ctx();
    env.ctx[c].expect_state(CTX_DISABLED);
    env.ctx[c].enable();
    env.ctx[c].expect_state(CTX_ACTIVE);
    lite.expect_read(env.ctx[c].addr(REG_SQ_TAIL), 0);
    lite.expect_read(env.ctx[c].addr(REG_SQ_HEAD), 0);
    lite.expect_read(env.ctx[c].addr(REG_CQ_HEAD), 0);
    lite.expect_read(env.ctx[c].addr(REG_CQ_TAIL), 0);
  endtask

  function int unsigned contexts(int unsigned wanted);
    return wanted < env.num_ctx ? wanted : env.num_ctx;
  endfunction

  // SMOKE
  task test_smoke();
    wait_ready();
    env.setup(0);
    while (env.vectors.size() != 0) env.submit(0, env.take("smoke"));
    env.finish();
  endtask

  // REGISTERS
  task test_regs();
    bit [31:0] value;
    bit [31:0] config_value;
    int resp;
    int unsigned unmapped[$] = '{12'h02C, 12'h0FC, 12'h12C, 12'h13C, 12'h7FC, 12'h810, 12'h8FC};

    lite.expect_read(REG_ID, IdMagic);
    config_value = env.build_width | (env.num_cores - 1) << 12 | env.num_ctx << 15 | env.credit_jobs << 20 | 1 << 28;
    lite.expect_read(REG_CONFIG, config_value, 32'hF7FF_FFFF);
    lite.expect_read(REG_CTRL, 0);
    lite.expect_read(REG_IRQ_STATUS, 0);
    lite.expect_read(REG_IRQ_MASK, 0);
    lite.expect_read(REG_COAL_COUNT, 1);
    lite.expect_read(REG_COAL_TIMEOUT, 0);
    lite.expect_read(REG_KEY_TIMEOUT, 32'h0010_0000);
    lite.expect_read(REG_KEY_DROPPED, 0);
    lite.expect_read(REG_KEY_ABANDONED, 0);
    lite.expect_read(REG_JOBS_DONE, 0);
    wait_ready();
    lite.expect_read(REG_STATUS, 32'h1, 32'hF);

    // unmapped and refused accesses
    if (env.num_ctx < CtxMax) unmapped.push_back(12'h100 + 12'h40 * env.num_ctx);
    foreach (unmapped[i]) begin
      lite.read(unmapped[i], value, resp);
      if (resp != RESP_SLVERR || value != 0)
        slx_tb_error($sformatf("unmapped read %h answered %0d data %h", unmapped[i], resp, value));
      lite.write_refused(unmapped[i], 32'hFFFF_FFFF);
    end
    lite.write_refused(REG_ID, 0);
    lite.write_refused(REG_STATUS, 0);
    lite.write_refused(REG_JOBS_DONE, 5);
    lite.write_refused(REG_CYCLES, 5);
    lite.write_refused(REG_KEY_DROPPED, 5);
    lite.write_refused(REG_KEY_ABANDONED, 5);
    lite.write_refused(env.ctx[0].addr(REG_SQ_HEAD), 1);
    lite.write_refused(env.ctx[0].addr(REG_CQ_TAIL), 1);
    lite.write_refused(REG_IRQ_MASK, 32'h1234, 4'h7);
    lite.write_refused(REG_IRQ_MASK, 32'h1234, 4'h0);
    lite.expect_read(REG_IRQ_MASK, 0);
    lite.read(REG_DBG_STATUS, value, resp);
    if (resp != RESP_SLVERR) slx_tb_error("debug window answers with the strap low");

    // read back
    lite.write_ok(REG_IRQ_MASK, 32'hA5A5_5A5A);
    lite.expect_read(REG_IRQ_MASK, 32'hA5A5_5A5A);
    lite.write_ok(REG_IRQ_MASK, 0);
    lite.write_ok(REG_COAL_COUNT, 32'h0000_0007);
    lite.expect_read(REG_COAL_COUNT, 7, 32'hFF);
    lite.write_ok(REG_COAL_COUNT, 1);
    lite.write_ok(env.ctx[0].addr(REG_SQ_BASE_HI), 32'hDEAD_BEEF);
    lite.expect_read(env.ctx[0].addr(REG_SQ_BASE_HI), 32'hDEAD_BEEF);

    // configuration rules
    lite.write_refused(env.ctx[0].addr(REG_SQ_BASE_LO), 32'h0000_0020);
    lite.write_refused(env.ctx[0].addr(REG_CQ_BASE_LO), 32'h0000_0008);
    lite.write_ok(env.ctx[0].addr(REG_RING_SIZE), 0);
    lite.write_refused(env.ctx[0].addr(REG_CTX_CTRL), 1);
    lite.write_ok(env.ctx[0].addr(REG_RING_SIZE), 32'h0000_040D);
    lite.write_refused(env.ctx[0].addr(REG_CTX_CTRL), 1);
    env.ctx[0].expect_state(CTX_DISABLED);
    env.setup(0);
    env.ctx[0].expect_state(CTX_ACTIVE);
    lite.write_refused(env.ctx[0].addr(REG_SQ_BASE_LO), 32'h0000_1000);
    lite.write_refused(env.ctx[0].addr(REG_RING_SIZE), 32'h0000_0303);
    env.submit(0, env.take("regs"));
    env.wait_all(100000);

    // lock
    lite.write_ok(REG_CTRL, 1);
    lite.expect_read(REG_STATUS, 32'h9, 32'hF);
    lite.write_refused(env.ctx[0].addr(REG_CTX_CTRL), 32'h0000_0201);
    lite.write_refused(env.ctx[0].addr(REG_CTX_CTRL), 32'h0);
    lite.write_ok(REG_CTRL, 0);
    lite.expect_read(REG_STATUS, 32'h8, 32'h8);
    if (env.num_ctx > 1) env.setup(1);
    env.submit(0, env.take("locked"));
    if (env.num_ctx > 1) env.submit(1, env.take("locked"));
    env.finish();
  endtask

  // DIRECTED AND RANDOM JOBS
  task test_directed();
    int unsigned used = contexts(2);
    for (int unsigned c = 0; c < used; c++) env.setup(c);
    for (int unsigned i = 0; env.vectors.size() != 0; i++) env.submit(i % used, env.take("directed"));
    env.finish();
  endtask

  task test_random_jobs();
    int unsigned used = contexts(4);
    mem.set_latency(150, 300);
    mem.set_stalls(25);
    lite.max_delay = 3;
    for (int unsigned c = 0; c < used; c++) env.setup(c, 2 + rng.below(3), 1 + rng.below(4), rng.below(16));
    while (env.vectors.size() != 0) begin
      int unsigned c = rng.below(used);
      int unsigned batch = 1 + rng.below(4);
      for (int unsigned i = 0; i < batch && env.vectors.size() != 0; i++) env.submit(c, env.take("random"), 0);
      env.ctx[c].ring();
      cycles(rng.below(300));
    end
    env.finish(2000000);
  endtask

  task test_bad_operands();
    int unsigned used = contexts(2);
    for (int unsigned c = 0; c < used; c++) env.setup(c);
    for (int unsigned i = 0; env.vectors.size() != 0; i++) env.submit(i % used, env.take("bad operand"));
    env.finish();
  endtask

  task test_finding2();
    test_directed();
  endtask

  // DESCRIPTOR CHECKS
  task test_bad_desc();
    string kinds[$] = '{
        "opcode0",
        "opcode3",
        "opcode15",
        "width0",
        "width63",
        "width_over",
        "width_max",
        "a_align",
        "b_align",
        "res_align",
        "a_zero",
        "b_zero",
        "res_zero",
        "a_short",
        "b_short",
        "res_short",
        "res_short16",
        "ctl_bit7",
        "ctl_bit15",
        "ctl_bit28",
        "ctl_bit31",
        "byte52",
        "byte63",
        "reserved_and_opcode",
        "opcode_and_width",
        "width_and_buffer",
        "opcode_and_buffer"
    };
    int unsigned other = env.num_ctx > 1 ? 1 : 0;
    slx_tb_job job;
    env.setup(0, 3, 3);
    if (other != 0) env.setup(other);
    foreach (kinds[i]) begin
      job = env.take("bad");
      void'(corrupt(job, kinds[i]));
      env.submit(0, job);
      if (i % 4 == 0) env.submit(other, env.take("neighbour"));
    end

    // valid corners of the descriptor
    job = env.take("key handle");
    job.key_handle = 32'hFFFF_FFFF;
    env.submit(0, job);
    job = env.take("irq flag");
    job.control[6] = 1'b1;
    env.submit(0, job);
    job = env.take("long buffers");
    job.a_len = 32'hFFFF_FFF0;
    job.b_len += 16;
    job.res_len += 32;
    env.submit(0, job);
    env.finish();
  endtask

  // BUS ERRORS
  task test_read_errors();
    int unsigned other = env.num_ctx > 1 ? 1 : 0;
    bit [1:0] code = RESP_SLVERR;
    slx_tb_job job;
    mem.set_latency(20, 80);
    env.setup(0, 4, 4);
    if (other != 0) env.setup(other);
    fork
      if (other != 0) stream(other, 10, 400);
    join_none

    // first, middle and last operand beats
    for (int unsigned pick = 0; pick < 8; pick++) begin
      bit [63:0] beat;
      int unsigned beats;
      job   = env.take("read error");
      beats = job.operand_bytes() / 16;
      case (pick % 4)
        0: beat = job.a_addr;
        1: beat = job.a_addr + 16 * (beats - 1);
        2: beat = job.b_addr;
        default: beat = job.b_addr + 16 * (beats - 1);
      endcase
      mem.add_error(1'b0, beat, beat + 16, code);
      code = code == RESP_SLVERR ? RESP_DECERR : RESP_SLVERR;
      job.expect_rejected(ST_READ_ERROR);
      job.no_access = 0;
      job.name = $sformatf("read error %0d", pick);
      env.submit(0, job);
      env.submit(0, env.take("after read error"));
    end

    // descriptor beats
    for (int unsigned beat = 0; beat < 4; beat++) begin
      bit [63:0] slot = env.ctx[0].sq_base + 64 * (env.ctx[0].tail % env.ctx[0].sq_size());
      if (beat == 1) continue;
      env.ctx[0].wait_slot();
      slot = env.ctx[0].sq_base + 64 * (env.ctx[0].tail % env.ctx[0].sq_size());
      mem.add_error(1'b0, slot + 16 * beat, slot + 16 * beat + 16, beat == 2 ? RESP_DECERR : RESP_SLVERR, 1);
      job = env.take("descriptor error");
      job.expect_rejected(ST_DESC_ERROR);
      job.exp_tag = 0;
      env.submit(0, job);
      env.submit(0, env.take("after descriptor error"));
    end
    env.finish();
  endtask

  task test_write_errors();
    int unsigned other = env.num_ctx > 2 ? 2 : 0;
    bit [31:0] value;
    slx_tb_job job;
    slx_tb_job skipped[$];
    bit [63:0] slot;
    mem.set_latency(20, 80);
    env.check_counters = 0;
    env.setup(0);
    if (other != 0) env.setup(other);
    lite.write_ok(REG_IRQ_MASK, 32'hFFFF_0000);

    // result write errors on the first and last beat
    for (int unsigned pick = 0; pick < 4; pick++) begin
      bit [63:0] beat;
      job  = env.take("write error");
      beat = pick[0] ? job.res_addr + job.result_bytes() - 16 : job.res_addr;
      if (job.status inside {ST_ZERO_OPERAND, ST_RANGE_ERROR} && !job.ct) begin
        env.submit(0, job);
        continue;
      end
      mem.add_error(1'b1, beat, beat + 16, pick[1] ? RESP_DECERR : RESP_SLVERR);
      job.exp_status = ST_WRITE_ERROR;
      job.check_result = 0;
      job.untouched = 0;
      env.submit(0, job);
      env.submit(0, env.take("after write error"));
    end
    env.wait_all(200000);

    // record write error: the context enters ERROR, the others go on
    if (other != 0) begin
      fork
        stream(0, 6, 300);
      join_none
      env.submit(other, env.take("before record error"));
      env.wait_all(200000);
      env.ctx[other].polled = 0;
      slot = env.ctx[other].cq_base + 16 * (env.ctx[other].records % env.ctx[other].cq_size());
      mem.add_error(1'b1, slot, slot + 16, RESP_SLVERR, 1);
      job = env.take("record error");
      job.may_skip = 1;
      job.any_status = 1;
      env.submit(other, job);
      wait_state(other, CTX_ERROR, 100000);
      cycles(200);
      lite.read_ok(env.ctx[other].addr(REG_CQ_TAIL), value);
      slx_tb_note($sformatf(
                  "record write error: CQ_TAIL %0d with %0d records consumed", value[15:0], env.ctx[other].records));
      lite.read_ok(REG_IRQ_STATUS, value);
      if (!value[16+other]) slx_tb_error($sformatf("record write error: error interrupt not set (%h)", value));
      lite.write_ok(REG_IRQ_STATUS, 32'h1 << (16 + other));
      env.ctx[other].wait_idle(20000);
      env.ctx[other].lock.get();
      env.ctx[other].pending.delete();
      env.ctx[other].lock.put();
      env.ctx[other].disable_ctx();
      env.ctx[other].enable();
      env.ctx[other].polled = 1;
      env.submit(other, env.take("after record error"));
    end else begin
      slx_tb_error("write_errors needs three contexts");
    end
    env.finish();
  endtask

  // DOORBELL AND COMPLETION HEAD
  task test_bad_doorbell();
    bit [31:0] value;
    slx_tb_job skipped[$];
    slx_tb_ctx ctx0 = env.ctx[0];
    int unsigned fetched;
    mem.set_latency(20, 60);
    lite.write_ok(REG_IRQ_MASK, 32'h0001_0000);
    env.setup(0, 3, 3);
    if (env.num_ctx > 1) begin
      env.setup(1);
      fork
        stream(1, 14, 600);
      join_none
    end

    // tail out of range
    lite.write_refused(ctx0.addr(REG_SQ_TAIL), 16);
    recover(0, "SQ_TAIL = 2S");
    lite.write_refused(ctx0.addr(REG_SQ_TAIL), 32'hFFFF);
    recover(0, "SQ_TAIL = FFFF");

    // tail moving back
    env.submit(0, env.take("before back"));
    env.submit(0, env.take("before back"));
    env.wait_all(100000);
    lite.write_refused(ctx0.addr(REG_SQ_TAIL), 1);
    recover(0, "SQ_TAIL back");

    // tail beyond a full ring, then exactly a full ring
    lite.write_refused(ctx0.addr(REG_SQ_TAIL), ctx0.sq_size() + 1);
    recover(0, "SQ_TAIL past S");
    for (int unsigned i = 0; i < ctx0.sq_size(); i++) env.submit(0, env.take("full ring"), 0);
    ctx0.ring();
    env.wait_all(200000);
    ctx0.expect_state(CTX_ACTIVE);

    // completion head out of range, ahead of the tail, moving back
    lite.write_refused(ctx0.addr(REG_CQ_HEAD), 2 * ctx0.cq_size());
    recover(0, "CQ_HEAD = 2Sc");
    env.submit(0, env.take("before head"));
    env.wait_all(100000);
    lite.write_refused(ctx0.addr(REG_CQ_HEAD), ctx0.records + 1);
    recover(0, "CQ_HEAD ahead of tail");
    env.submit(0, env.take("before head"));
    env.submit(0, env.take("before head"));
    env.wait_all(100000);
    lite.write_refused(ctx0.addr(REG_CQ_HEAD), 1);
    recover(0, "CQ_HEAD back");

    // ERROR with jobs accepted: those complete, the rest never start
    for (int unsigned i = 0; i < 6; i++) begin
      slx_tb_job job = env.take("in flight at error");
      job.may_skip = 1;
      env.submit(0, job, 0);
    end
    ctx0.ring();
    cycles(60);
    lite.write_refused(ctx0.addr(REG_CQ_HEAD), 2 * ctx0.cq_size() + 3);
    ctx0.expect_state(CTX_ERROR);
    lite.write_refused(ctx0.addr(REG_SQ_TAIL), 6);
    ctx0.wait_idle(50000);
    lite.read_ok(ctx0.addr(REG_SQ_HEAD), value);
    fetched = value[15:0];
    ctx0.settle(skipped);
    if (fetched != ctx0.records)
      slx_tb_error($sformatf("ERROR context fetched %0d descriptors and posted %0d records", fetched, ctx0.records));
    foreach (skipped[i])
      if (mem.touched(skipped[i].a_addr, 16) || mem.touched(skipped[i].b_addr, 16))
        slx_tb_error($sformatf("%s: operands read in ERROR", skipped[i].describe()));
    slx_tb_note($sformatf("ERROR with jobs in flight: %0d completed, %0d never fetched", ctx0.records, skipped.size()));
    recover(0, "CQ_HEAD in flight");
    env.submit(0, env.take("after recovery"));
    env.finish();
  endtask

  // FULL COMPLETION RING
  task test_cq_full();
    bit [31:0] value;
    slx_tb_ctx ctx0 = env.ctx[0];
    if (env.num_ctx < 2) begin
      slx_tb_error("cq_full needs two contexts");
      return;
    end
    mem.set_latency(20, 60);
    env.setup(0, 4, 1);
    env.setup(1, 4, 4);
    ctx0.polled = 0;
    for (int unsigned i = 0; i < 6; i++) env.submit(0, env.take("full completion ring"), 0);
    ctx0.ring();
    cycles(400);
    stream(1, 10, 100);
    while (env.ctx[1].pending.size() != 0) cycles(50);
    lite.read_ok(ctx0.addr(REG_CQ_TAIL), value);
    if (value[15:0] != 2 || ctx0.on_bus != 2)
      slx_tb_error($sformatf("full ring: CQ_TAIL %0d, %0d records written, expected 2", value[15:0], ctx0.on_bus));
    cycles(2000);
    if (ctx0.on_bus != 2) slx_tb_error($sformatf("full ring: %0d records written while full", ctx0.on_bus));
    ctx0.polled = 1;
    env.finish();
  endtask

  // ABORT
  task test_abort();
    bit [31:0] value;
    slx_tb_ctx ctx0 = env.ctx[0];
    slx_tb_job jobs[$];
    slx_tb_job skipped[$];
    int unsigned abort_log;
    longint unsigned abort_cycle;
    longint unsigned start;
    int resp;
    bit staged;
    int unsigned bound;

    mem.set_latency(8, 16);
    mem.set_stalls(5);
    bound = 2000 + 2 * MaxOutstanding * (16 + 16);
    env.setup(0, 4, 4);
    if (env.num_ctx > 1) env.setup(1);

    for (int unsigned i = 0; i < 10; i++) begin
      slx_tb_job job = env.take("abort");
      job.may_abort = 1;
      job.may_skip  = i >= 2;
      jobs.push_back(job);
      env.submit(0, job, 0);
    end
    ctx0.ring();

    // one job in the core and the next one staged
    start = slx_tb_cycle;
    forever begin
      int unsigned beats = 0;
      for (int unsigned i = jobs[1].log_start; i < mem.log.size(); i++)
      if (mem.log[i].kind == ACC_R && mem.log[i].addr >= jobs[1].b_addr &&
            mem.log[i].addr < jobs[1].b_addr + jobs[1].operand_bytes())
        beats++;
      staged = beats == jobs[1].operand_bytes() / 16;
      if (staged || ctx0.on_bus != 0 || slx_tb_cycle - start > 100000) break;
      cycles(1);
    end
    if (!staged || ctx0.on_bus != 0) slx_tb_error("abort: job 0 finished before job 1 was staged");

    if (env.num_ctx > 1)
      fork
        stream(1, 6, 100);
      join_none
    abort_log = mem.log.size();
    lite.write_ok(ctx0.addr(REG_CTX_CTRL), 32'h0000_0103);
    abort_cycle = lite.write_cycle;
    ctx0.read_status(value);
    if (value[1:0] != CTX_ABORTING) slx_tb_note($sformatf("abort: state %0d at the first read", value[1:0]));

    // doorbells while aborting are refused without a state change
    lite.write(ctx0.addr(REG_SQ_TAIL), ctx0.tail, resp);
    ctx0.read_status(value);
    if (value[1:0] == CTX_ABORTING && resp != RESP_SLVERR)
      slx_tb_error($sformatf("abort: doorbell while aborting answered %0d", resp));

    // abort ends with the head at the tail
    forever begin
      lite.read_ok(ctx0.addr(REG_CTX_CTRL), value);
      if (!value[1]) break;
      if (slx_tb_cycle - abort_cycle > bound) begin
        slx_tb_error($sformatf("abort not finished after %0d cycles", bound));
        break;
      end
      cycles(4);
    end
    slx_tb_note($sformatf("abort took %0d cycles", slx_tb_cycle - abort_cycle));
    ctx0.expect_state(CTX_ACTIVE);
    lite.expect_read(ctx0.addr(REG_SQ_HEAD), ctx0.tail);
    ctx0.wait_idle(10000);
    ctx0.settle(skipped);
    if (ctx0.records < 2)
      slx_tb_error($sformatf("abort: %0d records, the core and staged jobs need two", ctx0.records));
    foreach (jobs[i]) begin
      if (i < ctx0.records) continue;
      if (mem.touched(ctx0.sq_base + 64 * (jobs[i].index % ctx0.sq_size()), 64, jobs[i].log_start))
        slx_tb_error($sformatf("%s: skipped descriptor was fetched", jobs[i].describe()));
      if (mem.touched(
              jobs[i].a_addr, jobs[i].operand_bytes(), abort_log
          ) || mem.touched(
              jobs[i].b_addr, jobs[i].operand_bytes(), abort_log
          ) || mem.touched(
              jobs[i].res_addr, jobs[i].fill_bytes, abort_log
          ))
        slx_tb_error($sformatf("%s: buffers accessed after the abort", jobs[i].describe()));
    end
    foreach (ctx0.completed[i])
      slx_tb_note($sformatf("abort: %s status %h", ctx0.completed[i].describe(), ctx0.completed[i].seen_status));
    slx_tb_note($sformatf("abort: %0d records, %0d descriptors skipped", ctx0.records, skipped.size()));

    // the context runs again from the tail
    for (int unsigned i = 0; i < 4; i++) env.submit(0, env.take("after abort"));
    env.finish();
  endtask

  // ABORT OF AN IDLE CONTEXT
  // Aborts context 0 while it holds no job and checks that it ends ACTIVE with
  // no memory access and no record.
  task abort_idle(string where);
    slx_tb_ctx ctx0 = env.ctx[0];
    bit [31:0] value;
    bit [31:0] cq_tail;
    int unsigned log_start = mem.log.size();
    longint unsigned start;
    lite.read_ok(ctx0.addr(REG_CQ_TAIL), cq_tail);
    lite.write_ok(ctx0.addr(REG_CTX_CTRL), 32'h0000_0103);
    start = lite.write_cycle;
    forever begin
      lite.read_ok(ctx0.addr(REG_CTX_CTRL), value);
      if (!value[1]) break;
      if (slx_tb_cycle - start > 2000) begin
        slx_tb_error($sformatf("%s: abort of an idle context not finished after 2000 cycles", where));
        break;
      end
      cycles(4);
    end
    slx_tb_note($sformatf("%s: idle abort took %0d cycles", where, slx_tb_cycle - start));
    ctx0.expect_state(CTX_ACTIVE);
    lite.expect_read(ctx0.addr(REG_SQ_HEAD), ctx0.tail);
    lite.expect_read(ctx0.addr(REG_CQ_TAIL), cq_tail);
    ctx0.read_status(value);
    if (!value[2] || value[31:16] != 0) slx_tb_error($sformatf("%s: status %h after an idle abort", where, value));
    if (mem.log.size() != log_start)
      slx_tb_error($sformatf("%s: %0d memory accesses during an idle abort", where, mem.log.size() - log_start));
  endtask

  task test_abort_idle();
    slx_tb_ctx ctx0 = env.ctx[0];
    mem.set_latency(8, 16);
    wait_ready();
    env.setup(0, 2, 2);

    // fresh context, then after jobs
    abort_idle("fresh");
    for (int unsigned i = 0; i < 3; i++) env.submit(0, env.take("before idle abort"));
    env.wait_all(100000);
    ctx0.wait_idle(10000);
    abort_idle("after jobs");

    // idle context in ERROR
    lite.write_refused(ctx0.addr(REG_SQ_TAIL), 2 * ctx0.sq_size());
    ctx0.expect_state(CTX_ERROR);
    lite.write_ok(REG_IRQ_STATUS, 32'h1 << 16);
    abort_idle("in ERROR");

    // the context still runs jobs and wraps
    for (int unsigned i = 0; i < 6; i++) env.submit(0, env.take("after idle abort"));
    env.finish();
  endtask

  // RECORD WRITE ANSWERED WITH DECERR
  task test_record_decerr();
    slx_tb_ctx ctx0 = env.ctx[0];
    bit [31:0] value;
    bit [63:0] slot;
    slx_tb_job job;
    mem.set_latency(20, 60);
    env.check_counters = 0;
    wait_ready();
    lite.write_ok(REG_IRQ_MASK, 32'hFFFF_0000);
    env.setup(0, 2, 2);
    if (env.num_ctx > 1) env.setup(1);
    for (int unsigned i = 0; i < 2; i++) env.submit(0, env.take("before record error"));
    env.wait_all(100000);

    // the third record fails, context 1 keeps running
    ctx0.polled = 0;
    slot = ctx0.cq_base + 16 * (ctx0.records % ctx0.cq_size());
    mem.add_error(1'b1, slot, slot + 16, RESP_DECERR, 1);
    job = env.take("record decerr");
    job.may_skip = 1;
    job.any_status = 1;
    env.submit(0, job);
    if (env.num_ctx > 1)
      fork
        stream(1, 4, 200);
      join_none
    wait_state(0, CTX_ERROR, 100000);
    cycles(200);

    // ERROR, error interrupt, tail past the slot
    lite.expect_read(ctx0.addr(REG_CQ_TAIL), (ctx0.records + 1) & (2 * ctx0.cq_size() - 1));
    lite.read_ok(REG_IRQ_STATUS, value);
    if (!value[16]) slx_tb_error($sformatf("record decerr: error interrupt not set (%h)", value));
    if (!ctl.irq) slx_tb_error("record decerr: irq_o low with the error bit set and enabled");
    lite.write_ok(REG_IRQ_STATUS, 32'h1 << 16);
    ctx0.wait_idle(20000);
    ctx0.expect_state(CTX_ERROR);

    // recovery
    ctx0.lock.get();
    ctx0.pending.delete();
    ctx0.lock.put();
    ctx0.disable_ctx();
    ctx0.enable();
    ctx0.polled = 1;
    for (int unsigned i = 0; i < 3; i++) env.submit(0, env.take("after record decerr"));
    env.finish();
  endtask

  // TWO-ENTRY SUBMISSION RING
  task test_ring_two();
    slx_tb_ctx ctx0 = env.ctx[0];
    mem.set_latency(20, 80);
    mem.set_stalls(10);
    wait_ready();
    env.setup(0, 1, 2);
    if (env.num_ctx > 1) begin
      env.setup(1, 1, 1);
      fork
        stream(1, 7, 100);
      join_none
    end

    // one doorbell per job, then a full ring on one doorbell
    for (int unsigned i = 0; i < 9; i++) env.submit(0, env.take("two-entry ring"));
    env.wait_all(100000);
    for (int unsigned lap = 0; lap < 3; lap++) begin
      for (int unsigned i = 0; i < ctx0.sq_size(); i++) env.submit(0, env.take("two-entry ring, full"), 0);
      ctx0.ring();
      env.wait_all(100000);
    end
    if (ctx0.records != 15) slx_tb_error($sformatf("ring_two: %0d records, expected 15", ctx0.records));
    env.finish();
  endtask

  // RESET IN TRAFFIC
  task test_reset_traffic();
    int unsigned used = contexts(3);
    bit [31:0] value;
    int resp;
    int unsigned write_resp;
    bit [31:0] id_value;
    int id_resp;
    mem.set_latency(20, 60);
    env.check_counters = 1;

    for (int unsigned round = 0; round < 2; round++) begin
      longint unsigned start;
      for (int unsigned c = 0; c < used; c++) if (!env.ctx[c].active) env.setup(c);
      env.consumer_on = 1;
      for (int unsigned c = 0; c < used; c++)
      for (int unsigned i = 0; i < 6; i++) env.submit(c, env.take("before reset"), 0);
      for (int unsigned c = 0; c < used; c++) env.ctx[c].ring();
      cycles(300 + rng.below(600) + 400 * round);
      start = slx_tb_cycle;
      while (mem.idle() && slx_tb_cycle - start < 5000) cycles(1);
      if (mem.idle()) slx_tb_error("reset: no transfer open to cut");
      slx_tb_note($sformatf("reset in traffic, round %0d", round));
      reset_engine(4 + rng.below(8));

      // accesses presented in the first cycle after the release, then a doorbell during the sweep
      env.ctx[0].sq_base = 64'h0010_0000;
      env.ctx[0].cq_base = 64'h0018_0000;
      env.ctx[0].sq_log2 = 4;
      env.ctx[0].cq_log2 = 4;
      env.ctx[0].push(env.take("doorbell in sweep"));
      lite.max_delay = 0;
      fork
        begin
          lite.write(env.ctx[0].addr(REG_SQ_BASE_LO), env.ctx[0].sq_base[31:0], resp);
          if (resp != RESP_OKAY) slx_tb_error($sformatf("reset: first write answered %0d", resp));
        end
        begin
          lite.read(REG_STATUS, value, id_resp);
          if (id_resp != RESP_OKAY) slx_tb_error($sformatf("reset: first read answered %0d", id_resp));
          if (value[0]) slx_tb_error("reset: STATUS.ready is 1 right after reset");
        end
      join
      slx_tb_note($sformatf(
                  "reset: first register write accepted at edge %0d after the release", lite.write_cycle - release_cycle
                  ));
      lite.write_ok(env.ctx[0].addr(REG_CQ_BASE_LO), env.ctx[0].cq_base[31:0]);
      lite.write_ok(env.ctx[0].addr(REG_RING_SIZE), 32'h0000_0404);
      lite.write_ok(env.ctx[0].addr(REG_CTX_CTRL), 32'h0000_0101);
      env.ctx[0].active = 1;
      env.ctx[0].ring();
      lite.read_ok(REG_STATUS, value);
      slx_tb_note($sformatf(
                  "reset: doorbell at edge %0d after the release, sweep %s",
                  env.ctx[0].lite.write_cycle - release_cycle,
                  value[0] ? "over" : "running"
                  ));
      lite.max_delay = 2;
      wait_ready();
      slx_tb_note($sformatf("reset: STATUS.ready seen %0d cycles after the release", slx_tb_cycle - release_cycle));

      // reset values
      lite.expect_read(REG_ID, IdMagic);
      lite.expect_read(REG_IRQ_STATUS, 0, 32'hFFFF_0000);
      for (int unsigned c = 1; c < used; c++) begin
        lite.expect_read(env.ctx[c].addr(REG_CTX_STATUS), 0, 32'hFFFF_0003);
        lite.expect_read(env.ctx[c].addr(REG_SQ_TAIL), 0);
        lite.expect_read(env.ctx[c].addr(REG_CQ_TAIL), 0);
        lite.expect_read(env.ctx[c].addr(REG_SQ_BASE_LO), 0);
        lite.expect_read(env.ctx[c].addr(REG_SQ_BASE_HI), 0);
      end
      lite.expect_read(env.ctx[0].addr(REG_SQ_BASE_HI), 0);

      env.consumer_on = 1;
      wait_ready();
      env.submit(0, env.take("after reset"));
      env.wait_all(200000);
    end
    env.finish();
  endtask

  // DESIGN REVIEW FINDING 4
  task test_finding4();
    slx_tb_ctx ctx0 = env.ctx[0];
    slx_tb_ctx ctx1;
    slx_tb_job long_job;
    slx_tb_job early[$];
    longint unsigned last_early = 0;
    if (env.num_ctx < 2) begin
      slx_tb_error("finding4 needs two contexts");
      return;
    end
    if (env.build_width < 256) slx_tb_error("finding4 needs W >= 256 for a long constant-time job");
    ctx1 = env.ctx[1];
    mem.set_latency(8, 16);
    mem.set_stalls(0);
    env.setup(0, 5, 5);
    env.setup(1, 5, 5);

    long_job = env.take("long constant-time");
    env.submit(0, long_job, 0);
    for (int unsigned i = 0; i < 12; i++) begin
      slx_tb_job job = dummy("invalid behind long");
      void'(corrupt(job, "opcode0"));
      env.submit(0, job, 0);
    end
    ctx0.ring();
    while (!mem.touched(long_job.b_addr, 16)) cycles(1);
    for (int unsigned i = 0; i < 4; i++) begin
      slx_tb_job job = dummy("other invalid");
      void'(corrupt(job, "width63"));
      early.push_back(job);
      env.submit(1, job, 0);
    end
    while (env.vectors.size() != 0) env.submit(1, env.take("other"), 0);
    ctx1.ring();
    env.finish();

    foreach (early[i]) if (early[i].record_cycle > last_early) last_early = early[i].record_cycle;
    slx_tb_note(
        $sformatf(
        "finding4: long job record at %0d, other context's invalid records by %0d", long_job.record_cycle, last_early));
    if (last_early == 0 || last_early > long_job.record_cycle)
      slx_tb_error("finding4: the other context waited for the long job");
    if (env.num_cores > 1 && ctx1.completed.size() > 4 && ctx1.completed[4].record_cycle > long_job.record_cycle)
      slx_tb_error("finding4: the other context's first valid job waited for the long job");
  endtask

  // CONSTANT TIME
  task test_ct_compare();
    slx_tb_job first;
    slx_tb_access_t first_log[$];
    longint unsigned first_cycles;
    bit [63:0] a_buffer;
    bit [63:0] b_buffer;
    bit [63:0] result_buffer;
    int unsigned groups = 0;

    mem.set_latency(40, 40);
    mem.set_stalls(0);
    lite.max_delay = 0;
    env.consumer_on = 0;
    a_buffer = env.alloc(8192, 4096) + 4096 - 16;
    b_buffer = env.alloc(512);
    result_buffer = env.alloc(1024);

    while (env.vectors.size() != 0) begin
      slx_tb_job job = env.vectors.pop_front();
      slx_tb_access_t seen[$];
      longint unsigned doorbell;
      longint unsigned record = 0;
      int unsigned log_start;
      bit [63:0] slot;
      bit same;

      // alone, from reset, on the same buffers
      reset_engine(4);
      wait_ready();
      env.setup(0);
      job.name = "constant-time";
      job.a_addr = a_buffer;
      job.b_addr = b_buffer;
      job.res_addr = result_buffer;
      job.fill_addr = result_buffer;
      job.fill_bytes = job.result_bytes() + 32;
      mem.poke_value(a_buffer, job.a, job.operand_bytes());
      mem.poke_value(b_buffer, job.b, job.operand_bytes());
      mem.fill(result_buffer, job.fill_bytes, 8'hC3);
      job.make_descriptor(64'h0123_4567_89AB_CDEF);
      cycles(50);
      log_start = mem.log.size();
      slot = env.ctx[0].cq_base;
      env.submit(0, job);
      doorbell = lite.write_cycle;
      while (record == 0 && slx_tb_cycle - doorbell < 100000) begin
        for (int unsigned i = log_start; i < mem.log.size(); i++)
        if (mem.log[i].kind == ACC_B && mem.log[i].addr == slot) record = mem.log[i].cycle;
        cycles(1);
      end
      cycles(100);
      env.ctx[0].consume();
      if (record == 0) begin
        slx_tb_error($sformatf("%s: no record", job.describe()));
        continue;
      end
      for (int unsigned i = log_start; i < mem.log.size(); i++) begin
        slx_tb_access_t entry = mem.log[i];
        entry.cycle -= doorbell;
        seen.push_back(entry);
      end

      // compare with the first job of the same opcode and width
      if (first == null || first.opcode != job.opcode || first.width != job.width) begin
        if (first != null)
          slx_tb_note($sformatf(
                      "constant time: op %0d w %0d, %0d cycles to the record", first.opcode, first.width, first_cycles
                      ));
        first = job;
        first_log = seen;
        first_cycles = record - doorbell;
        groups++;
        continue;
      end
      same = seen.size() == first_log.size();
      for (int unsigned i = 0; i < seen.size() && i < first_log.size(); i++) begin
        if (seen[i].cycle != first_log[i].cycle || seen[i].kind != first_log[i].kind ||
            seen[i].addr != first_log[i].addr || seen[i].beats != first_log[i].beats ||
            seen[i].resp != first_log[i].resp) begin
          slx_tb_note($sformatf(
                      "constant time: access %0d is %s %h at +%0d, was %s %h at +%0d",
                      i,
                      seen[i].kind.name(),
                      seen[i].addr,
                      seen[i].cycle,
                      first_log[i].kind.name(),
                      first_log[i].addr,
                      first_log[i].cycle
                      ));
          same = 0;
          break;
        end
      end
      if (record - doorbell != first_cycles)
        slx_tb_error($sformatf(
                     "%s: %0d cycles to the record, %0d for A %0h B %0h",
                     job.describe(),
                     record - doorbell,
                     first_cycles,
                     first.a,
                     first.b
                     ));
      else if (!same)
        slx_tb_error($sformatf("%s: AXI sequence differs from A %0h B %0h", job.describe(), first.a, first.b));
    end
    if (first != null)
      slx_tb_note($sformatf(
                  "constant time: op %0d w %0d, %0d cycles to the record", first.opcode, first.width, first_cycles));
    if (groups < 2) slx_tb_error("constant time: fewer than two groups compared");
    env.check_counters = 0;
    env.finish();
  endtask

  // SUSTAINED LOAD
  // Samples of CYCLES and BUSY0.. taken back to back by a process of their
  // own, so the window edges fall within about 30 cycles of a sample. The
  // registers are read one after another, so a sample spans a few cycles.
  bit busy_sampling;
  bit busy_sampler_done;
  longint unsigned busy_edge[$];  // testbench edge of the CYCLES read
  bit [31:0] busy_cycles[$];
  bit [31:0] busy_count[$];  // num_cores entries per sample

  task sample_busy();
    bit [31:0] value;
    while (busy_sampling) begin
      lite.read_ok(REG_CYCLES, value);
      busy_edge.push_back(lite.read_cycle);
      busy_cycles.push_back(value);
      for (int unsigned core = 0; core < env.num_cores; core++) begin
        lite.read_ok(REG_BUSY0 + 12'(4 * core), value);
        busy_count.push_back(value);
      end
      cycles(8);
    end
    busy_sampler_done = 1;
  endtask

  // Every context is filled before the first doorbell. The busy fraction is
  // taken over the dispatch window, from the first operand read to the first
  // operand read of the last job dispatched, and printed for the performance
  // script. A fraction below the target is not an error of this test.
  task test_sustained();
    int unsigned used = contexts(8);
    int unsigned per_context = 16;
    int unsigned cores = env.num_cores;
    slx_tb_job jobs[$];
    longint unsigned first_dispatch = 0;
    longint unsigned last_dispatch = 0;
    int first_sample = -1;
    int last_sample = -1;
    int final_sample;

    mem.set_latency(150, 300);
    mem.set_stalls(20);
    wait_ready();
    for (int unsigned c = 0; c < used; c++) env.setup(c, 4, 4);
    for (int unsigned c = 0; c < used; c++)
      for (int unsigned i = 0; i < per_context; i++) begin
        slx_tb_job job = env.take("sustained");
        jobs.push_back(job);
        env.submit(c, job, 0);
      end

    busy_sampling = 1;
    busy_sampler_done = 0;
    fork
      sample_busy();
    join_none
    for (int unsigned c = 0; c < used; c++) env.ctx[c].ring();
    env.wait_all(1000000);
    busy_sampling = 0;
    while (!busy_sampler_done) cycles(10);

    // DISPATCH WINDOW
    foreach (jobs[j]) begin
      longint unsigned dispatch = 0;
      bit [63:0] a_end = jobs[j].a_addr + jobs[j].operand_bytes();
      bit [63:0] b_end = jobs[j].b_addr + jobs[j].operand_bytes();
      for (int unsigned i = jobs[j].log_start; i < mem.log.size() && dispatch == 0; i++)
      if (mem.log[i].kind == ACC_AR && ((mem.log[i].addr >= jobs[j].a_addr && mem.log[i].addr < a_end) ||
                                        (mem.log[i].addr >= jobs[j].b_addr && mem.log[i].addr < b_end)))
        dispatch = mem.log[i].cycle;
      if (dispatch == 0) begin
        slx_tb_error($sformatf("%s: no operand read seen", jobs[j].describe()));
        continue;
      end
      if (first_dispatch == 0 || dispatch < first_dispatch) first_dispatch = dispatch;
      if (dispatch > last_dispatch) last_dispatch = dispatch;
    end

    // BUSY FRACTION
    foreach (busy_edge[s]) begin
      if (first_sample < 0 && busy_edge[s] >= first_dispatch) first_sample = s;
      if (busy_edge[s] <= last_dispatch) last_sample = s;
    end
    final_sample = busy_edge.size() - 1;
    if (first_sample < 0 || last_sample <= first_sample) begin
      slx_tb_error($sformatf("sustained: no busy samples inside the window %0d..%0d", first_dispatch, last_dispatch));
    end else begin
      bit [31:0] span = busy_cycles[last_sample] - busy_cycles[first_sample];
      bit [31:0] run = busy_cycles[final_sample] - busy_cycles[0];
      slx_tb_note($sformatf(
                  "sustained: %0d jobs, dispatch window %0d..%0d, %0d cycles between samples",
                  jobs.size(),
                  first_dispatch,
                  last_dispatch,
                  span
                  ));
      for (int unsigned core = 0; core < cores; core++) begin
        bit [31:0] busy = busy_count[last_sample*cores+core] - busy_count[first_sample*cores+core];
        bit [31:0] run_busy = busy_count[final_sample*cores+core] - busy_count[core];
        $display("SLX_PERF load core %0d busy %0d window %0d run_busy %0d run %0d", core, busy, span, run_busy, run);
      end
    end
    env.finish();
  endtask

  // DEBUG WINDOW
  task test_debug_regs();
    ctl.debug_en = 1'b1;
    wait_ready();
    lite.expect_read(REG_DBG_STATUS, 32'h2, 32'h2);
    lite.expect_read(REG_DBG_CTRL, 0, 32'h1);
    lite.write_ok(REG_DBG_CTRL, 32'h1);
    lite.expect_read(REG_DBG_CTRL, 32'h1, 32'h1);
    lite.write_ok(REG_DBG_CTRL, 32'h0);
    lite.expect_read(REG_DBG_CTRL, 0, 32'h1);
    lite.write_ok(REG_CTRL, 1);
    lite.write_refused(REG_DBG_CTRL, 32'h1);
  endtask

  `include "slx_tb_irq.svh"
  `include "slx_tb_irq_race.svh"
  `include "slx_tb_irq_timer.svh"
  `include "slx_tb_cfg.svh"
  `include "slx_tb_pp_budget.svh"

endclass

`include "slx_tb_key_tests.svh"
`include "slx_tb_abort_tests.svh"
`include "slx_tb_key_race_tests.svh"
`include "slx_tb_slot_tests.svh"
`include "slx_tb_key_out_tests.svh"
`include "slx_tb_key_out_edge.svh"
`include "slx_tb_record_tests.svh"
`include "slx_tb_race_tests.svh"
`include "slx_tb_regs_order.svh"
