// Software side of one context: rings, doorbells, record consumption and the scoreboard

class slx_tb_ctx;

  int unsigned id;
  slx_tb_lite lite;
  slx_tb_mem mem;

  bit active;  // enabled as far as software knows
  bit polled = 1;  // taken by the consumer loop
  bit [63:0] sq_base;
  bit [63:0] cq_base;
  int unsigned sq_log2;
  int unsigned cq_log2;
  bit [7:0] fill_value = 8'hC3;

  int unsigned tail;  // SQ_TAIL as written, modulo 2S
  int unsigned head_seen;  // SQ_HEAD as last read
  int unsigned records;  // records consumed since enable
  int unsigned released;  // records given back through CQ_HEAD
  int unsigned on_bus;  // record writes seen on the bus since enable
  int unsigned posted;  // records consumed since reset, for the counters
  int unsigned posted_error;
  slx_tb_job pending[$];
  slx_tb_job completed[$];
  semaphore lock;  // one consumer at a time

  function new(int unsigned id, slx_tb_lite lite, slx_tb_mem mem);
    this.id = id;
    this.lite = lite;
    this.mem = mem;
    lock = new(1);
  endfunction

  function bit [11:0] addr(int unsigned offset);
    return 12'h100 + 12'h40 * id + offset;
  endfunction

  function int unsigned sq_size();
    return 1 << sq_log2;
  endfunction

  function int unsigned cq_size();
    return 1 << cq_log2;
  endfunction

  function void forget();
    active = 0;
    tail = 0;
    head_seen = 0;
    records = 0;
    released = 0;
    on_bus = 0;
    pending.delete();
  endfunction

  // SETUP
  task configure(bit [63:0] sq, bit [63:0] cq, int unsigned sq_bits, int unsigned cq_bits, int unsigned weight = 1);
    sq_base = sq;
    cq_base = cq;
    sq_log2 = sq_bits;
    cq_log2 = cq_bits;
    lite.write_ok(addr(REG_SQ_BASE_LO), sq[31:0]);
    lite.write_ok(addr(REG_SQ_BASE_HI), sq[63:32]);
    lite.write_ok(addr(REG_CQ_BASE_LO), cq[31:0]);
    lite.write_ok(addr(REG_CQ_BASE_HI), cq[63:32]);
    lite.write_ok(addr(REG_RING_SIZE), {20'h0, cq_bits[3:0], 4'h0, sq_bits[3:0]});
    enable(weight);
  endtask

  task enable(int unsigned weight = 1);
    forget();
    lite.write_ok(addr(REG_CTX_CTRL), {20'h0, weight[3:0], 8'h01});
    active = 1;
  endtask

  task disable_ctx();
    active = 0;
    lite.write_ok(addr(REG_CTX_CTRL), 32'h0);
  endtask

  task read_status(output bit [31:0] value);
    lite.read_ok(addr(REG_CTX_STATUS), value);
  endtask

  task expect_state(slx_ctx_state_e state);
    bit [31:0] value;
    read_status(value);
    if (value[1:0] != state) slx_tb_error($sformatf("ctx %0d state %0d, expected %0d", id, value[1:0], state));
  endtask

  // Waits until the context has no accepted job without its record and is not aborting.
  task wait_idle(int unsigned timeout);
    bit [31:0] value;
    bit [31:0] control;
    longint unsigned start = slx_tb_cycle;
    forever begin
      read_status(value);
      lite.read_ok(addr(REG_CTX_CTRL), control);
      if (value[2] && value[1:0] != CTX_ABORTING && !control[1]) break;
      if (slx_tb_cycle - start > timeout) begin
        slx_tb_error($sformatf("ctx %0d not idle after %0d cycles (status %h)", id, timeout, value));
        break;
      end
      repeat (20) @(negedge lite.vif.clk);
    end
  endtask

  // SUBMISSION
  task wait_slot();
    bit [31:0] value;
    longint unsigned start = slx_tb_cycle;
    while (((tail - head_seen) & (2 * sq_size() - 1)) >= sq_size()) begin
      lite.read_ok(addr(REG_SQ_HEAD), value);
      head_seen = value[15:0];
      if (((tail - head_seen) & (2 * sq_size() - 1)) < sq_size()) break;
      if (slx_tb_cycle - start > 400000) begin
        slx_tb_error($sformatf("ctx %0d submission ring stays full", id));
        break;
      end
      repeat (30) @(negedge lite.vif.clk);
    end
  endtask

  function void write_descriptor(slx_tb_job job, int unsigned index);
    bit [63:0] base = sq_base + 64 * (index % sq_size());
    mem.poke_value(base + 0, job.control, 4);
    mem.poke_value(base + 4, job.key_handle, 4);
    mem.poke_value(base + 8, job.tag, 8);
    mem.poke_value(base + 16, job.a_addr, 8);
    mem.poke_value(base + 24, job.a_len, 4);
    mem.poke_value(base + 28, job.b_len, 4);
    mem.poke_value(base + 32, job.b_addr, 8);
    mem.poke_value(base + 40, job.res_addr, 8);
    mem.poke_value(base + 48, job.res_len, 4);
    mem.poke_value(base + 52, job.reserved, 12);
  endfunction

  task push(slx_tb_job job);
    wait_slot();
    job.ctx = id;
    job.index = tail;
    job.log_start = mem.log.size();
    mem.open_reads(job.a_addr, job.a_addr + job.operand_bytes());
    mem.open_reads(job.b_addr, job.b_addr + job.operand_bytes());
    write_descriptor(job, tail);
    tail = (tail + 1) & (2 * sq_size() - 1);
    pending.push_back(job);
  endtask

  task ring();
    lite.write_ok(addr(REG_SQ_TAIL), tail);
    foreach (pending[i]) if (pending[i].doorbell_cycle == 0) pending[i].doorbell_cycle = lite.write_cycle;
  endtask

  // CONSUMPTION
  task consume();
    bit [31:0] value;
    int resp;
    int unsigned hw_tail;
    int unsigned count = 0;
    lock.get();
    lite.read(addr(REG_CQ_TAIL), value, resp);
    if (resp != RESP_OKAY) begin
      if (resp != RESP_RESET) slx_tb_error($sformatf("ctx %0d CQ_TAIL read answered %0d", id, resp));
      lock.put();
      return;
    end
    hw_tail = value[15:0];
    if (hw_tail >= 2 * cq_size()) slx_tb_error($sformatf("ctx %0d CQ_TAIL %0d out of range", id, hw_tail));
    while ((records & (2 * cq_size() - 1)) != hw_tail && count <= cq_size()) begin
      check_record();
      count++;
    end
    if (count > cq_size()) slx_tb_error($sformatf("ctx %0d CQ_TAIL %0d runs more than a ring ahead", id, hw_tail));
    if (count != 0) begin
      released = records;
      lite.write(addr(REG_CQ_HEAD), records & (2 * cq_size() - 1), resp);
      if (resp != RESP_OKAY && resp != RESP_RESET)
        slx_tb_error($sformatf("ctx %0d CQ_HEAD write answered %0d", id, resp));
    end
    lock.put();
  endtask

  function void check_record();
    bit [63:0] slot = cq_base + 16 * (records % cq_size());
    bit [127:0] record = mem.peek_value(slot, 16);
    bit [63:0] tag = record[63:0];
    int unsigned index = record[79:64];
    int unsigned status = record[87:80];
    bit [7:0] flags = record[95:88];
    int unsigned iterations = record[127:96];
    bit phase = records[cq_log2];
    slx_tb_job job;
    string where;

    if (mem.write_pending(slot, 16))
      slx_tb_error($sformatf("ctx %0d CQ_TAIL passed record %0d before its write response", id, records));
    records++;
    posted++;
    if (status != ST_DONE) posted_error++;
    if (pending.size() == 0) begin
      slx_tb_error($sformatf("ctx %0d record index %0d status %h without a descriptor", id, index, status));
      return;
    end
    job = pending.pop_front();
    job.seen_status = status;
    completed.push_back(job);
    note_cover(job, status, index, phase, flags[0]);
    where = job.describe();

    // order, identity, flags
    if (index != job.index) begin
      slx_tb_error($sformatf("%s: record carries index %0d", where, index));
      return;
    end
    if (flags != {phase, 5'h0, job.control[5], 1'b0})
      slx_tb_error($sformatf("%s: flags %h, expected phase %0d secret %0d", where, flags, phase, job.control[5]));
    if (job.any_status) return;
    if ((job.may_abort && status == ST_ABORTED) || (job.may_key_error && status == ST_KEY_ERROR)) begin
      if (tag != job.exp_tag) slx_tb_error($sformatf("%s: tag %h, expected %h", where, tag, job.exp_tag));
      return;
    end
    if (status != job.exp_status) begin
      slx_tb_error($sformatf("%s: status %h, expected %h", where, status, job.exp_status));
      return;
    end
    if (tag != job.exp_tag) slx_tb_error($sformatf("%s: tag %h, expected %h", where, tag, job.exp_tag));
    if (iterations != job.exp_iterations)
      slx_tb_error($sformatf("%s: iterations %0d, expected %0d", where, iterations, job.exp_iterations));

    // result area
    if (job.check_result) begin
      for (int unsigned i = 0; i < job.result_bytes(); i++) begin
        bit [7:0] seen = mem.peek(job.res_addr + i);
        if (seen != job.result_byte(i)) begin
          slx_tb_error($sformatf("%s: result byte %0d is %h, expected %h", where, i, seen, job.result_byte(i)));
          break;
        end
      end
      for (int unsigned i = job.result_bytes(); i < job.fill_bytes; i++)
      if (mem.peek(job.res_addr + i) != fill_value) begin
        slx_tb_error($sformatf("%s: write past the result at byte %0d", where, i));
        break;
      end
    end
    if (job.untouched)
      for (int unsigned i = 0; i < job.fill_bytes; i++)
      if (mem.peek(job.fill_addr + i) != fill_value) begin
        slx_tb_error($sformatf("%s: result area written at byte %0d", where, i));
        break;
      end
    if (job.no_access && (mem.touched(
            job.a_addr, 16, job.log_start
        ) || mem.touched(
            job.b_addr, 16, job.log_start
        ) || mem.touched(
            job.res_addr, 16, job.log_start
        )))
      slx_tb_error($sformatf("%s: operand or result buffer accessed", where));
  endfunction

  // Record as the covergroups take it, with the operand corners of its job.
  function void note_cover(slx_tb_job job, int unsigned status, int unsigned index, bit phase, bit rerun);
    slx_tb_big_t ones = (slx_tb_big_t'(1) << job.width) - 1;
    bit [31:0] ring = {
      12'h0, cq_log2[3:0], sq_log2[3:0], rerun, phase, index == 2 * sq_size() - 1, index >= sq_size(), status[7:0]
    };
    bit [31:0] corners = {
      27'h0,
      job.b[0] == 1'b0,
      job.swap,
      job.a == ones || job.b == ones,
      job.a == 1 || job.b == 1,
      job.a == job.b && job.a != 0
    };
    slx_tb_cover_note(COVER_RECORD, job.control, ring, corners, {job.width[15:0], job.power[15:0]});
  endfunction

  // Record write seen on the bus, before its data.
  function void record_write(bit [63:0] address, int unsigned beats);
    bit [63:0] expected = cq_base + 16 * (on_bus % cq_size());
    int unsigned position = on_bus - records;
    if (address != expected || beats != 1)
      slx_tb_error($sformatf(
                   "ctx %0d record %0d written at %h (%0d beats), expected %h", id, on_bus, address, beats, expected));
    if (on_bus >= released + cq_size())
      slx_tb_error($sformatf("ctx %0d record %0d overwrites a slot software still holds", id, on_bus));
    slx_tb_cover_note(COVER_CQ_FILL, on_bus - released, cq_size());
    if (position < pending.size()) begin
      slx_tb_job job = pending[position];
      job.record_cycle = slx_tb_cycle;
      if (mem.write_pending(job.res_addr, job.result_bytes()))
        slx_tb_error($sformatf("%s: record written before the result's write responses", job.describe()));
      mem.close_reads(job.a_addr, job.a_addr + job.operand_bytes(), {job.describe(), ", operand A"});
      mem.close_reads(job.b_addr, job.b_addr + job.operand_bytes(), {job.describe(), ", operand B"});
    end
    on_bus++;
  endfunction

  // Consumes what is posted, then drops the jobs that were allowed to end without a record.
  task settle(output slx_tb_job skipped[$]);
    consume();
    lock.get();
    skipped.delete();
    while (pending.size() != 0 && pending[0].may_skip) skipped.push_back(pending.pop_front());
    if (pending.size() != 0) slx_tb_error($sformatf("%s: no record", pending[0].describe()));
    pending.delete();
    lock.put();
  endtask

endclass
