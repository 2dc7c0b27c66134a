  // KEY REQUESTS AT THE TIMEOUT EDGE
  localparam int unsigned EdgeTimeout = 200;  // KEY_TIMEOUT of the edge sweeps


  // The last tail words of one secret job are taken back to back, the final one
  // offset edges from the deadline r + KEY_TIMEOUT. The result stream is held
  // until every word has been taken, so no word meets the end of the packet.
  task edge_word_trial(int unsigned tail, int offset);
    slx_tb_key_plan plan = secret($sformatf("last %0d words at %0d", tail, offset));
    slx_tb_key_request request;
    int unsigned total = total_words(plan);
    longint unsigned deadline;
    longint final_offset;
    bit served;
    string outcome = "served";
    int unsigned least;
    int unsigned most;
    bit [31:0] dropped_start;
    bit [31:0] dropped_end;
    int unsigned rise;

    plan.latency = 5;
    plan.tail_words = tail;
    plan.tail_edge = EdgeTimeout + offset + 1 - tail;
    lite.read_ok(REG_KEY_DROPPED, dropped_start);
    key.out_hold = 1;
    env.submit(0, plan.job);
    wait_sent(plan, total, 4 * EdgeTimeout);
    request = plan.request;
    if (request == null || request.sent < total) begin
      key.out_hold = 0;
      env.wait_all(100000);
      return;
    end
    deadline = request.raised + EdgeTimeout;
    while (slx_tb_cycle < deadline + 8) cycles(1);

    // outcome from the edges that took the words
    final_offset = longint'(request.in_cycles[total-1]) - longint'(deadline);
    if (final_offset != offset)
      slx_tb_error($sformatf("%s: final word taken at %0d from the deadline", plan.job.describe(), final_offset));
    served = final_offset <= -2;
    // a word taken in the cycle before the deadline cannot have left the buffer by then
    least = served ? 0 : 1;
    if (!served)
      for (int unsigned i = 0; i + 1 < total; i++) if (request.in_cycles[i] + 1 >= deadline) least++;
    most = least;
    if (!served) begin
      outcome = "KEY_ERROR";
      plan.status = ST_KEY_ERROR;
      plan.job.expect_rejected(ST_KEY_ERROR);
    end

    key.out_hold = 0;
    env.wait_all(100000);
    wait_quiet();
    lite.read_ok(REG_KEY_DROPPED, dropped_end);
    rise = dropped_end - dropped_start;
    if (rise < least || rise > most)
      slx_tb_error($sformatf(
                   "%s: KEY_DROPPED rose by %0d, expected %0d%s",
                   plan.job.describe(),
                   rise,
                   least,
                   most == least ? "" : $sformatf(" to %0d", most)
                   ));
    key.dropped += rise;
    slx_tb_note($sformatf(
                "key_timeout_edge: last %0d words, final one taken at %0d, KEY_DROPPED +%0d, %s",
                tail,
                final_offset,
                rise,
                outcome
                ));
  endtask

  // The request of one silent secret job is taken offset edges from its
  // deadline, or withdrawn when the offset is past it.
  task edge_request_trial(int offset);
    slx_tb_key_plan plan = secret($sformatf("request at %0d", offset), KEY_SILENT);
    int unsigned withdrawn = key.withdrawn;
    longint unsigned start = slx_tb_cycle;
    plan.optional = 1;
    key.req_edge = EdgeTimeout + offset;
    env.submit(0, plan.job);
    while (!key.vif.req_valid_q && slx_tb_cycle - start < 20000) cycles(1);
    start = slx_tb_cycle;
    while (slx_tb_cycle < start + EdgeTimeout + 8) cycles(1);
    key.req_edge = -1;
    env.wait_all(100000);
    wait_quiet();

    if (offset <= 0) begin
      if (plan.request == null)
        slx_tb_error($sformatf("%s: request not taken at %0d from the deadline", plan.job.describe(), offset));
      else if (longint'(plan.request.accepted - plan.request.raised) != longint'(EdgeTimeout) + offset)
        slx_tb_error($sformatf(
                     "%s: request taken %0d edges after it rose",
                     plan.job.describe(),
                     plan.request.accepted - plan.request.raised
                     ));
      if (key.withdrawn != withdrawn) slx_tb_error($sformatf("%s: request withdrawn", plan.job.describe()));
    end else if (plan.request != null || key.withdrawn != withdrawn + 1) begin
      slx_tb_error($sformatf("%s: request not withdrawn", plan.job.describe()));
    end else if (key.withdrawn_at != key.withdrawn_raised + EdgeTimeout + 1) begin
      slx_tb_error($sformatf(
                   "%s: key_req_valid_o first low %0d cycles after r, expected KEY_TIMEOUT + 1",
                   plan.job.describe(),
                   key.withdrawn_at - key.withdrawn_raised
                   ));
    end
    if (plan.request != null)
      slx_tb_note($sformatf("key_timeout_edge: request at %0d taken", offset));
    else
      slx_tb_note($sformatf(
                  "key_timeout_edge: request at %0d withdrawn, valid low from r + %0d",
                  offset,
                  key.withdrawn_at - key.withdrawn_raised
                  ));
  endtask

  task test_key_timeout_edge();
    mem.set_latency(20, 40);
    key.set_stalls(0);
    wait_ready();
    lite.write_ok(REG_KEY_TIMEOUT, EdgeTimeout);
    key.timeout = EdgeTimeout;
    env.setup(0);

    // final word alone, then the last two words back to back
    for (int unsigned tail = 1; tail <= 2; tail++)
    for (int offset = -5; offset <= 3; offset++) edge_word_trial(tail, offset);

    // request handshake
    for (int offset = -2; offset <= 2; offset++) edge_request_trial(offset);

    env.finish();
  endtask
