// Top-level test of the zeroization after secret jobs

class slx_tb_zero_tests extends slx_tb_key_tests;

  localparam int unsigned SECRET_JOBS = 9;  // the secret part of the zeroize vector set
  localparam int unsigned SCAN_JOBS = 5;  // four secret jobs and one public job in zeroize_scan
  localparam int unsigned SCAN_LATE = 2500;  // cycles from the final key word to the late read

  typedef enum {
    ZERO_END,           // the job runs to its end
    ZERO_ABORT_STAGED,  // its context is aborted while the job waits for key words
    ZERO_ABORT_CORE     // its context is aborted while the job runs in the core
  } zero_end_e;

  slx_tb_dbg_tests debug;
  slx_tb_dbg dbg;

  function new(slx_tb_env env, virtual slx_tb_ctl_if ctl, int unsigned seed);
    super.new(env, ctl, seed);
    debug = new(env, ctl, seed * 3 + 1);
    dbg   = debug.dbg;
  endfunction

  // MODEL START STATE
  function int unsigned bit_length(slx_tb_big_t value);
    for (int i = $bits(slx_tb_big_t) - 1; i >= 0; i--) if (value[i]) return i + 1;
    return 0;
  endfunction

  // State of a job halted before its first update, from the start state of the algorithm.
  function slx_tb_dbg_state start_state(slx_tb_job job);
    slx_tb_dbg_state state = new();
    slx_tb_big_t a0;
    slx_tb_big_t b0;
    int delta;
    dbg.operands(job, a0, b0);
    delta = int'(bit_length(a0)) - int'(bit_length(b0));
    state.value[DBG_A] = a0;
    state.value[DBG_B] = b0;
    state.value[DBG_U] = 1;
    state.value[DBG_Y] = 0;
    state.value[DBG_M] = 0;
    state.value[DBG_N] = 1;
    state.value[DBG_DELTA] = delta < 0 ? -slx_tb_big_t'(-delta) : slx_tb_big_t'(delta);
    state.count = 0;
    state.job = dbg.job_word(job);
    return state;
  endfunction

  // DEBUG WINDOW
  // Read of a core halted before the first update of a public job, against the start state.
  task check_halted(int unsigned core, slx_tb_job job, string where);
    slx_tb_dbg_state state;
    slx_tb_dbg_state expected = start_state(job);
    dbg.readout(core, state);
    if (state.refused) slx_tb_error($sformatf("%s: readout of core %0d refused", where, core));
    if (state.job != expected.job)
      slx_tb_error($sformatf("%s: job register %h, expected %h", where, state.job, expected.job));
    void'(dbg.same(state, expected, where));
    dbg.check_extension(expected, where);
  endtask

  // The core that holds the secret job, found by the DBG_CTRL write that it refuses.
  task find_secret_core(int public_core, string where, output int found);
    int resp;
    found = -1;
    for (int unsigned core = 0; core < env.num_cores; core++) begin
      if (core == public_core) continue;
      lite.write(REG_DBG_CTRL, {26'h0, core[1:0], 4'b0000}, resp);
      if (resp == RESP_SLVERR && found < 0) found = core;
      else if (resp == RESP_SLVERR)
        slx_tb_error($sformatf("%s: cores %0d and %0d both refuse debug", where, found, core));
      else if (resp != RESP_OKAY)
        slx_tb_error($sformatf("%s: DBG_CTRL write for core %0d answered %0d", where, core, resp));
    end
    if (found < 0) slx_tb_error($sformatf("%s: no core refuses debug while the secret job is staged", where));
  endtask

  // After the record the window answers for the core again. It is idle, so
  // every data read is refused and returns zero.
  task check_idle(int unsigned core, string where);
    bit [31:0] value;
    bit [31:0] data;
    int resp;
    lite.write(REG_DBG_CTRL, {26'h0, core[1:0], 4'b0000}, resp);
    if (resp != RESP_OKAY) slx_tb_error($sformatf("%s: DBG_CTRL write for core %0d answered %0d", where, core, resp));
    lite.read(REG_DBG_STATUS, value, resp);
    if (resp != RESP_OKAY || value[1:0] != 2'b10 || value[7:4] != 4'd1)
      slx_tb_error($sformatf(
                   "%s: DBG_STATUS of core %0d reads %h (%0d), expected permitted and IDLE", where, core, value, resp));
    for (int unsigned code = 0; code <= DBG_JOB; code++) begin
      dbg.read_word(code, 0, data, resp);
      if (resp != RESP_SLVERR || data != 0)
        slx_tb_error($sformatf("%s: register %0d of idle core %0d reads %h (%0d)", where, code, core, data, resp));
    end
  endtask

  // SLOT STORAGE
  // Every bank is clear or holds what it held before the job, so a bank that
  // the job wrote must have been cleared.
  function void check_banks(bit staging, string where, string moment);
    int unsigned banks = staging ? ZeroStageBanks : ZeroResultBanks;
    for (int unsigned i = 0; i < env.num_cores * banks; i++) begin
      bit moved = staging ? slx_tb_zero_stage_moved[i] : slx_tb_zero_result_moved[i];
      bit clear = staging ? slx_tb_zero_stage_clear[i] : slx_tb_zero_result_clear[i];
      if (moved && !clear)
        slx_tb_error($sformatf(
                     "%s: %s bank %0d of core %0d holds data %s",
                     where,
                     staging ? "staging" : "result",
                     i % banks,
                     i / banks,
                     moment
                     ));
    end
  endfunction

  function int unsigned touched(bit staging, int core = -1);
    int unsigned count = 0;
    int unsigned banks = staging ? ZeroStageBanks : ZeroResultBanks;
    for (int unsigned i = 0; i < env.num_cores * banks; i++)
    if ((core < 0 || i / banks == core) && (staging ? slx_tb_zero_stage_touched[i] : slx_tb_zero_result_touched[i]))
      count++;
    return count;
  endfunction

  // CORE REGISTERS
  // The clear watch reads every secret result that a core offers. A job that
  // reaches its core is read exactly once there, and a job aborted while
  // staged is cancelled before any core takes it.
  task check_clears(int secret_core, zero_end_e ending, int unsigned counts[CoresMax], int unsigned dirty[CoresMax],
                    string where);
    for (int unsigned core = 0; core < env.num_cores; core++) begin
      int unsigned seen = slx_tb_clear_count[core] - counts[core];
      int unsigned expected = (int'(core) == secret_core && ending != ZERO_ABORT_STAGED) ? 1 : 0;
      if (seen != expected)
        slx_tb_error($sformatf("%s: core %0d offered %0d secret results, expected %0d", where, core, seen, expected));
      else if (seen != 0)
        slx_tb_note($sformatf(
                    "%s: core %0d zeroized, %0d registers read, %0d nonzero",
                    where,
                    core,
                    slx_tb_clear_registers,
                    slx_tb_clear_dirty[core] - dirty[core]
                    ));
    end
  endtask

  // STAGE SCAN REGISTERS
  task read_scan(int unsigned core, string where);
    slx_tb_scan_where = where;
    slx_tb_scan_sample[core] = 1'b1;
    while (slx_tb_scan_sample[core]) cycles(1);
  endtask

  // Exactly one secret slot, of the given core, must have been cleared and
  // read since ends was taken, after an abort when aborted is set.
  function void check_scans(int target, bit aborted, int unsigned ends[CoresMax], string where);
    for (int unsigned core = 0; core < env.num_cores; core++) begin
      int unsigned seen = slx_tb_scan_ends[core] - ends[core];
      int unsigned expected = int'(core) == target ? 1 : 0;
      if (seen != expected)
        slx_tb_error(
            $sformatf(
            "%s: %0d secret slots of core %0d read after their clearing, expected %0d", where, seen, core, expected));
      else if (seen != 0 && slx_tb_scan_aborted[core] != aborted)
        slx_tb_error($sformatf(
                     "%s: the slot of core %0d was cleared after %s, expected after %s",
                     where,
                     core,
                     slx_tb_scan_aborted[core] ? "an abort" : "a release",
                     aborted ? "an abort" : "a release"
                     ));
    end
  endfunction

  // The core whose secret slot has been cleared since ends was taken.
  function int scan_core(int unsigned ends[CoresMax], string where);
    for (int unsigned core = 0; core < env.num_cores; core++) if (slx_tb_scan_ends[core] != ends[core]) return core;
    slx_tb_error($sformatf("%s: no secret slot read after its clearing", where));
    return -1;
  endfunction

  // ONE SECRET JOB
  // A job aborted in its staging slot may post its record before the slot is
  // cleared, so its staging banks are checked when debug is permitted again.
  // Every core but the target is halted or holds the public job, so the
  // secret job can only be dispatched to the target.
  task zero_round(slx_tb_key_plan plan, zero_end_e ending, int unsigned target, string where);
    slx_tb_job beside;
    slx_tb_job probe;
    int public_core = -1;
    int secret_core = -1;
    int probe_core;
    int resp;
    longint unsigned start;
    int unsigned clears[CoresMax] = slx_tb_clear_count;
    int unsigned dirty[CoresMax] = slx_tb_clear_dirty;
    int unsigned ends[CoresMax] = slx_tb_scan_ends;

    // public job halted on another core
    if (env.num_cores > 1) begin
      beside = plain("beside");
      debug.hold_job(1, beside, public_core, (target + 1) % env.num_cores);
      if (public_core >= 0) check_halted(public_core, beside, $sformatf("%s, public job before", where));
    end
    for (int unsigned core = 0; core < env.num_cores; core++)
    if (core != target && int'(core) != public_core) dbg.halt(core);

    // secret job with the storage watched up to its record
    slx_tb_zero_low  = env.ctx[0].cq_base;
    slx_tb_zero_high = env.ctx[0].cq_base + 16 * env.ctx[0].cq_size();
    slx_tb_zero_arm  = 1'b1;
    cycles(2);
    env.submit(0, plan.job);
    wait_request(plan);
    find_secret_core(public_core, where, secret_core);
    if (secret_core >= 0 && secret_core != int'(target))
      slx_tb_error($sformatf("%s: secret job staged on core %0d, expected core %0d", where, secret_core, target));
    for (int unsigned core = 0; core < env.num_cores; core++)
    if (int'(core) != secret_core && int'(core) != public_core) dbg.halt(core, 0);
    if (ending == ZERO_ABORT_CORE) begin
      wait_sent(plan, total_words(plan));
      cycles(40);
    end
    if (ending != ZERO_END) abort_context(0);
    if (public_core >= 0) check_halted(public_core, beside, $sformatf("%s, public job beside", where));

    start = slx_tb_cycle;
    while ((plan.job.record_cycle == 0 || !slx_tb_zero_done) && slx_tb_cycle - start < 100000) cycles(1);
    if (!slx_tb_zero_done) begin
      slx_tb_error($sformatf("%s: no record write within 100000 cycles", where));
      slx_tb_zero_watching = 1'b0;
    end else begin
      if (ending != ZERO_ABORT_STAGED) check_banks(1, where, "at the record");
      check_banks(0, where, "at the record");
      slx_tb_note($sformatf(
                  "%s: record AW at %0d, %0d staging and %0d result banks written",
                  where,
                  slx_tb_zero_cycle,
                  touched(
                      1
                  ),
                  touched(
                      0
                  )
                  ));
      if (plan.mode != KEY_SILENT && touched(1, target) == 0)
        slx_tb_error($sformatf("%s: no staging bank of core %0d changed during the job", where, target));
      if (ending == ZERO_END && plan.status == ST_DONE && touched(0, target) == 0)
        slx_tb_error($sformatf("%s: no result bank of core %0d changed during the job", where, target));
    end

    // debug permitted again once the core and its slot are clear
    if (secret_core >= 0) begin
      start = slx_tb_cycle;
      do begin
        lite.write(REG_DBG_CTRL, {26'h0, secret_core[1:0], 4'b0000}, resp);
      end while (resp != RESP_OKAY && slx_tb_cycle - start < 2000);
      if (resp != RESP_OKAY)
        slx_tb_error($sformatf("%s: core %0d refuses debug 2000 cycles after the record", where, secret_core));
      slx_tb_zero_sample = 1'b1;
      while (slx_tb_zero_sample) cycles(1);
      check_banks(1, where, "when debug is permitted");
      read_scan(secret_core, $sformatf("when debug is permitted (%s)", where));
      check_idle(secret_core, where);
    end

    if (public_core >= 0) dbg.halt(public_core, 0);
    env.wait_all(100000);
    if (ending == ZERO_ABORT_CORE && plan.job.seen_status != ST_ABORTED)
      slx_tb_error($sformatf("%s: the job ended with status %0h before the abort", where, plan.job.seen_status));
    check_clears(secret_core, ending, clears, dirty, where);
    check_scans(target, ending == ZERO_ABORT_STAGED, ends, where);

    // a public job halted right after the secret one, on the same core
    probe = plain("probe");
    debug.hold_job(1, probe, probe_core, target);
    if (probe_core >= 0) begin
      check_halted(probe_core, probe, $sformatf("%s, next public job", where));
      dbg.halt(probe_core, 0);
    end
    env.wait_all(100000);
  endtask

  // TEST
  task test_zeroize();
    slx_tb_key_plan plan;
    bit [31:0] value;
    while (plain_vectors.size() < 2 * SECRET_JOBS && env.vectors.size() > SECRET_JOBS)
      plain_vectors.push_front(env.vectors.pop_back());
    if (env.num_ctx < 2) begin
      slx_tb_error("zeroize needs two contexts");
      return;
    end
    mem.set_latency(10, 30);
    key.set_latency(150, 250);
    ctl.debug_en = 1'b1;
    slx_tb_clear_watch = 1'b1;
    slx_tb_scan_watch = 1'b1;
    wait_ready();
    env.setup(0);
    env.setup(1);
    lite.read_ok(REG_STATUS, value);
    if (value[3:1] != 3'b011) slx_tb_error($sformatf("zeroize: STATUS %h, expected strap set and lock clear", value));

    for (int unsigned i = 0; env.vectors.size() != 0; i++) begin
      zero_end_e ending = ZERO_END;
      case (i)
        SECRET_JOBS - 4: plan = secret("secret, key error", KEY_ERROR_STOP, 1);
        SECRET_JOBS - 2: begin
          plan = secret("secret, aborted while staged", KEY_SILENT);
          expect_aborted(plan);
          ending = ZERO_ABORT_STAGED;
        end
        SECRET_JOBS - 1: begin
          plan = secret("secret, aborted in the core");
          plan.may_abort = 1;
          plan.job.may_abort = 1;
          ending = ZERO_ABORT_CORE;
        end
        default: plan = secret("secret");
      endcase
      zero_round(plan, ending, i % env.num_cores, $sformatf("zeroize %0d, core %0d, %s", i, i % env.num_cores,
                                                             plan.job.describe()));
    end

    // every core zeroized
    for (int unsigned core = 0; core < env.num_cores; core++)
    if (slx_tb_clear_count[core] == 0) slx_tb_error($sformatf("zeroize: core %0d never offered a secret result", core));
    else
      slx_tb_note($sformatf("zeroize: core %0d offered %0d secret results, %0d registers nonzero", core,
                            slx_tb_clear_count[core], slx_tb_clear_dirty[core]));
    for (int unsigned core = 0; core < env.num_cores; core++) begin
      slx_tb_note($sformatf(
                  "zeroize: core %0d, %0d secret slots read after their clearing, %0d stage registers nonzero",
                  core,
                  slx_tb_scan_ends[core],
                  slx_tb_scan_dirty[core]
                  ));
    end
    slx_tb_clear_watch = 1'b0;
    slx_tb_scan_watch = 1'b0;
    ctl.debug_en = 1'b0;
    env.finish();
    key.finish();
  endtask

  // SCAN FLAGS OF SECRET WORDS
  // A secret job alone on the engine, read at the end of its slot's clearing
  // and again SCAN_LATE cycles after its final key word.
  task scan_alone(slx_tb_key_plan plan, string where);
    int unsigned ends[CoresMax] = slx_tb_scan_ends;
    longint unsigned final_word = slx_tb_cycle;
    int core;
    env.submit(0, plan.job);
    wait_sent(plan, total_words(plan));
    if (plan.request != null && plan.request.in_cycles.size() != 0) final_word = plan.request.in_cycles[$];
    env.wait_all(100000);
    while (slx_tb_cycle < final_word + SCAN_LATE) cycles(1);
    core = scan_core(ends, where);
    check_scans(core, 0, ends, where);
    if (core >= 0) read_scan(core, $sformatf("%0d cycles after the final key word (%s)", SCAN_LATE, where));
  endtask

  // A secret job staged while a constant-time public job of another context
  // runs in core 0, and aborted once all its words are in. Every other core
  // is halted, so both jobs go to the stage of core 0. The secret job must
  // die untaken, which check_scans confirms.
  task scan_staged(slx_tb_key_plan plan, slx_tb_job ahead, string where);
    int unsigned ends[CoresMax] = slx_tb_scan_ends;
    longint unsigned aborted;
    bit seen;
    for (int unsigned core = 1; core < env.num_cores; core++) dbg.halt(core);
    env.submit(1, ahead);
    env.wait_operands(ahead, 20000, 0, seen);
    if (!seen) slx_tb_error($sformatf("%s: no operand read of the public job", where));

    env.submit(0, plan.job);
    wait_sent(plan, total_words(plan));
    cycles(20);
    aborted = slx_tb_cycle;
    abort_context(0);
    env.wait_all(100000);
    slx_tb_note($sformatf("%s: abort at %0d, public record at %0d", where, aborted, ahead.record_cycle));
    check_scans(0, 1, ends, where);
    read_scan(0, $sformatf("after the public job (%s)", where));
    for (int unsigned core = 1; core < env.num_cores; core++) dbg.halt(core, 0);
  endtask

  // A secret job aborted while it waits for its final key word.
  task scan_partial(slx_tb_key_plan plan, string where);
    int unsigned ends[CoresMax] = slx_tb_scan_ends;
    longint unsigned final_word = slx_tb_cycle;
    int core;
    plan.at = total_words(plan) - 1;
    expect_aborted(plan);
    env.submit(0, plan.job);
    wait_sent(plan, plan.at);
    if (plan.request != null && plan.request.in_cycles.size() != 0) final_word = plan.request.in_cycles[$];
    cycles(20);
    abort_context(0);
    env.wait_all(100000);
    while (slx_tb_cycle < final_word + SCAN_LATE) cycles(1);
    core = scan_core(ends, where);
    check_scans(core, 1, ends, where);
    if (core >= 0) read_scan(core, $sformatf("%0d cycles after the last key word (%s)", SCAN_LATE, where));
  endtask

  // The first two secret jobs run with one context enabled and no job after
  // them. The third and fourth are aborted before any core takes them.
  task test_zeroize_scan();
    slx_tb_key_plan plan;
    bit [31:0] value;
    if (env.vectors.size() != SCAN_JOBS) begin
      slx_tb_error($sformatf("zeroize_scan needs %0d jobs, %0d given", SCAN_JOBS, env.vectors.size()));
      return;
    end
    if (env.num_ctx < 2) begin
      slx_tb_error("zeroize_scan needs two contexts");
      return;
    end
    plain_vectors.push_back(env.vectors.pop_back());
    mem.set_latency(10, 30);
    key.set_latency(20, 60);
    ctl.debug_en = 1'b1;
    slx_tb_scan_watch = 1'b1;
    wait_ready();
    env.setup(0);
    lite.read_ok(REG_STATUS, value);
    if (value[3:1] != 3'b011)
      slx_tb_error($sformatf("zeroize_scan: STATUS %h, expected strap set and lock clear", value));

    scan_alone(secret("secret, alone"), "zeroize_scan, alone");
    scan_alone(secret("secret, final word above w"), "zeroize_scan, final word above w");
    env.setup(1);
    plan = secret("secret, staged behind a running job");
    expect_aborted(plan);
    scan_staged(plan, plain("public, holds the core"), "zeroize_scan, aborted while staged");
    scan_partial(secret("secret, aborted before its final word", KEY_PARTIAL),
                 "zeroize_scan, aborted before its final word");

    for (int unsigned core = 0; core < env.num_cores; core++) begin
      slx_tb_note($sformatf(
                  "zeroize_scan: core %0d, %0d secret slots read after their clearing, %0d stage registers nonzero",
                  core,
                  slx_tb_scan_ends[core],
                  slx_tb_scan_dirty[core]
                  ));
    end
    slx_tb_scan_watch = 1'b0;
    ctl.debug_en = 1'b0;
    env.finish();
    key.finish();
  endtask

endclass
