// Test cases of tb_slx_ring, included into the testbench module.

// HELPERS
task automatic consume(input int unsigned c);
  axi_resp_e resp;
  logic [31:0] tail;
  reg_read(ctx_reg(c, RegCqTail), tail, resp);
  write_expect(ctx_reg(c, RegCqHead), tail, RESP_OKAY, "completion head");
endtask

task automatic expect_state(input int unsigned c, input slx_ctx_state_e state, input string what);
  read_expect(ctx_reg(c, RegCtxStatus), 32'(state), 32'h3, RESP_OKAY, what);
endtask

// Software leaves ERROR by clearing enable once idle, and then enables again.
task automatic recover(input int unsigned c, input string what);
  wait_idle(c, 5000, what);
  write_expect(ctx_reg(c, RegCtxCtrl), 32'h0100, RESP_OKAY, {what, ": clear enable"});
  wait_cycles(2);
  expect_state(c, CTX_DISABLED, {what, ": disabled"});
  forget_unfetched(c);
  write_expect(RegIrqStatus, 32'hFFFF_FFFF, RESP_OKAY, {what, ": clear interrupts"});
  enable_ctx(c, 1);
  wait_cycles(2);
  expect_state(c, CTX_ACTIVE, {what, ": active again"});
endtask

// Posted descriptors that were never fetched get no record.
task automatic forget_unfetched(input int unsigned c);
  foreach (posted[key]) begin
    if (key / 65536 == c) begin
      posted.delete(key);
      open_count[c]--;
    end
  end
endtask

function automatic bit slot_read(input int unsigned c, input int unsigned index);
  longint unsigned address;
  address = sq_base[c] + 64'(index & ((1 << sq_log2[c]) - 1)) * 64;
  foreach (u_mem.read_log[i]) begin
    if (u_mem.read_log[i] == address) return 1;
  end
  return 0;
endfunction

task automatic wait_fetches(input int unsigned c, input int unsigned count,
                            input int unsigned limit);
  int unsigned spent;
  spent = 0;
  while (fetch_count[c] < count && spent < limit) begin
    @(posedge clk);
    spent++;
  end
endtask

// DOORBELL AND FETCH
task automatic case_doorbell_fetch();
  setup_ctx(0, 3, 4, 1);
  post(0, 5, KIND_VALID);
  wait_records(0, 3000, "first batch");
  read_expect(ctx_reg(0, RegSqHead), 5, 32'hFFFF, RESP_OKAY, "sq head after 5");
  read_expect(ctx_reg(0, RegCqTail), 5, 32'hFFFF, RESP_OKAY, "cq tail after 5");
  read_expect(ctx_reg(0, RegCtxStatus), 32'h0000_0005, 32'hFFFF_0007, RESP_OKAY, "idle and active");

  // wrap both rings several times
  for (int round = 0; round < 5; round++) begin
    consume(0);
    post(0, 3, KIND_VALID);
    post(0, 3 + random_below(3), KIND_VALID);
    wait_records(0, 4000, "wrap");
  end
  check(fetch_count[0] == record_count[0], "every fetch has its record");
  read_expect(ctx_reg(0, RegSqHead), sw_tail[0], 32'hFFFF, RESP_OKAY, "sq head after wrap");

  // two contexts at once
  setup_ctx(CtxLast, 5, 12, 2);
  consume(0);
  post(0, 8, KIND_VALID);
  post(CtxLast, 30, KIND_VALID);
  wait_records(0, 6000, "two contexts");
  wait_records(CtxLast, 6000, "two contexts");
endtask

// VALIDATION ORDER
task automatic case_validation();
  logic [31:0] value;
  axi_resp_e resp;
  setup_ctx(0, 6, 12, 1);
  for (int kind = KIND_VALID; kind <= KIND_READ_ERROR; kind++) post(0, 3, kind_e'(kind));
  post(0, 40, KIND_MIXED);
  wait_records(0, 20000, "validation");
  reg_read(RegJobsDone, value, resp);
  check(value == record_count[0], $sformatf("JOBS_DONE %0d, records %0d", value, record_count[0]));
  reg_read(RegJobsError, value, resp);
  check(value == error_records, $sformatf("JOBS_ERROR %0d, expected %0d", value, error_records));
endtask

// WEIGHTED ROUND-ROBIN
task automatic case_fairness();
  int unsigned weight[3];
  int unsigned count[3];
  int unsigned run_length;
  int unsigned window;
  weight = '{1, 2, 4};
  u_sink.ready_pct = 100;
  u_sink.run_min = 1;
  u_sink.run_max = 2;
  u_sink.notice_pct = 100;
  u_sink.err_ready_pct = 100;
  u_mem.latency_min = 2;
  u_mem.latency_max = 6;
  u_mem.ready_pct = 100;
  u_mem.gap_pct = 0;

  // Everything is posted during the sweep, so all three start together.
  setup_ctx(0, 7, 12, 0);  // weight 0 counts as 1
  setup_ctx(1, 7, 12, weight[1]);
  setup_ctx(2, 7, 12, weight[2]);
  post(0, 60, KIND_VALID);
  post(1, 60, KIND_VALID);
  post(2, 60, KIND_VALID);
  check(!sweep_done, "setup finished within the sweep");
  check(fetch_count[0] + fetch_count[1] + fetch_count[2] == 0, "no fetch during the sweep");
  wait_records(0, 20000, "fairness");
  wait_records(1, 20000, "fairness");
  wait_records(2, 20000, "fairness");

  window = 70;
  count = '{0, 0, 0};
  run_length = 0;
  for (int unsigned i = 0; i < window && i < pick_log.size(); i++) begin
    count[pick_log[i]]++;
    run_length = (i > 0 && pick_log[i] == pick_log[i-1]) ? run_length + 1 : 1;
    check(run_length <= weight[pick_log[i]], $sformatf(
          "context %0d picked %0d in a row", pick_log[i], run_length));
  end
  for (int unsigned c = 0; c < 3; c++) begin
    int unsigned ideal;
    ideal = window * weight[c] / 7;
    check(count[c] + 2 >= ideal && count[c] <= ideal + 2, $sformatf(
          "context %0d got %0d of %0d picks, ideal %0d", c, count[c], window, ideal));
  end
endtask

// FULL COMPLETION RING
task automatic case_cq_full();
  setup_ctx(0, 3, 1, 1);
  setup_ctx(CtxLast, 5, 12, 1);
  watch(0);
  watch(CtxLast);
  post(0, 6, KIND_VALID);
  post(CtxLast, 25, KIND_MIXED);
  wait_records(CtxLast, 20000, "other context");
  wait_cycles(200);
  check(fetch_count[0] == 2, $sformatf("full context fetched %0d", fetch_count[0]));
  check(record_count[0] == 2, $sformatf("full context has %0d records", record_count[0]));
  read_expect(ctx_reg(0, RegCtxStatus), 32'h0000_0005, 32'hFFFF_0007, RESP_OKAY,
              "full context idle");
  for (int round = 0; round < 2; round++) begin
    consume(0);
    wait_cycles(300);
    check(fetch_count[0] == 4 + 2 * round, $sformatf(
          "after release %0d fetched %0d", round, fetch_count[0]));
  end
  wait_records(0, 2000, "full context");
endtask

// CREDITS
task automatic case_credits();
  longint started;
  u_sink.ready_pct = 100;
  u_sink.run_min = 1;
  u_sink.run_max = 4;
  u_sink.long_cycles = 3000;
  setup_ctx(0, 5, 12, 1);
  setup_ctx(CtxLast, 6, 12, 1);
  watch(0);
  watch(CtxLast);
  post(0, 1, KIND_LONG);
  while (dispatch_count[0] == 0) @(posedge clk);
  started = cycle;
  post(0, 20, KIND_OPCODE);
  post(CtxLast, 60, KIND_VALID);
  wait_records(CtxLast, 2500, "other context behind a long job");
  check(cycle - started < 2500, "other context finished during the long job");
  check(open_count[0] == 21, $sformatf("long context has %0d open", open_count[0]));
  check(fetch_count[0] == CreditJobs, $sformatf(
        "long context fetched %0d, credit %0d", fetch_count[0], CreditJobs));
  wait_records(0, 6000, "long context");
  check(max_outstanding[0] == CreditJobs, $sformatf("credit use peaked at %0d", max_outstanding[0]
        ));
  check(max_outstanding[CtxLast] <= CreditJobs, "other context within its credit");
endtask

// NONSENSE POINTERS
task automatic case_bad_pointers();
  setup_ctx(0, 3, 4, 1);
  setup_ctx(CtxLast, 5, 12, 1);
  watch(CtxLast);
  post(CtxLast, 30, KIND_VALID);
  write_expect(RegIrqMask, 32'h0001_0000, RESP_OKAY, "interrupt mask");

  // tail beyond twice the ring
  write_expect(ctx_reg(0, RegSqTail), 16, RESP_SLVERR, "tail out of range");
  wait_cycles(2);
  expect_state(0, CTX_ERROR, "tail out of range");
  read_expect(RegIrqStatus, 32'h0001_0000, 32'hFFFF_FFFF, RESP_OKAY, "error interrupt");
  check(irq, "interrupt line raised");
  write_expect(ctx_reg(0, RegSqTail), 0, RESP_SLVERR, "doorbell in ERROR");
  recover(0, "tail out of range");
  check(!irq, "interrupt line cleared");

  // tail more than a ring ahead of the head
  write_expect(ctx_reg(0, RegSqTail), 9, RESP_SLVERR, "tail too far");
  wait_cycles(2);
  expect_state(0, CTX_ERROR, "tail too far");
  recover(0, "tail too far");

  // a full ring is fine
  post(0, 8, KIND_VALID);
  wait_records(0, 4000, "full ring");

  // tail moving backwards
  post(0, 3, KIND_VALID);
  wait_records(0, 4000, "before backwards");
  write_expect(ctx_reg(0, RegSqTail), (sw_tail[0] - 1) & sq_mask(0), RESP_SLVERR, "tail backwards");
  wait_cycles(2);
  expect_state(0, CTX_ERROR, "tail backwards");
  recover(0, "tail backwards");

  // tail moving backwards within the ring, with the head held by drain
  write_expect(ctx_reg(0, RegCtxCtrl), 32'h0105, RESP_OKAY, "drain");
  post(0, 5, KIND_VALID);
  write_expect(ctx_reg(0, RegSqTail), (sw_tail[0] - 2) & sq_mask(0), RESP_SLVERR,
               "tail backwards within the ring");
  wait_cycles(2);
  expect_state(0, CTX_ERROR, "tail backwards within the ring");
  recover(0, "tail backwards within the ring");

  // completion head beyond the tail, out of range and backwards
  post(0, 3, KIND_VALID);
  wait_records(0, 4000, "before head");
  write_expect(ctx_reg(0, RegCqHead), 4, RESP_SLVERR, "head beyond tail");
  wait_cycles(2);
  expect_state(0, CTX_ERROR, "head beyond tail");
  recover(0, "head beyond tail");
  post(0, 3, KIND_VALID);
  wait_records(0, 4000, "before head range");
  write_expect(ctx_reg(0, RegCqHead), 32, RESP_SLVERR, "head out of range");
  wait_cycles(2);
  expect_state(0, CTX_ERROR, "head out of range");
  recover(0, "head out of range");
  post(0, 3, KIND_VALID);
  wait_records(0, 4000, "before head backwards");
  write_expect(ctx_reg(0, RegCqHead), 2, RESP_OKAY, "head forward");
  write_expect(ctx_reg(0, RegCqHead), 1, RESP_SLVERR, "head backwards");
  wait_cycles(2);
  expect_state(0, CTX_ERROR, "head backwards");
  recover(0, "head backwards");

  // ERROR stops fetching, and accepted jobs still complete
  u_sink.run_min = 40;
  u_sink.run_max = 60;
  post(0, 6, KIND_VALID);
  wait_fetches(0, 1, 1000);
  write_expect(ctx_reg(0, RegCqHead), 30, RESP_SLVERR, "head during traffic");
  wait_idle(0, 5000, "error with jobs");
  wait_cycles(50);
  check(record_count[0] == fetch_count[0], $sformatf(
        "%0d records for %0d fetches", record_count[0], fetch_count[0]));
  check(fetch_count[0] < 6, "error stopped fetching");
  expect_state(0, CTX_ERROR, "error with jobs");
  recover(0, "error with jobs");
  u_sink.run_min = 1;
  u_sink.run_max = 8;

  // record write error from slx_cpl, which still completes its slot
  u_sink.record_error_ctx = 0;
  u_sink.record_error_request = 1;
  post(0, 1, KIND_VALID);
  wait_records(0, 3000, "record error");
  wait_cycles(3);
  expect_state(0, CTX_ERROR, "record error");
  recover(0, "record error");

  // doorbell to a disabled context
  write_expect(ctx_reg(0, RegCtxCtrl), 32'h0, RESP_OKAY, "disable");
  write_expect(ctx_reg(0, RegSqTail), 1, RESP_SLVERR, "doorbell while disabled");
  wait_cycles(2);
  expect_state(0, CTX_DISABLED, "doorbell while disabled");
  read_expect(RegIrqStatus, 32'h0001_0000, 32'h0001_0000, RESP_OKAY, "disabled error interrupt");

  wait_records(CtxLast, 20000, "other context");
endtask

// REGISTER MAP
task automatic case_registers();
  logic [31:0] first;
  logic [31:0] second;
  axi_resp_e resp;
  read_expect(RegId, 32'h534C_5847, '1, RESP_OKAY, "ID");
  read_expect(RegConfig,
              32'(W) | (32'(NUM_CORES - 1) << 12) | (32'(NUM_CTX) << 15) | (32'(CreditJobs) << 20) |
              (32'(Release) << 28),
              '1, RESP_OKAY, "CONFIG");
  read_expect(RegStatus, 32'h7, '1, RESP_OKAY, "STATUS");
  write_expect(RegId, 0, RESP_SLVERR, "ID is read-only");
  write_expect(RegConfig, 0, RESP_SLVERR, "CONFIG is read-only");
  write_expect(RegStatus, 0, RESP_SLVERR, "STATUS is read-only");
  write_expect(RegJobsDone, 0, RESP_SLVERR, "counter is read-only");
  write_expect(RegCycles, 0, RESP_SLVERR, "CYCLES is read-only");
  write_expect(ctx_reg(0, RegSqHead), 0, RESP_SLVERR, "SQ_HEAD is read-only");
  write_expect(ctx_reg(0, RegCtxStatus), 0, RESP_SLVERR, "CTX_STATUS is read-only");
  read_expect(12'h024, 0, '1, RESP_OKAY, "KEY_DROPPED");
  write_expect(12'h024, 0, RESP_SLVERR, "KEY_DROPPED is read-only");
  read_expect(12'h028, 0, '1, RESP_OKAY, "KEY_ABANDONED");
  write_expect(12'h028, 0, RESP_SLVERR, "KEY_ABANDONED is read-only");
  read_expect(12'h02C, 0, '1, RESP_SLVERR, "unmapped global");
  write_expect(12'h02C, 0, RESP_SLVERR, "unmapped global write");
  read_expect(12'h054, 0, '1, RESP_SLVERR, "after BUSY3");
  read_expect(ctx_reg(0, 12'h2C), 0, '1, RESP_SLVERR, "unmapped context offset");
  read_expect(12'h900, 0, '1, RESP_SLVERR, "unmapped window");
  if (NUM_CTX < 16) read_expect(ctx_reg(NUM_CTX, RegSqBaseLo), 0, '1, RESP_SLVERR, "no context");
  for (int unsigned k = NUM_CORES; k < 4; k++) begin
    read_expect(RegBusy0 + 12'(4 * k), 0, '1, RESP_OKAY, "absent core busy");
  end

  // reset values and outputs
  read_expect(RegCoalCount, 1, '1, RESP_OKAY, "COAL_COUNT reset");
  read_expect(RegKeyTimeout, 32'h0010_0000, '1, RESP_OKAY, "KEY_TIMEOUT reset");
  write_expect(RegCoalCount, 32'h1FF, RESP_OKAY, "COAL_COUNT");
  write_expect(RegCoalTimeout, 32'h1_2345, RESP_OKAY, "COAL_TIMEOUT");
  write_expect(RegKeyTimeout, 32'hDEAD_BEEF, RESP_OKAY, "KEY_TIMEOUT");
  read_expect(RegCoalCount, 32'hFF, '1, RESP_OKAY, "COAL_COUNT");
  read_expect(RegCoalTimeout, 32'h2345, '1, RESP_OKAY, "COAL_TIMEOUT");
  check(coal_count == 8'hFF && coal_timeout == 16'h2345 && key_timeout == 32'hDEAD_BEEF,
        "coalescing and key outputs");
  write_expect(RegIrqMask, 32'hA5A5_0F0F, RESP_OKAY, "IRQ_MASK");
  read_expect(RegIrqMask, 32'hA5A5_0F0F, '1, RESP_OKAY, "IRQ_MASK");
  reg_read(RegCycles, first, resp);
  reg_read(RegCycles, second, resp);
  check(second > first, "CYCLES counts");

  // partial strobes change nothing
  begin
    reg_write(ctx_reg(0, RegSqBaseLo), 32'h1234_5600, resp, 4'h3);
    check(resp == RESP_SLVERR, "partial strobe refused");
    read_expect(ctx_reg(0, RegSqBaseLo), 0, '1, RESP_OKAY, "partial strobe ignored");
  end

  // base alignment and ring sizes
  write_expect(ctx_reg(0, RegSqBaseLo), 32'h20, RESP_SLVERR, "sq base misaligned");
  write_expect(ctx_reg(0, RegCqBaseLo), 32'h8, RESP_SLVERR, "cq base misaligned");
  write_expect(ctx_reg(0, RegCqBaseLo), 32'h10, RESP_OKAY, "cq base aligned");
  write_expect(ctx_reg(0, RegCqBaseHi), 32'hFEED, RESP_OKAY, "cq base hi");
  read_expect(ctx_reg(0, RegCqBaseHi), 32'hFEED, '1, RESP_OKAY, "cq base hi");
  write_expect(ctx_reg(0, RegCtxCtrl), 1, RESP_SLVERR, "enable with zero sizes");
  write_expect(ctx_reg(0, RegRingSize), 32'h0D01, RESP_OKAY, "ring size 13");
  write_expect(ctx_reg(0, RegCtxCtrl), 1, RESP_SLVERR, "enable with size 13");
  write_expect(ctx_reg(0, RegRingSize), 32'h010D, RESP_OKAY, "ring size 13");
  write_expect(ctx_reg(0, RegCtxCtrl), 1, RESP_SLVERR, "enable with size 13");
  read_expect(ctx_reg(0, RegRingSize), 32'h010D, '1, RESP_OKAY, "ring size read back");

  // a running context refuses reconfiguration
  setup_ctx(0, 4, 12, 3);
  read_expect(ctx_reg(0, RegCtxCtrl), 32'h0301, '1, RESP_OKAY, "CTX_CTRL read back");
  write_expect(ctx_reg(0, RegSqBaseLo), 0, RESP_SLVERR, "base while active");
  write_expect(ctx_reg(0, RegCqBaseHi), 0, RESP_SLVERR, "base while active");
  write_expect(ctx_reg(0, RegRingSize), 32'h0404, RESP_SLVERR, "size while active");
  post(0, 12, KIND_MIXED);
  post(0, 3, KIND_VALID);
  wait_records(0, 6000, "registers traffic");
  read_expect(RegJobsDone, record_count[0], '1, RESP_OKAY, "JOBS_DONE");
  reg_read(RegBusy0, first, resp);
  check(first != 0, "BUSY0 counts");

  // debug window while permitted
  write_expect(RegDbgSelect, 32'h0000_0A05, RESP_OKAY, "DBG_SELECT");
  read_expect(RegDbgSelect, 32'h0000_0A05, '1, RESP_OKAY, "DBG_SELECT");
  write_expect(RegDbgCtrl, 32'h11, RESP_OKAY, "DBG_CTRL");
  read_expect(RegDbgCtrl, 32'h11, '1, RESP_OKAY, "DBG_CTRL");
  write_expect(RegDbgCtrl, 32'h31, RESP_SLVERR, "DBG_CTRL of an absent core");
  read_expect(RegDbgCtrl, 32'h11, '1, RESP_OKAY, "refused DBG_CTRL changed nothing");
  read_expect(RegDbgStatus, 32'h2, '1, RESP_OKAY, "DBG_STATUS");
  read_expect(RegDbgData, 0, '1, RESP_SLVERR, "DBG_DATA of a core that is not halted");
  write_expect(RegDbgData, 0, RESP_SLVERR, "DBG_DATA is read-only");
  write_expect(RegDbgStatus, 0, RESP_SLVERR, "DBG_STATUS is read-only");
  read_expect(12'h810, 0, '1, RESP_SLVERR, "unmapped debug");

  // strap low
  debug_en = 1'b0;
  wait_cycles(2);
  read_expect(RegStatus, 32'h1, '1, RESP_OKAY, "STATUS without strap");
  read_expect(RegDbgSelect, 0, '1, RESP_SLVERR, "debug without strap");
  write_expect(RegDbgSelect, 0, RESP_SLVERR, "debug write without strap");
  debug_en = 1'b1;
  wait_cycles(2);
  read_expect(RegDbgSelect, 32'h0000_0A05, '1, RESP_OKAY, "refused write changed nothing");
endtask

// LOCK
task automatic case_lock();
  // debug is refused until the sweep ends
  check(!sweep_done, "lock case starts in the sweep");
  read_expect(RegDbgCtrl, 0, '1, RESP_SLVERR, "debug during the sweep");
  read_expect(RegStatus, 32'h4, '1, RESP_OKAY, "STATUS during the sweep");
  wait (sweep_done);
  wait_cycles(2);

  setup_ctx(0, 4, 12, 2);
  watch(0);
  post(0, 5, KIND_VALID);
  write_expect(RegCtrl, 1, RESP_OKAY, "set lock");
  write_expect(ctx_reg(0, RegCtxCtrl), 32'h0301, RESP_SLVERR, "weight under lock");
  read_expect(RegCtrl, 1, '1, RESP_OKAY, "CTRL");
  read_expect(RegStatus, 32'hD, '1, RESP_OKAY, "STATUS locked");
  check(lock, "lock output");
  write_expect(RegCtrl, 0, RESP_OKAY, "CTRL write of zero");
  read_expect(RegCtrl, 1, '1, RESP_OKAY, "lock is sticky");
  wait_records(0, 3000, "locked traffic");
  write_expect(ctx_reg(0, RegCtxCtrl), 32'h0200, RESP_SLVERR, "disable under lock");
  write_expect(ctx_reg(0, RegCtxCtrl), 32'h0205, RESP_OKAY, "drain under lock");
  read_expect(ctx_reg(0, RegCtxCtrl), 32'h0205, '1, RESP_OKAY, "drain set");
  write_expect(ctx_reg(0, RegCtxCtrl), 32'h0201, RESP_OKAY, "drain cleared under lock");
  post(0, 3, KIND_VALID);
  wait_records(0, 3000, "doorbell under lock");
  consume(0);
  watch_active[0] = 0;
  write_expect(ctx_reg(0, RegCtxCtrl), 32'h0203, RESP_OKAY, "abort under lock");
  wait_cycles(20);
  expect_state(0, CTX_ACTIVE, "abort under lock finished");

  // a disabled context can still be set up and enabled
  setup_ctx(CtxLast, 3, 3, 5);
  write_expect(ctx_reg(CtxLast, RegCtxCtrl), 32'h0601, RESP_SLVERR, "weight after enable");
  post(CtxLast, 4, KIND_VALID);
  wait_records(CtxLast, 3000, "enabled under lock");

  // debug window refused
  read_expect(RegDbgCtrl, 0, '1, RESP_SLVERR, "debug read under lock");
  write_expect(RegDbgSelect, 1, RESP_SLVERR, "debug write under lock");
  read_expect(RegDbgData, 0, '1, RESP_SLVERR, "debug data under lock");
endtask

// ABORT
task automatic case_abort();
  logic [31:0] value;
  axi_resp_e resp;
  int unsigned fetched;
  int unsigned first_skipped;
  u_mem.latency_min  = 60;
  u_mem.latency_max  = 120;
  u_sink.long_cycles = 100000;
  setup_ctx(0, 4, 12, 1);
  setup_ctx(CtxLast, 5, 12, 1);
  watch(CtxLast);
  write_expect(RegIrqMask, 32'hFFFF_0000, RESP_OKAY, "error interrupt mask");

  post(0, 1, KIND_LONG);
  while (dispatch_count[0] == 0) @(posedge clk);
  u_sink.hold_cores = 1;
  post(0, 11, KIND_VALID);
  wait_fetches(0, 5, 2000);
  wait_cycles(400);
  fetched = fetch_count[0];
  check(fetched == 5, $sformatf("%0d fetched before the abort", fetched));

  // hold the error path so ABORTING can be seen
  u_sink.err_ready_pct = 0;
  aborted_ok[0] = 1;
  write_expect(ctx_reg(0, RegCtxCtrl), 32'h0103, RESP_OKAY, "abort");
  post(CtxLast, 10, KIND_VALID);
  wait_cycles(4);
  read_expect(ctx_reg(0, RegCtxCtrl), 32'h0103, '1, RESP_OKAY, "abort reads 1");
  expect_state(0, CTX_ABORTING, "aborting");
  write_expect(ctx_reg(0, RegSqTail), (sw_tail[0] + 1) & sq_mask(0), RESP_SLVERR,
               "doorbell while aborting");
  wait_cycles(2);
  expect_state(0, CTX_ABORTING, "doorbell left state alone");
  read_expect(RegIrqStatus, 0, 32'h0001_0000, RESP_OKAY, "no error interrupt");
  check(!irq, "no interrupt for a refused doorbell while aborting");
  u_sink.err_ready_pct = 100;
  wait_idle(0, 3000, "abort");
  wait_cycles(2);
  expect_state(0, CTX_ACTIVE, "abort finished");
  read_expect(ctx_reg(0, RegCtxCtrl), 32'h0101, '1, RESP_OKAY, "abort reads 0");
  read_expect(ctx_reg(0, RegSqHead), sw_tail[0], 32'hFFFF, RESP_OKAY, "head jumped to tail");
  check(record_count[0] == fetched, $sformatf(
        "%0d records for %0d fetched", record_count[0], fetched));
  first_skipped = fetched;
  for (int unsigned i = first_skipped; i < 12; i++) begin
    check(!slot_read(0, i), $sformatf("skipped index %0d was read", i));
  end
  forget_unfetched(0);
  next_record[0] = sw_tail[0];
  next_fetch[0] = sw_tail[0];
  aborted_ok[0] = 0;
  u_sink.hold_cores = 0;

  post(0, 3, KIND_VALID);
  wait_records(0, 3000, "after abort");
  wait_records(CtxLast, 6000, "other context");
  reg_read(RegIrqStatus, value, resp);
  check(value == 0, "no interrupt from the abort");

  // abort out of ERROR
  u_sink.record_error_ctx = 0;
  u_sink.record_error_request = 1;
  post(0, 1, KIND_VALID);
  wait_records(0, 3000, "record error before abort");
  wait_cycles(3);
  expect_state(0, CTX_ERROR, "record error before abort");
  write_expect(ctx_reg(0, RegCtxCtrl), 32'h0103, RESP_OKAY, "abort from ERROR");
  wait_cycles(4);
  expect_state(0, CTX_ACTIVE, "abort from ERROR finished");
  post(0, 2, KIND_VALID);
  wait_records(0, 3000, "after abort from ERROR");
endtask

// DRAIN AND DISABLE
task automatic case_drain_disable();
  setup_ctx(0, 5, 12, 1);
  write_expect(ctx_reg(0, RegCtxCtrl), 32'h0105, RESP_OKAY, "drain");
  post(0, 5, KIND_VALID);
  wait_cycles(300);
  check(fetch_count[0] == 0, "drain stops fetching");
  read_expect(ctx_reg(0, RegCtxStatus), 32'h0000_0005, 32'hFFFF_0007, RESP_OKAY, "drain idle");
  write_expect(ctx_reg(0, RegCtxCtrl), 32'h0101, RESP_OKAY, "drain cleared");
  wait_records(0, 3000, "after drain");

  // clearing enable is refused while jobs are accepted
  u_sink.hold_cores = 1;
  post(0, 4, KIND_VALID);
  wait_fetches(0, 6, 2000);
  write_expect(ctx_reg(0, RegCtxCtrl), 32'h0100, RESP_SLVERR, "disable while busy");
  u_sink.hold_cores = 0;
  wait_records(0, 3000, "before disable");
  write_expect(ctx_reg(0, RegCtxCtrl), 32'h0100, RESP_OKAY, "disable when idle");
  wait_cycles(2);
  expect_state(0, CTX_DISABLED, "disabled");
  write_expect(ctx_reg(0, RegSqBaseLo), 32'h40, RESP_OKAY, "base while disabled");
  write_expect(ctx_reg(0, RegSqBaseLo), sq_base[0][31:0], RESP_OKAY, "base back");

  // enabling clears every index
  enable_ctx(0, 1);
  wait_cycles(2);
  read_expect(ctx_reg(0, RegSqTail), 0, '1, RESP_OKAY, "SQ_TAIL cleared");
  read_expect(ctx_reg(0, RegSqHead), 0, '1, RESP_OKAY, "SQ_HEAD cleared");
  read_expect(ctx_reg(0, RegCqHead), 0, '1, RESP_OKAY, "CQ_HEAD cleared");
  read_expect(ctx_reg(0, RegCqTail), 0, '1, RESP_OKAY, "CQ_TAIL cleared");
  post(0, 4, KIND_VALID);
  wait_records(0, 3000, "after enable");
endtask

// RESET IN TRAFFIC
task automatic case_reset_traffic();
  bit aw_seen;
  bit w_seen;
  bit ar_seen;
  int unsigned after;
  int unsigned aw_cycle;
  int unsigned ar_cycle;
  setup_ctx(0, 5, 12, 1);
  setup_ctx(1, 5, 12, 2);
  setup_ctx(CtxLast, 4, 3, 1);
  post(0, 20, KIND_MIXED);
  post(1, 20, KIND_MIXED);
  post(CtxLast, 10, KIND_MIXED);
  wait_cycles(150 + random_below(100));
  check(record_count[0] + record_count[1] > 0, "traffic running at reset");

  // reset, then a write and a read presented in the first cycle after the release
  sweep_cycles = 100;
  apply_reset(4);
  axil_req.aw_valid <= 1'b1;
  axil_req.aw_addr  <= ctx_reg(0, RegSqTail);
  axil_req.w_valid  <= 1'b1;
  axil_req.w_data   <= 1;
  axil_req.w_strb   <= 4'hF;
  axil_req.ar_valid <= 1'b1;
  axil_req.ar_addr  <= RegId;
  aw_seen = 0;
  w_seen  = 0;
  ar_seen = 0;
  after   = 0;
  while (!(aw_seen && w_seen && ar_seen) && after < 10) begin
    @(posedge clk);
    after++;
    if (axil_req.aw_valid && axil_rsp.aw_ready) begin
      aw_seen  = 1;
      aw_cycle = after;
      axil_req.aw_valid <= 1'b0;
    end
    if (axil_req.w_valid && axil_rsp.w_ready) begin
      w_seen = 1;
      axil_req.w_valid <= 1'b0;
    end
    if (axil_req.ar_valid && axil_rsp.ar_ready) begin
      ar_seen  = 1;
      ar_cycle = after;
      axil_req.ar_valid <= 1'b0;
    end
  end
  check(aw_seen && w_seen && ar_seen && aw_cycle == 2 && ar_cycle == 2, $sformatf(
        "first transfers in cycle %0d and %0d after the release", aw_cycle, ar_cycle));
  // The read answers before the doorbell, whose check takes a cycle more.
  axil_req.b_ready <= 1'b1;
  axil_req.r_ready <= 1'b1;
  aw_seen = 0;
  ar_seen = 0;
  after   = 0;
  while (!(aw_seen && ar_seen) && after < 20) begin
    @(posedge clk);
    after++;
    if (axil_rsp.b_valid && axil_req.b_ready) begin
      aw_seen = 1;
      check(axil_rsp.b_resp == RESP_SLVERR, "doorbell to a disabled context after reset");
      axil_req.b_ready <= 1'b0;
    end
    if (axil_rsp.r_valid && axil_req.r_ready) begin
      ar_seen = 1;
      check(axil_rsp.r_resp == RESP_OKAY && axil_rsp.r_data == 32'h534C_5847, "ID after reset");
      axil_req.r_ready <= 1'b0;
    end
  end
  check(aw_seen && ar_seen, "responses after reset");
  axil_req.b_ready <= 1'b0;
  axil_req.r_ready <= 1'b0;
  expect_state(0, CTX_DISABLED, "state after reset");

  // set up and ring during the sweep, which takes effect afterwards
  setup_ctx(0, 5, 12, 1);
  post(0, 6, KIND_MIXED);
  check(!sweep_done, "doorbell accepted during the sweep");
  check(fetch_count[0] == 0, "no fetch during the sweep");
  wait_records(0, 4000, "after reset");
endtask

// DEBUG HALT AGAINST SECRET DISPATCH
// Halt writes for core 0 land at random points while secret jobs are dispatched. A
// halt answered OKAY must still be set when read back, and the monitor checks that
// no secret job reaches a halted core.
task automatic case_halt_secret();
  axi_resp_e   resp;
  int unsigned granted;
  int unsigned refused;
  int unsigned offers_before;
  int unsigned picks_before;
  granted = 0;
  refused = 0;
  offers_before = late_offers;
  picks_before = late_picks;
  secret_on_core0 = 0;
  secret_elsewhere = 0;
  u_sink.run_min = 1;
  u_sink.run_max = 6;
  u_sink.ready_pct = 90;
  setup_ctx(0, 7, 12, 4);
  for (int round = 0; round < 8; round++) begin
    post(0, 24, KIND_SECRET);
    for (int i = 0; i < 16; i++) begin
      wait_cycles(random_below(5));
      reg_write(RegDbgCtrl, 32'h01, resp);
      if (resp == RESP_OKAY) begin
        granted++;
        wait_cycles(random_below(24));
        read_expect(RegDbgCtrl, 32'h01, 32'h33, RESP_OKAY, "halt kept while secret jobs flow");
        write_expect(RegDbgCtrl, 32'h00, RESP_OKAY, "halt cleared");
      end else begin
        refused++;
      end
    end
    wait_records(0, 20000, "secret jobs around halts");
    consume(0);
  end
  $display("halt writes: %0d answered OKAY, %0d refused; secret jobs on core 0 %0d, elsewhere %0d",
           granted, refused, secret_on_core0, secret_elsewhere);
  $display("halt written as a secret job was offered %0d times, picked %0d times",
           late_offers - offers_before, late_picks - picks_before);
  check(
      granted > 0 && refused > 0 && secret_on_core0 > 0 && (secret_elsewhere > 0 || NUM_CORES == 1),
      "halt case did not see both outcomes");
  check(late_offers > offers_before && late_picks > picks_before,
        "halt write never met a secret pick");
endtask

// IRQ_STATUS CLEAR AGAINST A NEW EVENT
// The event comes one cycle before, in, or one cycle after the cycle in which the
// W1C write is performed, which is the cycle after AW and W are taken.
task automatic case_irq_meet();
  for (int offset = -1; offset <= 1; offset++) begin
    int unsigned meets_before;
    @(posedge clk);
    irq_event[0] <= 1'b1;
    @(posedge clk);
    irq_event[0] <= 1'b0;
    wait_cycles(2);
    read_expect(RegIrqStatus, 32'h1, 32'h1, RESP_OKAY, "completion bit set by its event");
    meets_before = irq_meets;

    @(posedge clk);
    axil_req.aw_valid <= 1'b1;
    axil_req.aw_addr  <= RegIrqStatus;
    axil_req.w_valid  <= 1'b1;
    axil_req.w_data   <= 32'h1;
    axil_req.w_strb   <= 4'hF;
    irq_event[0]      <= (offset == -1);
    @(posedge clk);
    check(axil_rsp.aw_ready && axil_rsp.w_ready, "IRQ_STATUS write taken at once");
    axil_req.aw_valid <= 1'b0;
    axil_req.w_valid  <= 1'b0;
    irq_event[0]      <= (offset == 0);
    @(posedge clk);
    irq_event[0] <= (offset == 1);
    @(posedge clk);
    irq_event[0] <= 1'b0;
    axil_req.b_ready <= 1'b1;
    do @(posedge clk); while (!axil_rsp.b_valid);
    check(axil_rsp.b_resp == RESP_OKAY, "IRQ_STATUS write answered");
    axil_req.b_ready <= 1'b0;

    read_expect(RegIrqStatus, (offset >= 0) ? 32'h1 : 32'h0, 32'h1, RESP_OKAY, $sformatf(
                "completion bit after a clear with the event %0d cycles from it", offset));
    if (offset == 0) check(irq_meets > meets_before, "the clear and the event met");
    write_expect(RegIrqStatus, 32'hFFFF_FFFF, RESP_OKAY, "clear all");
    read_expect(RegIrqStatus, 32'h0, '1, RESP_OKAY, "all bits clear");
  end
endtask

// ABORT PAST OTHER CONTEXTS
task automatic halt_core(input int unsigned k, input bit halt, input string what);
  write_expect(RegDbgCtrl, (32'(k) << 4) | 32'(halt), RESP_OKAY, what);
endtask

// The context leaves ABORTING by itself, so its records and indices restart from the tail.
task automatic after_abort(input int unsigned c);
  forget_unfetched(c);
  next_record[c] = sw_tail[c];
  next_fetch[c] = sw_tail[c];
  aborted_ok[c] = 0;
endtask

task automatic expect_abort_time(input int unsigned c, input int unsigned limit,
                                 input string what);
  wait_idle(c, limit, what);
  wait_cycles(2);
  expect_state(c, CTX_ACTIVE, {what, ": abort finished"});
  check(last_abort_cycles[c] <= limit, $sformatf(
        "%s: abort took %0d cycles", what, last_abort_cycles[c]));
  $display("%s: abort of context %0d took %0d cycles", what, c, last_abort_cycles[c]);
endtask

// Context B fills both cores with long jobs, one more staged behind each, and the fetch
// buffer. A has one job staged behind B and two fetched behind B's. The abort of A ends
// while every job of B is still running, and new jobs of A each get one record.
task automatic case_abort_blocked();
  int unsigned a;
  int unsigned b;
  int unsigned cancels_before;
  a = 0;
  b = CtxLast;
  cancels_before = u_sink.cancels;
  u_sink.staging = 1;
  u_sink.long_cycles = 4000;
  u_sink.ready_pct = 100;
  setup_ctx(a, 5, 12, 1);
  setup_ctx(b, 5, 12, 1);
  watch(b);

  post(b, NUM_CORES, KIND_LONG);
  while (dispatch_count[b] < NUM_CORES) @(posedge clk);
  post(a, 1, KIND_VALID);
  while (dispatch_count[a] < 1) @(posedge clk);
  if (NUM_CORES > 1) post(b, NUM_CORES - 1, KIND_LONG);
  while (dispatch_count[b] < 2 * NUM_CORES - 1) @(posedge clk);
  post(b, 2, KIND_LONG);
  wait_fetches(b, 2 * NUM_CORES + 1, 2000);
  post(a, 2, KIND_VALID);
  wait_fetches(a, 3, 2000);
  wait_cycles(60);
  check(u_ring.u_fetched.valid_q == '1, "fetch buffer not full before the abort");
  check(record_count[b] == 0 && record_count[a] == 0, "records before the abort");

  aborted_ok[a] = 1;
  write_expect(ctx_reg(a, RegCtxCtrl), 32'h0103, RESP_OKAY, "abort");
  expect_abort_time(a, 400, "abort_blocked");
  check(record_count[a] == 3, $sformatf("%0d records of the aborted context", record_count[a]));
  // the slot freed by the cancel may take the next job of B, which then waits too
  check(record_count[b] == 0 && dispatch_count[b] <= 2 * NUM_CORES,
        "the other context completed during the abort");
  check(u_sink.cancels == cancels_before + 1, $sformatf(
        "%0d staged jobs cancelled", u_sink.cancels - cancels_before));
  after_abort(a);

  // restarted context, still behind the long jobs
  post(a, 3, KIND_VALID);
  wait_records(a, 30000, "after abort");
  wait_records(b, 30000, "other context");
  check(record_count[a] == 6, $sformatf("%0d records of the restarted context", record_count[a]));
endtask

// Every core halted, a secret job of B first in fetch order. A's abort ends during the
// halt, and B completes once it is released. Then one core halted of two.
task automatic case_abort_halted();
  int unsigned a;
  int unsigned b;
  a = 0;
  b = CtxLast;
  u_sink.staging = 1;
  u_sink.ready_pct = 100;
  setup_ctx(a, 5, 12, 1);
  setup_ctx(b, 5, 12, 1);
  for (int unsigned k = 0; k < NUM_CORES; k++) halt_core(k, 1, "halt");

  post(b, 1, KIND_SECRET);
  wait_fetches(b, 1, 2000);
  post(b, 1, KIND_VALID);
  post(a, 2, KIND_VALID);
  wait_fetches(a, 2, 2000);
  wait_cycles(60);
  check(dispatch_count[a] + dispatch_count[b] == 0, "dispatch into a halted core");

  aborted_ok[a] = 1;
  write_expect(ctx_reg(a, RegCtxCtrl), 32'h0103, RESP_OKAY, "abort");
  expect_abort_time(a, 400, "abort_halted");
  check(record_count[a] == 2 && record_count[b] == 0, "records during the halt");
  after_abort(a);
  for (int unsigned k = 0; k < NUM_CORES; k++) halt_core(k, 0, "release");
  wait_records(b, 5000, "after the release");

  if (NUM_CORES > 1) begin
    int unsigned core0_before;
    halt_core(0, 1, "halt core 0");
    core0_before = core_dispatches[0];
    post(a, 6, KIND_VALID);
    post(1, 6, KIND_SECRET);
    post(b, 6, KIND_VALID);
    wait_records(a, 10000, "one core halted");
    wait_records(b, 10000, "one core halted");
    check(core_dispatches[0] == core0_before, "dispatch into the halted core");
    halt_core(0, 0, "release core 0");
  end
endtask

// Context 1 needs setting up for the last part of the halted case.
task automatic case_abort_halted_setup();
  setup_ctx(1, 5, 12, 1);
  case_abort_halted();
  wait_records(1, 10000, "one core halted");
endtask

// WEIGHTS
// Every context stays eligible until the first one runs out of descriptors. Over any N
// consecutive fetches, and dispatches, context c has within w_c of N * w_c / sum(w).
function automatic void check_share(input int unsigned log[$], input int unsigned weight[4],
                                    input int unsigned stop, input int unsigned window,
                                    input string what);
  int unsigned total;
  real worst;
  total = 0;
  worst = 0.0;
  foreach (weight[c]) total += weight[c];
  for (int unsigned start = 0; start + window <= stop; start++) begin
    int unsigned count[4];
    count = '{0, 0, 0, 0};
    for (int unsigned i = start; i < start + window; i++) count[log[i]]++;
    for (int unsigned c = 0; c < 4; c++) begin
      real ideal;
      real miss;
      ideal = real'(window * weight[c]) / real'(total);
      miss  = (real'(count[c]) > ideal) ? real'(count[c]) - ideal : ideal - real'(count[c]);
      if (miss >= real'(weight[c])) begin
        check(0, $sformatf(
              "%s: context %0d has %0d of %0d from %0d, ideal %0.1f",
              what,
              c,
              count[c],
              window,
              start,
              ideal
              ));
        return;
      end
      if (miss > worst) worst = miss;
    end
  end
  $display("%s: %0d windows of %0d checked, largest miss %0.2f", what, stop - window + 1, window,
           worst);
endfunction

task automatic case_weights();
  int unsigned weight[4];
  int unsigned stop;
  int unsigned seen[4];
  weight = '{1, 2, 3, 4};
  u_sink.ready_pct = 100;
  u_sink.run_min = 1;
  u_sink.run_max = 2;
  u_sink.notice_pct = 100;
  u_sink.err_ready_pct = 100;
  u_mem.latency_min = 2;
  u_mem.latency_max = 6;
  u_mem.ready_pct = 100;
  u_mem.gap_pct = 0;
  for (int unsigned c = 0; c < 4; c++) setup_ctx(c, 8, 12, weight[c]);
  for (int unsigned c = 0; c < 4; c++) post(c, 24 * weight[c], KIND_VALID);
  check(!sweep_done, "weights: setup finished within the sweep");
  for (int unsigned c = 0; c < 4; c++) wait_records(c, 40000, "weights");

  // the stretch ends with the last fetch of the first context to run out
  seen = '{0, 0, 0, 0};
  stop = pick_log.size();
  foreach (pick_log[i]) begin
    seen[pick_log[i]]++;
    if (seen[pick_log[i]] == 24 * weight[pick_log[i]] && i + 1 < stop) stop = i + 1;
  end
  check(stop >= 120, $sformatf("only %0d fetches with every context eligible", stop));
  check_share(pick_log, weight, stop, 40, "weights, fetches");
  check_share(disp_log, weight, stop, 40, "weights, dispatches");
endtask

// RECORD PATH BETWEEN DISPATCHES
// Descriptors that end on the record path take completion slots without a dispatch, so
// two dispatches of a context can lie any number of slots apart in a small completion ring.
task automatic case_record_path_batches();
  setup_ctx(0, 3, 1, 1);
  post(0, 1, KIND_VALID);
  wait_records(0, 3000, "first job");
  consume(0);
  post(0, 2, KIND_OPCODE);
  wait_records(0, 3000, "bad opcodes");
  consume(0);
  post(0, 2, KIND_VALID);
  wait_records(0, 3000, "jobs after the bad opcodes");
  consume(0);
  check(dispatch_count[0] == 3 && record_count[0] == 5, $sformatf(
        "%0d dispatches and %0d records, expected 3 and 5", dispatch_count[0], record_count[0]));
endtask

// Every core halted while four jobs are fetched into a ring of four slots, then aborted.
task automatic case_record_path_abort();
  setup_ctx(0, 3, 2, 1);
  post(0, 1, KIND_VALID);
  wait_records(0, 3000, "first job");
  consume(0);
  for (int unsigned k = 0; k < NUM_CORES; k++) halt_core(k, 1, "halt");
  post(0, 4, KIND_VALID);
  wait_fetches(0, 5, 2000);
  wait_cycles(100);
  check(dispatch_count[0] == 1 && record_count[0] == 1, "dispatch into a halted core");

  aborted_ok[0] = 1;
  write_expect(ctx_reg(0, RegCtxCtrl), 32'h0103, RESP_OKAY, "abort");
  expect_abort_time(0, 400, "record_path_abort");
  check(record_count[0] == 5, $sformatf("%0d records after the abort", record_count[0]));
  after_abort(0);
  consume(0);
  for (int unsigned k = 0; k < NUM_CORES; k++) halt_core(k, 0, "release");
  post(0, 2, KIND_VALID);
  wait_records(0, 3000, "jobs after the abort");
  check(dispatch_count[0] == 3 && record_count[0] == 7, $sformatf(
        "%0d dispatches and %0d records, expected 3 and 7", dispatch_count[0], record_count[0]));
endtask

// One to four record-path descriptors between two jobs in a ring of two slots. Each pair
// starts with a BAD_OPCODE descriptor, and the second one is fetched right behind it.
task automatic case_record_path_pairs();
  kind_e follow[4];
  follow = '{KIND_READ_ERROR, KIND_WIDTH, KIND_BUFFER, KIND_RESERVED};
  setup_ctx(0, 3, 1, 1);
  post(0, 1, KIND_VALID);
  wait_records(0, 3000, "first job");
  consume(0);
  for (int unsigned run = 1; run <= 4; run++) begin
    for (int unsigned i = 0; i < run; i += 2) begin
      if (run - i >= 2) begin
        post(0, 1, KIND_OPCODE, 0);
        post(0, 1, follow[(run+i)%4]);
      end else begin
        post(0, 1, KIND_OPCODE);
      end
      wait_records(0, 3000, "record path");
      consume(0);
    end
    post(0, 1, KIND_VALID);
    wait_records(0, 3000, "job after the record path");
    consume(0);
  end
  check(dispatch_count[0] == 5 && record_count[0] == 15, $sformatf(
        "%0d dispatches and %0d records, expected 5 and 15", dispatch_count[0], record_count[0]));
endtask

// A job waits in the dispatch register while the record-path descriptors behind it leave
// the buffer. Cores take offers rarely, so the wait lasts a few cycles.
task automatic case_record_path_passing();
  int unsigned passed_before;
  passed_before = passed_offers;
  u_sink.ready_pct = 20;
  setup_ctx(0, 3, 2, 1);
  for (int round = 0; round < 8 && passed_offers == passed_before; round++) begin
    for (int unsigned k = 0; k < NUM_CORES; k++) halt_core(k, 1, "halt");
    post(0, 1, KIND_VALID, 0);
    post(0, 3, KIND_OPCODE);
    wait_fetches(0, 4 * (round + 1), 2000);
    wait_cycles(60);
    for (int unsigned k = 0; k < NUM_CORES; k++) halt_core(k, 0, "release");
    wait_records(0, 3000, "record path beside a waiting job");
    consume(0);
  end
  check(passed_offers > passed_before, "no record-path entry left while a job waited for a core");
endtask
