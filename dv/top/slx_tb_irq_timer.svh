  // COALESCING SETTINGS WRITTEN AGAINST PENDING RECORDS
  localparam int unsigned CoalTimeoutWriteDelay = 3;  // COAL_TIMEOUT write to irq_o of a passed timeout
  localparam longint unsigned CoalTimerPeriod = 65536;
  localparam int unsigned CoalQuiet = 200;  // cycles in which no event may come

  int unsigned coal_write_lag;  // edges from the call to the acceptance of a register write
  int unsigned coal_read_lag;  // edges from the call to the AR handshake of a register read

  function bit [63:0] coal_ring_low();
    return env.ctx[0].cq_base;
  endfunction

  function bit [63:0] coal_ring_high();
    return env.ctx[0].cq_base + 16 * env.ctx[0].cq_size();
  endfunction

  // SETUP
  task coal_read_lag_once(output int unsigned lag);
    bit [31:0] value;
    longint unsigned start;
    cycles(1);
    start = slx_tb_cycle;
    lite.read_ok(REG_IRQ_STATUS, value);
    lag = lite.read_cycle - start;
  endtask

  task coal_start();
    int unsigned second;
    mem.set_latency(20, 40);
    mem.set_stalls(10);
    mem.b_gap = 0;
    lite.max_delay = 0;
    wait_ready();
    env.setup(0);
    env.consumer_on = 0;
    lite.write_ok(REG_IRQ_MASK, 32'h1);

    race_lag(coal_write_lag);
    race_lag(second);
    if (second != coal_write_lag)
      slx_tb_error($sformatf("register writes accepted after %0d and %0d edges", coal_write_lag, second));
    coal_read_lag_once(coal_read_lag);
    coal_read_lag_once(second);
    if (second != coal_read_lag)
      slx_tb_error($sformatf("register reads accepted after %0d and %0d edges", coal_read_lag, second));

    fork
      watch_irq();
    join_none
  endtask

  task coal_end();
    lite.write_ok(REG_IRQ_MASK, 32'h0);
    lite.write_ok(REG_IRQ_STATUS, 32'hFFFF_FFFF);
    env.consumer_on = 1;
    env.finish();
  endtask

  // PLANNED ACCESSES
  task coal_write_at(longint unsigned target, bit [11:0] addr, bit [31:0] data);
    if (slx_tb_cycle + coal_write_lag > target) begin
      slx_tb_error($sformatf("register write %h planned at %0d, called at %0d", addr, target, slx_tb_cycle));
      return;
    end
    cycles(target - coal_write_lag - slx_tb_cycle);
    lite.write_ok(addr, data);
    if (lite.write_cycle != target)
      slx_tb_error($sformatf("register write %h accepted at %0d, planned at %0d", addr, lite.write_cycle, target));
  endtask

  // Reads IRQ_STATUS with its AR handshake on the given edge. The read returns
  // the value of the next cycle, so it sees a bit from the edge after which
  // irq_o rises for it.
  task coal_probe(string label, longint unsigned target, bit [31:0] expected);
    bit [31:0] value;
    if (slx_tb_cycle + coal_read_lag > target) begin
      slx_tb_error($sformatf("%s: IRQ_STATUS read planned at %0d, called at %0d", label, target, slx_tb_cycle));
      return;
    end
    cycles(target - coal_read_lag - slx_tb_cycle);
    lite.read_ok(REG_IRQ_STATUS, value);
    if (lite.read_cycle != target)
      slx_tb_error($sformatf("%s: IRQ_STATUS read accepted at %0d, planned at %0d", label, lite.read_cycle, target));
    else if (value != expected)
      slx_tb_error($sformatf("%s: IRQ_STATUS %h with AR at %0d, expected %h", label, value, target, expected));
  endtask

  // Probes the edge before the rise, or the edge of the rise.
  task coal_probe_rise(string label, longint unsigned rise, bit late);
    if (late) coal_probe(label, rise, 32'h1);
    else coal_probe(label, rise - 1, 32'h0);
  endtask

  // RECORDS OF CTX 0
  task coal_response(string label, int unsigned from, output longint unsigned response);
    longint unsigned start = slx_tb_cycle;
    forever begin
      response = race_response(from, coal_ring_low(), coal_ring_high());
      if (response != 0) break;
      if (slx_tb_cycle - start > 20000) begin
        slx_tb_error($sformatf("%s: no record response within 20000 cycles", label));
        break;
      end
      cycles(1);
    end
  endtask

  task coal_record(string label, output longint unsigned response);
    int unsigned from = mem.log.size();
    env.submit(0, env.take(label));
    coal_response(label, from, response);
  endtask

  // Submits a job whose record response the memory holds until released.
  task coal_hold(string label, output int unsigned from);
    longint unsigned start = slx_tb_cycle;
    mem.b_hold_low = coal_ring_low();
    mem.b_hold_high = coal_ring_high();
    mem.b_release = '1;
    from = mem.log.size();
    env.submit(0, env.take(label));
    while (!(mem.b_held() && mem.b_q[0].due <= slx_tb_cycle)) begin
      if (slx_tb_cycle - start > 20000) begin
        slx_tb_error($sformatf("%s: record write not seen within 20000 cycles", label));
        break;
      end
      cycles(1);
    end
  endtask

  // The memory drives B in the cycle of b_release and BREADY is high, so the
  // handshake closes on the next edge.
  task coal_land(string label, int unsigned from, longint unsigned target);
    longint unsigned seen;
    mem.b_release = target - 1;
    coal_response(label, from, seen);
    mem.b_hold_high = 0;
    if (seen != target) slx_tb_error($sformatf("%s: record response at %0d, planned at %0d", label, seen, target));
  endtask

  // EVENT CHECKS
  function string coal_edges(longint unsigned edges[$]);
    string text = "";
    foreach (edges[i]) text = {text, i == 0 ? "" : " ", $sformatf("%0d", edges[i])};
    return edges.size() == 0 ? "none" : text;
  endfunction

  function string coal_label(string name, bit late);
    if (late) return {name, " (late probe)"};
    return {name, " (early probe)"};
  endfunction

  function void coal_none(string label);
    if (irq_rises.size() != 0) slx_tb_error($sformatf("%s: irq_o rose at %0d with no event due", label, irq_rises[0]));
    irq_rises.delete();
  endfunction

  // Waits past the rise, checks that it is the only edge of irq_o, then
  // clears the bit and drains the records.
  task coal_close(string label, longint unsigned rise);
    bit [31:0] status;
    longint unsigned fall;
    while (slx_tb_cycle < rise + IrqSettle) cycles(1);
    if (irq_rises.size() != 1 || irq_rises[0] != rise)
      slx_tb_error($sformatf("%s: irq_o rose at %s, expected once at %0d", label, coal_edges(irq_rises), rise));
    if (irq_falls.size() != 0)
      slx_tb_error($sformatf("%s: irq_o fell at %s before the clear", label, coal_edges(irq_falls)));
    lite.read_ok(REG_IRQ_STATUS, status);
    if (status != 32'h1) slx_tb_error($sformatf("%s: IRQ_STATUS %h after the event, expected 1", label, status));

    lite.write_ok(REG_IRQ_STATUS, 32'h1);
    fall = lite.write_cycle + IrqWriteDelay;
    while (slx_tb_cycle <= fall) cycles(1);
    if (irq_falls.size() != 1 || irq_falls[0] != fall)
      slx_tb_error($sformatf("%s: irq_o fell at %s, expected at %0d", label, coal_edges(irq_falls), fall));
    lite.expect_read(REG_IRQ_STATUS, 32'h0);
    irq_rises.delete();
    irq_falls.delete();
    race_drain(0);
    slx_tb_note($sformatf("%s: irq_o rose at %0d", label, rise));
  endtask

  // COAL_TIMEOUT WRITES
  // The first record starts the timer under the previous timeout, and the
  // write is accepted delay edges after its response. While the timeout is
  // 0 the timer runs modulo 2^16, so a wrapped timer is taken to start again
  // at the last multiple of 2^16 edges after the response.
  task coal_timeout_trial(string name, int unsigned previous, longint unsigned delay, int unsigned written, bit late);
    string label = coal_label(name, late);
    longint unsigned first;
    longint unsigned start;
    longint unsigned write_edge;
    longint unsigned rise;
    lite.write_ok(REG_COAL_TIMEOUT, previous);
    coal_record(label, first);

    start = first + CoalTimerPeriod * (delay / CoalTimerPeriod);
    write_edge = first + delay;
    rise = start + written + IrqRecordDelay;
    if (rise < write_edge + CoalTimeoutWriteDelay) rise = write_edge + CoalTimeoutWriteDelay;
    fork
      coal_write_at(write_edge, REG_COAL_TIMEOUT, written);
      coal_probe_rise(label, rise, late);
    join
    coal_close(label, rise);
  endtask

  task coal_timeout_both(string name, int unsigned previous, longint unsigned delay, int unsigned written);
    coal_timeout_trial(name, previous, delay, written, 1'b0);
    coal_timeout_trial(name, previous, delay, written, 1'b1);
  endtask

  task test_irq_timeout();
    coal_start();
    lite.write_ok(REG_COAL_COUNT, 255);

    // shortened
    coal_timeout_both("shortened, already passed", 3000, 400, 100);
    coal_timeout_both("shortened, still ahead", 3000, 100, 400);

    // lengthened
    coal_timeout_both("lengthened", 300, 100, 900);
    coal_timeout_both("lengthened two cycles before expiry", 202, 200, 700);

    // both terms around the boundary
    coal_timeout_both("timeout one before the boundary", 3000, 300, 300);
    coal_timeout_both("timeout at the boundary", 3000, 300, 301);
    coal_timeout_both("timeout one past the boundary", 3000, 300, 302);

    coal_end();
  endtask

  task test_irq_wrap();
    coal_start();
    lite.write_ok(REG_COAL_COUNT, 255);

    // timer running under timeout 0
    coal_timeout_both("from 0, already passed", 0, 600, 200);
    coal_timeout_both("from 0, still ahead", 0, 200, 600);

    // timer wrapped once
    coal_timeout_both("wrapped, ahead in the new lap", 0, CoalTimerPeriod + 600, 1000);
    coal_timeout_trial("wrapped, passed in the new lap", 0, CoalTimerPeriod + 600, 200, 1'b1);
    coal_timeout_trial("wrapped, one past the boundary", 0, CoalTimerPeriod + 600, 602, 1'b0);

    coal_end();
  endtask

  // COAL_TIMEOUT EDITS AT THE EXPIRY
  // One more record must run a timer of the written value.
  task coal_next_timer(string label, int unsigned written, bit late);
    longint unsigned first;
    longint unsigned rise;
    coal_record(label, first);
    rise = first + written + IrqRecordDelay;
    coal_probe_rise({label, ", next timer"}, rise, late);
    coal_close({label, ", next timer"}, rise);
  endtask

  // The write is accepted offset edges from the edge on which the timeout of
  // the first record passes. Before it the timer is running and takes the new
  // value. After it the event has reported the record, and the new value
  // belongs to the next timer.
  task coal_expiry_trial(string name, int unsigned previous, int offset, int unsigned written, bit late);
    string label = offset == 0 ? name : coal_label(name, late);
    longint unsigned first;
    longint unsigned expiry;
    longint unsigned write_edge;
    longint unsigned old_rise;
    longint unsigned new_rise;
    lite.write_ok(REG_COAL_TIMEOUT, previous);
    coal_record(label, first);

    expiry = first + previous;
    write_edge = expiry + longint'(offset);
    old_rise = expiry + IrqRecordDelay;
    new_rise = first + written + IrqRecordDelay;
    if (new_rise < write_edge + CoalTimeoutWriteDelay) new_rise = write_edge + CoalTimeoutWriteDelay;
    if (offset >= 0) new_rise = old_rise;
    fork
      coal_write_at(write_edge, REG_COAL_TIMEOUT, written);
      coal_probe_rise(label, new_rise, late);
    join
    coal_close(label, new_rise);
    if (offset > 0 && written != 0) coal_next_timer(label, written, late);
  endtask

  task coal_expiry_both(string name, int unsigned previous, int offset, int unsigned written);
    coal_expiry_trial(name, previous, offset, written, 1'b0);
    if (offset != 0) coal_expiry_trial(name, previous, offset, written, 1'b1);
  endtask

  // COAL_TIMEOUT 0 WHILE A TIMER RUNS
  // A 0 is accepted halt edges after the first record and a nonzero value
  // resume edges after it. The timer keeps its start through the 0.
  task coal_zero_trial(string name, int unsigned previous, longint unsigned halt, longint unsigned resume,
                       int unsigned written, bit late);
    string label = coal_label(name, late);
    longint unsigned first;
    longint unsigned start;
    longint unsigned rise;
    lite.write_ok(REG_COAL_TIMEOUT, previous);
    coal_record(label, first);
    coal_write_at(first + halt, REG_COAL_TIMEOUT, 0);

    start = first + CoalTimerPeriod * (resume / CoalTimerPeriod);
    rise = start + written + IrqRecordDelay;
    if (rise < first + resume + CoalTimeoutWriteDelay) rise = first + resume + CoalTimeoutWriteDelay;
    fork
      coal_write_at(first + resume, REG_COAL_TIMEOUT, written);
      coal_probe_rise(label, rise, late);
    join
    coal_close(label, rise);
  endtask

  task coal_zero_both(string name, int unsigned previous, longint unsigned halt, longint unsigned resume,
                      int unsigned written);
    coal_zero_trial(name, previous, halt, resume, written, 1'b0);
    coal_zero_trial(name, previous, halt, resume, written, 1'b1);
  endtask

  // A 0 in the cycle of the expiry comes too late, so the old timeout reports
  // the record and the resumed value finds no timer running.
  task coal_zero_late(string label, int unsigned previous, longint unsigned resume, int unsigned written);
    longint unsigned first;
    lite.write_ok(REG_COAL_TIMEOUT, previous);
    coal_record(label, first);
    coal_write_at(first + previous, REG_COAL_TIMEOUT, 0);
    coal_write_at(first + resume, REG_COAL_TIMEOUT, written);
    coal_close(label, first + previous + IrqRecordDelay);
  endtask

  // Under COAL_COUNT 2 the second record must raise the event after the old
  // timeout has passed.
  task coal_zero_count(string name, int unsigned previous, longint unsigned halt, bit late);
    string label = coal_label(name, late);
    int unsigned from;
    longint unsigned first;
    longint unsigned target;
    lite.write_ok(REG_COAL_COUNT, 2);
    lite.write_ok(REG_COAL_TIMEOUT, previous);
    coal_record(label, first);
    coal_write_at(first + halt, REG_COAL_TIMEOUT, 0);

    coal_hold(label, from);
    target = slx_tb_cycle + 32;
    if (target < first + previous + CoalQuiet) target = first + previous + CoalQuiet;
    fork
      coal_land(label, from, target);
      coal_probe_rise(label, target + IrqRecordDelay, late);
    join
    coal_close(label, target + IrqRecordDelay);
    lite.write_ok(REG_COAL_COUNT, 255);
  endtask

  task test_irq_timeout_edit();
    coal_start();
    lite.write_ok(REG_COAL_COUNT, 255);

    // 0 at points of the lap, then a nonzero value
    coal_zero_both("0 early, resumed ahead", 600, 10, 300, 600);
    coal_zero_both("0 mid lap, resumed after the old expiry", 600, 300, 900, 700);
    coal_zero_both("0 one cycle before the expiry", 600, 599, 1200, 1500);
    coal_zero_trial("0 early, resumed after a wrap", 600, 100, CoalTimerPeriod + 600, 1000, 1'b1);
    coal_expiry_both("0 one cycle after the expiry", 600, 1, 0);
    coal_zero_late("0 in the cycle of the expiry", 600, 1200, 1500);

    // count alone under 0
    coal_zero_count("0, then the count reached", 600, 300, 1'b0);
    coal_zero_count("0, then the count reached", 600, 300, 1'b1);

    // lengthened and shortened at the expiry
    coal_expiry_both("lengthened one cycle before the expiry", 600, -1, 900);
    coal_expiry_both("lengthened in the cycle of the expiry", 600, 0, 900);
    coal_expiry_both("lengthened one cycle after the expiry", 600, 1, 900);
    coal_expiry_both("shortened one cycle before the expiry", 600, -1, 200);
    coal_expiry_both("shortened in the cycle of the expiry", 600, 0, 200);
    coal_expiry_both("shortened one cycle after the expiry", 600, 1, 200);

    coal_end();
  endtask

  // COAL_COUNT WRITES
  // Primes records under the previous count, writes the new one and adds
  // records until the count reaches it. The last of them has its response placed
  // so that IRQ_STATUS can be probed next to its rise.
  task coal_count_trial(string name, int unsigned previous, int unsigned primed, int unsigned written, bit late);
    string label = coal_label(name, late);
    int unsigned limit = written == 0 ? 1 : written;
    int unsigned from;
    longint unsigned target;
    lite.write_ok(REG_COAL_COUNT, previous);
    for (int unsigned i = 0; i < primed; i++) coal_record(label, target);
    cycles(IrqSettle);
    coal_none({label, ", primed"});

    lite.write_ok(REG_COAL_COUNT, written);
    cycles(CoalQuiet);
    coal_none({label, ", after the write"});
    lite.expect_read(REG_IRQ_STATUS, 32'h0);

    for (int unsigned pending = primed + 1; pending < limit; pending++) begin
      coal_record(label, target);
      cycles(IrqSettle);
      coal_none($sformatf("%s, record %0d", label, pending));
    end

    coal_hold(label, from);
    target = slx_tb_cycle + 32;
    fork
      coal_land(label, from, target);
      coal_probe_rise(label, target + IrqRecordDelay, late);
    join
    coal_close(label, target + IrqRecordDelay);
  endtask

  task coal_count_both(string name, int unsigned previous, int unsigned primed, int unsigned written);
    coal_count_trial(name, previous, primed, written, 1'b0);
    coal_count_trial(name, previous, primed, written, 1'b1);
  endtask

  // With two records pending under a count of 5, a write of 3 is accepted at
  // base and the third record's response lands at base + offset. A response
  // in the cycle of the acceptance or before is compared with 5, and one
  // after it is compared with 3.
  task coal_count_meet(int offset);
    string label = $sformatf("count write against a record at offset %0d", offset);
    bit late = offset[0];
    int unsigned from;
    longint unsigned target;
    longint unsigned base;
    longint unsigned response;
    lite.write_ok(REG_COAL_COUNT, 5);
    for (int unsigned i = 0; i < 2; i++) coal_record(label, target);
    cycles(IrqSettle);
    coal_none({label, ", primed"});

    coal_hold(label, from);
    base = slx_tb_cycle + 32;
    response = base + longint'(offset);
    fork
      coal_land(label, from, response);
      coal_write_at(base, REG_COAL_COUNT, 3);
      if (offset >= 1) coal_probe_rise(label, response + IrqRecordDelay, late);
      if (offset <= 0) coal_probe(label, response + IrqRecordDelay - 1 + late, 32'h0);
    join
    while (slx_tb_cycle < base + CoalQuiet) cycles(1);

    // compared with 3
    if (irq_rises.size() != 0) begin
      if (offset <= 0) slx_tb_error($sformatf("%s: record before the write compared with the new count", label));
      else slx_tb_note($sformatf("%s: record compared with the new count", label));
      coal_close(label, response + IrqRecordDelay);
      return;
    end

    // compared with 5, so the fourth record reaches 3
    if (offset >= 1) slx_tb_error($sformatf("%s: record after the write compared with the old count", label));
    else slx_tb_note($sformatf("%s: record compared with the old count", label));
    coal_hold(label, from);
    target = slx_tb_cycle + 32;
    fork
      coal_land(label, from, target);
      coal_probe_rise(label, target + IrqRecordDelay, !late);
    join
    coal_close(label, target + IrqRecordDelay);
  endtask

  task test_irq_count();
    coal_start();
    lite.write_ok(REG_COAL_TIMEOUT, 0);

    // lowered to or below the pending count
    coal_count_both("count lowered below the pending records", 5, 3, 2);
    coal_count_both("count lowered to the pending records", 5, 3, 3);
    coal_count_both("count lowered to 0", 5, 3, 0);

    // raised above the pending count
    coal_count_both("count raised", 3, 2, 5);

    // write against a record response
    for (int offset = -3; offset <= 4; offset++) coal_count_meet(offset);

    coal_end();
  endtask
