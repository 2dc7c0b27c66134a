// Key result stream held low: abandoned packets, slot clearing and the wait bound

class slx_tb_key_out_tests extends slx_tb_key_race_tests;

  localparam int unsigned StuckTimeout = 1500;  // KEY_TIMEOUT while the stream is stuck
  localparam int unsigned AbortTimeout = 4000;  // KEY_TIMEOUT of the abort test, above its usual abort time
  localparam int unsigned MidWords = 3;  // words of the first packet taken before the stream stops
  localparam int StateSlot = 7;

  function new(slx_tb_env env, virtual slx_tb_ctl_if ctl, int unsigned seed);
    super.new(env, ctl, seed);
  endfunction

  task run(string name);
    case (name)
      "key_out_stuck": test_key_out_stuck(0);
      "key_out_stuck_mid": test_key_out_stuck(1);
      "key_out_abort": test_key_out_abort();
      default: slx_tb_error($sformatf("unknown key result test %s", name));
    endcase
    check_spans();
    key.finish();
  endtask

  // SLOT WAIT BOUND
  function int unsigned slot_bound(int unsigned timeout);
    int unsigned beats = slx_tb_field_beats(env.build_width);
    return 2 * env.num_cores * (timeout + 6 * beats + 6) + 3 * beats + 8;
  endfunction

  // Our allowance for one short public job after its handover: 160 cycles of
  // pre- and post-processing, 2*W update cycles and two memory round trips.
  function int unsigned job_allowance();
    return 160 + 2 * env.build_width + 2 * mem.worst_latency;
  endfunction

  function int unsigned bursts_between(longint unsigned from, longint unsigned to);
    int unsigned count = 0;
    foreach (mem.log[i]) if (mem.log[i].kind == ACC_AW && mem.log[i].cycle >= from && mem.log[i].cycle <= to) count++;
    return count;
  endfunction

  // HANDOVER WATCH
  function int unsigned secret_taken(int unsigned core, longint unsigned since);
    int unsigned count = 0;
    foreach (slx_tb_offers[core][i])
    if (slx_tb_offers[core][i].first >= since && slx_tb_offers[core][i].secret && slx_tb_offers[core][i].taken != 0)
      count++;
    return count;
  endfunction

  function bit slots_secret(longint unsigned since);
    for (int unsigned core = 0; core < env.num_cores; core++) if (secret_taken(core, since) < 2) return 0;
    return 1;
  endfunction

  // Edge of the first public result that the core handed over after since, zero if none.
  function longint unsigned public_taken(int unsigned core, longint unsigned since);
    foreach (slx_tb_offers[core][i])
    if (slx_tb_offers[core][i].first >= since && !slx_tb_offers[core][i].secret && slx_tb_offers[core][i].taken != 0)
      return slx_tb_offers[core][i].taken;
    return 0;
  endfunction

  // Sequencer state of a core through the debug window, -1 when refused.
  task core_state_of(int unsigned core, output int state, output longint unsigned cycle);
    bit [31:0] value;
    int resp;
    state = -1;
    cycle = 0;
    lite.write(REG_DBG_CTRL, {26'h0, core[1:0], 4'h0}, resp);
    if (resp != RESP_OKAY) return;
    lite.read(REG_DBG_STATUS, value, resp);
    if (resp != RESP_OKAY) return;
    state = value[7:4];
    cycle = lite.read_cycle;
  endtask

  task expect_abandoned(string where);
    bit [31:0] value;
    lite.read_ok(REG_KEY_ABANDONED, value);
    if (value != key.abandoned)
      slx_tb_error($sformatf("%s: KEY_ABANDONED reads %0d, %0d packets were cut", where, value, key.abandoned));
  endtask

  task wait_offered(slx_tb_key_plan plan, int unsigned timeout);
    longint unsigned start = slx_tb_cycle;
    wait_request(plan, timeout);
    while (plan.request != null && plan.request.offered == 0 && slx_tb_cycle - start < timeout) cycles(1);
    if (plan.request == null || plan.request.offered == 0)
      slx_tb_error($sformatf("%s: result packet not offered after %0d cycles", plan.job.describe(), timeout));
  endtask

  task wait_cut(slx_tb_key_plan plan, int unsigned timeout);
    longint unsigned start = slx_tb_cycle;
    while (plan.request != null && !plan.request.abandoned && slx_tb_cycle - start < timeout) cycles(1);
    if (plan.request == null || !plan.request.abandoned)
      slx_tb_error($sformatf("%s: result packet not cut after %0d cycles", plan.job.describe(), timeout));
  endtask

  // The wait of a core is timed from the first read that showed it in SLOT,
  // which is no earlier than the start of the wait, to the handover of its
  // held public result.
  function void check_handovers(string name, longint unsigned slot_seen[CoresMax], int unsigned bound);
    for (int unsigned core = 0; core < env.num_cores; core++) begin
      longint unsigned taken = public_taken(core, slot_seen[core]);
      int unsigned allowed;
      if (slot_seen[core] == 0) continue;
      if (taken == 0) begin
        slx_tb_error($sformatf("%s: core %0d never handed over its held result", name, core));
        continue;
      end
      allowed = bound + 16 * bursts_between(slot_seen[core], taken);
      slx_tb_note($sformatf(
                  "%s: core %0d held its result from %0d, handed over after %0d cycles, bound %0d",
                  name,
                  core,
                  slot_seen[core],
                  taken - slot_seen[core],
                  allowed
                  ));
      if (taken - slot_seen[core] > allowed)
        slx_tb_error($sformatf(
                     "%s: core %0d handed over its held result %0d cycles after SLOT was read, bound %0d",
                     name,
                     core,
                     taken - slot_seen[core],
                     allowed
                     ));
    end
  endfunction

  function void check_deadline(string name, slx_tb_job job, longint unsigned from, int unsigned bound,
                               int unsigned jobs);
    longint unsigned deadline;
    if (job.record_cycle == 0) begin
      slx_tb_error($sformatf("%s: %s has no record", name, job.describe()));
      return;
    end
    deadline = from + bound + 16 * bursts_between(from, job.record_cycle) + jobs * job_allowance();
    if (job.record_cycle > deadline)
      slx_tb_error($sformatf("%s: %s record at %0d, due by %0d", name, job.describe(), job.record_cycle, deadline));
  endfunction

  // RESULT SLOT BANKS
  // Banks that changed between the arm and the sample must read zero.
  function void check_result_banks(string name);
    int unsigned cleared = 0;
    int unsigned per_core[CoresMax];
    if (!slx_tb_zero_done) begin
      slx_tb_error($sformatf("%s: the result banks were never sampled", name));
      return;
    end
    for (int unsigned i = 0; i < env.num_cores * ZeroResultBanks; i++) begin
      if (!slx_tb_zero_result_moved[i]) continue;
      if (slx_tb_zero_result_clear[i]) begin
        cleared++;
        per_core[i/ZeroResultBanks]++;
      end else
        slx_tb_error($sformatf(
                     "%s: result bank %0d of core %0d holds data after its slot was cleared",
                     name,
                     i % ZeroResultBanks,
                     i / ZeroResultBanks
                     ));
    end
    slx_tb_note($sformatf("%s: %0d result banks cleared and read zero", name, cleared));
    // Every core's last cut slot is cleared in the watch, so a core with no bank cleared kept secret data.
    for (int unsigned core = 0; core < env.num_cores; core++)
      if (per_core[core] == 0)
        slx_tb_error($sformatf("%s: no result bank of core %0d was cleared while watched", name, core));
  endfunction

  // STREAM STUCK
  // Two secret results of ctx 0 fill both result slots of every core, and
  // public jobs of ctx 1 and 2 are staged behind them. The key manager then
  // takes no more result words, so every packet is cut at its deadline.
  // The result banks are watched from the last public record to the last
  // secret record, when only the clearing of secret slots changes them.
  task test_key_out_stuck(bit mid);
    string name = mid ? "key_out_stuck_mid" : "key_out_stuck";
    int unsigned cores = env.num_cores;
    int unsigned bound = slot_bound(StuckTimeout);
    slx_tb_key_plan secrets[$];
    slx_tb_key_plan after[$];
    slx_tb_job publics[$];
    slx_tb_job last_secret;
    longint unsigned start;
    longint unsigned earliest = 0;
    longint unsigned waited;
    longint unsigned slot_seen[CoresMax];
    int unsigned waiting_cores = 0;
    int unsigned abandoned_before;

    if (env.num_ctx < 3) begin
      slx_tb_error($sformatf("%s needs three contexts", name));
      return;
    end
    mem.set_latency(8, 16);
    mem.set_stalls(0);
    key.set_latency(5, 20);
    key.set_stalls(0);
    ctl.debug_en = 1'b1;
    wait_ready();
    lite.write_ok(REG_KEY_TIMEOUT, StuckTimeout);
    key.timeout = StuckTimeout;
    for (int unsigned c = 0; c < 3; c++) env.setup(c);
    start = slx_tb_cycle;

    if (mid) key.hold_after = MidWords;
    else key.out_hold = 1;

    // both slots of every core hold secret results
    for (int unsigned i = 0; i < 2 * cores; i++) begin
      slx_tb_key_plan plan = secret($sformatf("%s secret %0d", name, i));
      secrets.push_back(plan);
      env.submit(0, plan.job, 0);
    end
    env.ctx[0].ring();
    waited = slx_tb_cycle;
    while (!slots_secret(start) && slx_tb_cycle - waited < 20000) cycles(1);
    if (!slots_secret(start)) slx_tb_error($sformatf("%s: not every core handed over two secret results", name));

    // public jobs of two other contexts staged behind them
    for (int unsigned i = 0; i < 2 * cores; i++) begin
      slx_tb_job job = pick(0, $sformatf("%s public %0d", name, i));
      publics.push_back(job);
      env.submit(1 + i % 2, job);
    end
    foreach (publics[i]) wait_until_staged(publics[i], 20000);
    waited = slx_tb_cycle;
    while (waiting_cores < cores && slx_tb_cycle - waited < 20000) begin
      for (int unsigned core = 0; core < cores; core++) begin
        int state;
        longint unsigned cycle;
        if (slot_seen[core] != 0) continue;
        core_state_of(core, state, cycle);
        if (state != StateSlot) continue;
        slot_seen[core] = cycle;
        waiting_cores++;
        if (earliest == 0 || cycle < earliest) earliest = cycle;
      end
    end
    for (int unsigned core = 0; core < cores; core++)
      if (slot_seen[core] == 0) slx_tb_error($sformatf("%s: core %0d never read SLOT", name, core));
    if (key.abandoned != 0) slx_tb_error($sformatf("%s: a packet was cut before every core waited", name));
    foreach (publics[i])
      if (publics[i].record_cycle != 0)
        slx_tb_error($sformatf("%s: %s record posted while the slots hold secret results", name, publics[i].describe()
                     ));
    if (secrets[0].request != null && secrets[0].request.offered != 0 && earliest != 0)
      slx_tb_note($sformatf(
                  "%s: every core reads SLOT from %0d, %0d cycles after the first packet",
                  name,
                  earliest,
                  earliest - secrets[0].request.offered
                  ));

    // public records first, then the banks of the last secret slots
    waited = slx_tb_cycle;
    foreach (publics[i]) while (publics[i].record_cycle == 0 && slx_tb_cycle - waited < 4 * bound) cycles(4);
    last_secret = secrets[secrets.size()-1].job;
    if (key.abandoned >= 2 * cores) begin
      slx_tb_error($sformatf("%s: every secret packet was cut before the public records", name));
    end else begin
      slx_tb_zero_low  = env.ctx[0].cq_base + 16 * (last_secret.index % env.ctx[0].cq_size());
      slx_tb_zero_high = slx_tb_zero_low + 16;
      slx_tb_zero_arm  = 1'b1;
    end
    env.wait_all(4 * bound + 20000);
    wait_quiet();
    cycles(20);
    check_result_banks(name);

    // cut packets, records and counters
    foreach (secrets[i]) begin
      slx_tb_key_request request = secrets[i].request;
      if (request == null || !request.abandoned) begin
        slx_tb_error($sformatf("%s: %s packet not cut", name, secrets[i].job.describe()));
        continue;
      end
      if (secrets[i].job.seen_status != ST_KEY_ERROR)
        slx_tb_error($sformatf("%s: %s record status %h", name, secrets[i].job.describe(), secrets[i].job.seen_status));
      check_deadline(name, secrets[i].job, earliest, bound, 1);
    end
    foreach (publics[i]) check_deadline(name, publics[i], earliest, bound, 2);
    if (mid && secrets[0].request != null && key.cut_requests.size() != 0) begin
      slx_tb_key_request first = key.cut_requests[0];
      if (first.packet.size() != MidWords)
        slx_tb_error($sformatf(
                     "%s: first cut packet had %0d words taken, expected %0d", name, first.packet.size(), MidWords));
      slx_tb_note(
          $sformatf(
          "%s: first packet cut after %0d of %0d words", name, first.packet.size(), first.packet.size() + first.left));
    end
    check_handovers(name, slot_seen, bound);
    if (key.abandoned != 2 * cores)
      slx_tb_error($sformatf("%s: %0d packets cut, expected %0d", name, key.abandoned, 2 * cores));
    expect_abandoned(name);

    // the stream moves again
    abandoned_before = key.abandoned;
    key.hold_after = 0;
    key.out_hold = 0;
    for (int unsigned i = 0; i < 2 * cores; i++) begin
      slx_tb_key_plan plan = secret($sformatf("%s after %0d", name, i));
      after.push_back(plan);
      env.submit(0, plan.job, 0);
      env.submit(1 + i % 2, pick(0, $sformatf("%s public after %0d", name, i)));
    end
    env.ctx[0].ring();
    env.wait_all(100000);
    wait_quiet();
    foreach (after[i])
      if (after[i].request == null || !after[i].request.closed || after[i].request.abandoned)
        slx_tb_error($sformatf("%s: %s packet not sent whole after the release", name, after[i].job.describe()));
    if (key.abandoned != abandoned_before) slx_tb_error($sformatf("%s: a packet was cut after the release", name));
    expect_abandoned(name);
    env.finish();
  endtask

  // ABORT BESIDE A HELD PACKET
  // The packet of a secret DONE result of ctx 1 is on key_out when ctx 1 is
  // aborted. The abort must end within its bound while the packet stays
  // offered, and the packet is cut at f + KEY_TIMEOUT. Its record was posted
  // ahead and keeps DONE. The ABORTED packet of a silent request of ctx 1
  // and the packet of a ctx 2 secret job wait behind it and are cut in turn.
  task test_key_out_abort();
    string name = "key_out_abort";
    slx_tb_key_plan held;
    slx_tb_key_plan silent;
    slx_tb_key_plan other;
    slx_tb_key_plan after[$];
    bit ended;
    int unsigned late_before;

    if (env.num_ctx < 3) begin
      slx_tb_error($sformatf("%s needs three contexts", name));
      return;
    end
    mem.set_latency(8, 16);
    mem.set_stalls(0);
    key.set_latency(5, 20);
    key.set_stalls(0);
    wait_ready();
    lite.write_ok(REG_KEY_TIMEOUT, AbortTimeout);
    key.timeout = AbortTimeout;
    for (int unsigned c = 0; c < 3; c++) env.setup(c);
    key.out_hold = 1;

    held = secret($sformatf("%s held, ctx 1", name));
    env.submit(1, held.job);
    wait_offered(held, 20000);
    silent = secret($sformatf("%s silent, ctx 1", name), KEY_SILENT);
    expect_aborted(silent);
    env.submit(1, silent.job);
    wait_request(silent);
    other = secret($sformatf("%s other context, ctx 2", name));
    env.submit(2, other.job);
    wait_sent(other, total_words(other));
    cycles(50);

    // abort with the packet on key_out
    late_before = key.late_records;
    abort_start(1, name);
    abort_wait(abort_timeout(), ended);
    if (!ended) slx_tb_error($sformatf("%s: ctx 1 still ABORTING", name));
    if (held.request == null || held.request.abandoned || key.out_request != held.request)
      slx_tb_error($sformatf("%s: the held packet left key_out before its deadline", name));
    if (held.job.record_cycle == 0) slx_tb_error($sformatf("%s: the held job's record waited for its packet", name));
    if (held.request != null)
      slx_tb_note(
          $sformatf(
          "%s: abort ended at f + %0d, deadline f + %0d", name, slx_tb_cycle - held.request.offered, AbortTimeout));

    // cut at the deadline, then the packets behind it
    wait_cut(held, AbortTimeout + 1000);
    if (held.request != null && held.request.abandoned && held.request.deadline != held.request.offered + AbortTimeout)
      slx_tb_error($sformatf("%s: held packet cut at f + %0d", name, held.request.deadline - held.request.offered));
    wait_cut(silent, 3 * (AbortTimeout + 100));
    wait_cut(other, 3 * (AbortTimeout + 100));
    key.out_hold = 0;
    env.wait_all(100000);
    wait_quiet();
    if (key.late_records != late_before + 1)
      slx_tb_error($sformatf(
                   "%s: %0d records posted ahead of a cut packet, expected 1", name, key.late_records - late_before));
    if (held.job.seen_status != ST_DONE)
      slx_tb_error($sformatf("%s: held job record status %h, expected DONE", name, held.job.seen_status));
    if (silent.job.seen_status != ST_ABORTED)
      slx_tb_error($sformatf("%s: silent job record status %h, expected ABORTED", name, silent.job.seen_status));
    if (other.job.seen_status != ST_KEY_ERROR)
      slx_tb_error($sformatf("%s: ctx 2 job record status %h, expected KEY_ERROR", name, other.job.seen_status));
    if (key.abandoned != 3) slx_tb_error($sformatf("%s: %0d packets cut, expected 3", name, key.abandoned));
    expect_abandoned(name);

    // ctx 1 runs secret jobs again
    for (int unsigned i = 0; i < 4; i++) begin
      slx_tb_key_plan plan = secret($sformatf("%s after %0d", name, i));
      after.push_back(plan);
      env.submit(1 + i % 2, plan.job);
    end
    env.wait_all(100000);
    wait_quiet();
    foreach (after[i])
      if (after[i].request == null || !after[i].request.closed || after[i].request.abandoned)
        slx_tb_error($sformatf("%s: %s packet not sent whole after the abort", name, after[i].job.describe()));
    expect_abandoned(name);
    env.finish();
  endtask

endclass
