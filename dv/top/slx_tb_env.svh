// Memory, register driver, contexts and the checks that span them

`include "slx_tb_key.svh"

class slx_tb_env extends slx_tb_mem_watch;

  slx_tb_mem mem;
  slx_tb_lite lite;
  slx_tb_key key;
  slx_tb_ctx ctx[$];
  slx_tb_rng rng;
  int unsigned build_width;
  int unsigned num_ctx;
  int unsigned num_cores;
  int unsigned credit_jobs;
  slx_tb_job vectors[$];
  bit [63:0] heap = 64'h0000_0040_0000_0000;
  bit consumer_on = 1;
  int unsigned poll_min = 16;
  int unsigned poll_max = 96;
  bit check_counters = 1;

  function new(virtual slx_tb_axi_if axi, virtual slx_tb_axil_if axil, int unsigned seed, int unsigned width,
               int unsigned contexts, int unsigned cores, int unsigned credits);
    rng = new(seed);
    mem = new(axi, seed * 3 + 1);
    lite = new(axil, seed * 5 + 2);
    mem.watch = this;
    build_width = width;
    num_ctx = contexts;
    num_cores = cores;
    credit_jobs = credits;
    for (int unsigned c = 0; c < contexts; c++) begin
      slx_tb_ctx context_model = new(c, lite, mem);
      ctx.push_back(context_model);
    end
  endfunction

  virtual function void write_addr(bit [63:0] addr, int unsigned beats);
    foreach (ctx[c])
    if (ctx[c].active && addr >= ctx[c].cq_base && addr < ctx[c].cq_base + 16 * ctx[c].cq_size())
      ctx[c].record_write(addr, beats);
  endfunction

  // VECTORS
  function void load_vectors(string path);
    int fd = $fopen(path, "r");
    string line;
    if (fd == 0) begin
      slx_tb_error($sformatf("cannot open vector file %s", path));
      return;
    end
    while ($fgets(
        line, fd
    )) begin
      slx_tb_job job = new();
      if (line.len() < 2 || line[0] == "#") continue;
      if (!job.parse(line)) begin
        slx_tb_error($sformatf("bad vector line: %s", line));
        continue;
      end
      vectors.push_back(job);
    end
    $fclose(fd);
    $display("[%0d] %0d vectors from %s", slx_tb_cycle, vectors.size(), path);
  endfunction

  // A job from the next vector, placed in memory with a valid descriptor.
  function slx_tb_job take(string name = "");
    slx_tb_job job;
    if (vectors.size() == 0) begin
      slx_tb_error("vector file exhausted");
      job = new();
      void'(job.parse($sformatf("1 0 %0h 3 5 0 1 0 2 1 1 0 3 0 0", build_width)));
    end else begin
      job = vectors.pop_front();
    end
    job.name = name;
    place(job);
    return job;
  endfunction

  // MEMORY LAYOUT
  function bit [63:0] alloc(int unsigned count, int unsigned align = 16);
    bit [63:0] addr;
    heap += 16 * rng.below(64);
    heap = (heap + align - 1) & ~(64'(align) - 1);
    addr = heap;
    heap += count;
    return addr;
  endfunction

  function bit [63:0] ring_base(int unsigned c, bit completion);
    return 64'h0000_0010_0000_0000 + 64'h10_0000 * c + (completion ? 64'h8_0000 : 0);
  endfunction

  function void place(slx_tb_job job);
    int unsigned size = job.operand_bytes();
    job.a_addr = alloc(size);
    job.b_addr = alloc(size);
    mem.poke_value(job.a_addr, job.a, size);
    mem.poke_value(job.b_addr, job.b, size);
    job.fill_bytes = job.result_bytes() + 32;
    job.res_addr   = alloc(job.fill_bytes);
    job.fill_addr  = job.res_addr;
    mem.fill(job.res_addr, job.fill_bytes, 8'hC3);
    job.make_descriptor({rng.next32(), rng.next32()});
  endfunction

  // CONTEXTS
  task setup(int unsigned c, int unsigned sq_bits = 4, int unsigned cq_bits = 4, int unsigned weight = 1);
    ctx[c].configure(ring_base(c, 0), ring_base(c, 1), sq_bits, cq_bits, weight);
  endtask

  task submit(int unsigned c, slx_tb_job job, bit doorbell = 1);
    ctx[c].push(job);
    if (doorbell) ctx[c].ring();
  endtask

  // The first operand read of a job shows that it has been given a staging
  // slot. Only accesses logged from index from on are looked at.
  task wait_operands(slx_tb_job job, int unsigned timeout, int unsigned from, output bit seen);
    longint unsigned start = slx_tb_cycle;
    int unsigned size = job.operand_bytes();
    do begin
      seen = mem.touched(job.a_addr, size, from) || mem.touched(job.b_addr, size, from);
      if (!seen) @(negedge lite.vif.clk);
    end while (!seen && slx_tb_cycle - start < timeout);
  endtask

  task consumer();
    forever begin
      repeat (poll_min + rng.below(poll_max - poll_min + 1)) @(negedge lite.vif.clk);
      if (!consumer_on || !lite.vif.rst_n) continue;
      foreach (ctx[c]) if (ctx[c].active && ctx[c].polled && ctx[c].pending.size() != 0) ctx[c].consume();
    end
  endtask

  function int unsigned outstanding();
    int unsigned count = 0;
    foreach (ctx[c]) foreach (ctx[c].pending[i]) if (!ctx[c].pending[i].may_skip) count++;
    return count;
  endfunction

  // Waits until every job that must complete has its record checked.
  task wait_all(int unsigned timeout);
    longint unsigned start = slx_tb_cycle;
    while (outstanding() != 0) begin
      if (slx_tb_cycle - start > timeout) begin
        foreach (ctx[c])
        if (ctx[c].pending.size() != 0)
          slx_tb_error($sformatf("%s: no record after %0d cycles", ctx[c].pending[0].describe(), timeout));
        return;
      end
      repeat (50) @(negedge lite.vif.clk);
    end
  endtask

  task wait_cycles(int unsigned count);
    repeat (count) @(negedge lite.vif.clk);
  endtask

  // Reset of the engine: the software state starts again, memory contents stay.
  function void forget();
    foreach (ctx[c]) begin
      ctx[c].forget();
      ctx[c].posted = 0;
      ctx[c].posted_error = 0;
    end
  endfunction

  // END OF TEST
  task finish(int unsigned timeout = 400000);
    bit [31:0] value;
    int unsigned posted = 0;
    int unsigned posted_error = 0;
    wait_all(timeout);
    wait_cycles(200);
    foreach (ctx[c]) begin
      if (ctx[c].active) ctx[c].consume();
      posted += ctx[c].posted;
      posted_error += ctx[c].posted_error;
      if (!ctx[c].active) continue;
      lite.read_ok(ctx[c].addr(REG_CQ_TAIL), value);
      if (value[15:0] != (ctx[c].records & (2 * ctx[c].cq_size() - 1)))
        slx_tb_error($sformatf("ctx %0d CQ_TAIL %0d after the last expected record %0d", c, value[15:0], ctx[c].records
                     ));
      lite.read_ok(ctx[c].addr(REG_CTX_STATUS), value);
      if (!value[2] || value[31:16] != 0) slx_tb_error($sformatf("ctx %0d not idle at the end (status %h)", c, value));
    end
    if (check_counters) begin
      lite.expect_read(REG_JOBS_DONE, posted);
      lite.expect_read(REG_JOBS_ERROR, posted_error);
      lite.expect_read(REG_FAULTS, 0);
      lite.expect_read(REG_KEY_ABANDONED, key.abandoned);
    end
    if (!mem.idle()) slx_tb_error("memory transfers still open at the end");
    slx_tb_note($sformatf("%0d operand buffers checked against the AW of their record", mem.closed_checks));
  endtask

endclass

`include "slx_tb_dbg.svh"
