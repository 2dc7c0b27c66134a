  // IRQ_STATUS CLEAR AGAINST A COMPLETION EVENT
  localparam int RaceFirst = -20;  // response offsets from the edge that accepts the clear
  localparam int RaceLast = 3;

  int race_zero_last = RaceFirst - 1;  // highest offset whose bit read 0
  int race_one_first = RaceLast + 1;  // lowest offset whose bit read 1
  bit race_bit[int];  // IRQ_STATUS bit after the clear, by offset
  bit race_fell[int];  // irq_o fell during the trial, by offset
  int race_fall_delay[$];  // clear acceptance to irq_o fall
  int race_rise_delay[$];  // record response to irq_o rise

  task race_drain(int unsigned c);
    longint unsigned start = slx_tb_cycle;
    while (env.ctx[c].pending.size() != 0) begin
      env.ctx[c].consume();
      if (env.ctx[c].pending.size() == 0) break;
      if (slx_tb_cycle - start > 20000) begin
        slx_tb_error($sformatf("ctx %0d: no record within 20000 cycles", c));
        break;
      end
      cycles(20);
    end
  endtask

  // Edges from the call to the acceptance of a write on the idle register port.
  task race_lag(output int unsigned lag);
    longint unsigned start;
    cycles(1);
    start = slx_tb_cycle;
    lite.write_ok(REG_IRQ_STATUS, 32'h0);
    lag = lite.write_cycle - start;
  endtask

  function longint unsigned race_response(int unsigned from, bit [63:0] low, bit [63:0] high);
    for (int unsigned i = from; i < mem.log.size(); i++)
    if (mem.log[i].kind == ACC_B && mem.log[i].addr >= low && mem.log[i].addr < high) return mem.log[i].cycle;
    return 0;
  endfunction

  task race_trial(int offset, bit enabled, int unsigned lag);
    slx_tb_ctx context_model = env.ctx[0];
    bit [63:0] low = context_model.cq_base;
    bit [63:0] high = context_model.cq_base + 16 * context_model.cq_size();
    bit [31:0] status;
    bit trace[$];
    longint unsigned trace_start;
    longint unsigned start;
    longint unsigned base;
    longint unsigned accept = 0;
    longint unsigned response = 0;
    longint unsigned settled;
    int unsigned log_start;
    int seen;
    int resp;
    bit kept;
    bit written = 0;
    string where;
    string mode = "enabled";

    if (!enabled) mode = "masked";

    // completion bit set before the clear
    lite.read_ok(REG_IRQ_STATUS, status);
    if (!status[0]) begin
      env.submit(0, env.take("irq_race primer"));
      race_drain(0);
      cycles(2 * IrqSettle);
      lite.expect_read(REG_IRQ_STATUS, 32'h1);
    end
    if ((ctl.irq === 1'b1) != enabled)
      slx_tb_error($sformatf("irq_race: irq_o %b before the clear with the bit %s", ctl.irq, mode));

    // record response held until the planned edge
    mem.b_hold_low = low;
    mem.b_hold_high = high;
    mem.b_release = '1;
    log_start = mem.log.size();
    env.submit(0, env.take($sformatf("irq_race offset %0d", offset)));
    start = slx_tb_cycle;
    while (!(mem.b_held() && mem.b_q[0].due <= slx_tb_cycle)) begin
      if (slx_tb_cycle - start > 20000) begin
        slx_tb_error("irq_race: record write not seen within 20000 cycles");
        mem.b_hold_high = 0;
        return;
      end
      cycles(1);
    end

    // The memory drives B in the cycle of b_release and the handshake lands
    // on the next edge, with BREADY held high and no B gaps.
    base = slx_tb_cycle + 32;
    mem.b_release = base + longint'(offset) - 1;
    trace_start = slx_tb_cycle + 1;
    fork
      begin
        cycles(base - lag - slx_tb_cycle);
        lite.write(REG_IRQ_STATUS, 32'h1, resp);
        accept  = lite.write_cycle;
        written = 1;
      end
      begin
        forever begin
          @(negedge ctl.clk);
          trace.push_back(ctl.irq === 1'b1);
          if (written && response == 0) response = race_response(log_start, low, high);
          settled = (accept > response ? accept : response) + IrqSettle + 4;
          if (written && response != 0 && slx_tb_cycle >= settled) break;
          if (slx_tb_cycle > base + 400) break;
        end
      end
    join
    mem.b_hold_high = 0;
    if (resp != RESP_OKAY) slx_tb_error($sformatf("irq_race: IRQ_STATUS clear answered %0d", resp));
    if (response == 0) begin
      slx_tb_error($sformatf("irq_race offset %0d: no record response", offset));
      race_drain(0);
      return;
    end
    lite.read_ok(REG_IRQ_STATUS, status);
    seen  = int'(response) - int'(accept);
    where = $sformatf("irq_race offset %0d (%s)", seen, mode);
    if (seen != offset) slx_tb_error($sformatf("%s: planned offset %0d", where, offset));

    // The event sets the bit IrqRecordDelay edges after its response and the
    // clear takes effect IrqWriteDelay edges after its acceptance. The event
    // wins from the edge of the clear on.
    kept = seen + int'(IrqRecordDelay) >= int'(IrqWriteDelay);
    if (kept && !status[0]) slx_tb_error($sformatf("%s: event lost, IRQ_STATUS %h", where, status));
    if (!kept && status[0]) slx_tb_error($sformatf("%s: bit not cleared, IRQ_STATUS %h", where, status));
    if (status[0] && seen < race_one_first) race_one_first = seen;
    if (!status[0] && seen > race_zero_last) race_zero_last = seen;
    if ((ctl.irq === 1'b1) != (status[0] && enabled))
      slx_tb_error($sformatf("%s: irq_o %b with IRQ_STATUS %h", where, ctl.irq, status));

    // irq_o over the trial
    if (enabled) begin
      race_bit[seen]  = status[0];
      race_fell[seen] = 1'b0;
    end
    // irq_o is high until the clear takes effect and again from an event
    // that wins.
    foreach (trace[i]) begin
      longint unsigned cycle = trace_start + i;
      bit expected = enabled && (cycle < accept + IrqWriteDelay || (kept && cycle >= response + IrqRecordDelay));
      if (trace[i] != expected) begin
        slx_tb_error($sformatf("%s: irq_o %b at %0d, expected %b (clear at %0d, response at %0d)", where, trace[i],
                               cycle, expected, accept, response));
        break;
      end
      if (i == 0 || trace[i] == trace[i-1]) continue;
      if (enabled && trace[i]) race_rise_delay.push_back(int'(cycle - response));
      if (enabled && !trace[i]) begin
        race_fall_delay.push_back(int'(cycle - accept));
        race_fell[seen] = 1'b1;
      end
    end
    if (enabled && trace.size() != 0 && trace[$] != status[0])
      slx_tb_error($sformatf("%s: irq_o %b at %0d cycles after the clear", where, trace[$], settled - accept));
    race_drain(0);
  endtask

  // The clear and the event meet where the event's irq_o rise would land on
  // the cycle of the clear's irq_o fall, because both take the same path from
  // IRQ_STATUS to irq_o. The event must win there and irq_o must not drop.
  function void race_meeting();
    int fall_delays[$];
    int rise_delays[$];
    int meeting;
    fall_delays = race_fall_delay.unique();
    rise_delays = race_rise_delay.unique();
    if (fall_delays.size() != 1 || rise_delays.size() != 1 || fall_delays[0] != IrqWriteDelay ||
        rise_delays[0] != IrqRecordDelay) begin
      slx_tb_error(
          $sformatf(
          "irq_race: irq_o fall delays %p and rise delays %p, expected %0d and %0d",
          fall_delays,
          rise_delays,
          IrqWriteDelay,
          IrqRecordDelay
          ));
      return;
    end
    meeting = fall_delays[0] - rise_delays[0];
    slx_tb_note(
        $sformatf(
        "irq_race: irq_o fall delay %0d, rise delay %0d, meeting at offset %0d", fall_delays[0], rise_delays[0], meeting
        ));
    if (!race_bit.exists(meeting)) slx_tb_error($sformatf("irq_race: meeting offset %0d not swept", meeting));
    else if (!race_bit[meeting] || race_fell[meeting])
      slx_tb_error($sformatf(
                   "irq_race: at the meeting offset %0d the bit reads %0d and irq_o fell %0d",
                   meeting,
                   race_bit[meeting],
                   race_fell[meeting]
                   ));
  endfunction

  task test_irq_race();
    int unsigned lag;
    int unsigned second;
    mem.set_latency(20, 40);
    mem.set_stalls(10);
    mem.b_gap = 0;
    lite.max_delay = 0;
    wait_ready();
    env.setup(0);
    env.consumer_on = 0;
    lite.write_ok(REG_COAL_COUNT, 1);
    lite.write_ok(REG_COAL_TIMEOUT, 0);
    race_lag(lag);
    race_lag(second);
    if (lag != second)
      slx_tb_error($sformatf("irq_race: register writes accepted after %0d and %0d edges", lag, second));

    // every offset with the bit enabled
    lite.write_ok(REG_IRQ_MASK, 32'h1);
    for (int offset = RaceFirst; offset <= RaceLast; offset++) race_trial(offset, 1'b1, lag);
    slx_tb_note($sformatf(
                "irq_race enabled: bit read 0 up to offset %0d and 1 from offset %0d", race_zero_last, race_one_first));
    race_meeting();

    // the same rule with the bit masked
    race_zero_last = RaceFirst - 1;
    race_one_first = RaceLast + 1;
    lite.write_ok(REG_IRQ_MASK, 32'h0);
    cycles(IrqSettle);
    for (int offset = RaceLast; offset >= RaceFirst; offset -= 3) race_trial(offset, 1'b0, lag);
    slx_tb_note($sformatf(
                "irq_race masked: bit read 0 up to offset %0d and 1 from offset %0d", race_zero_last, race_one_first));

    lite.write_ok(REG_IRQ_STATUS, 32'hFFFF_FFFF);
    env.consumer_on = 1;
    env.finish();
  endtask
