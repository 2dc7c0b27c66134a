// Top-level test of register writes with AW and W apart, held write responses and back-to-back accesses

class slx_tb_regs_tests extends slx_tb_tests;

  localparam int unsigned PlainDelay = 1;  // edges from the later of AW and W to the rise of BVALID
  localparam int unsigned PointerDelay = 2;  // SQ_TAIL, CQ_HEAD and DBG_CTRL
  localparam int unsigned ClearLead = 6;  // edges by which AW of an IRQ_STATUS clear leads its W
  localparam bit [11:0] DbgSelect = 12'h808;
  localparam bit [11:0] DbgData = 12'h80C;

  bit [31:0] shadow[bit [11:0]];  // read value of each modelled register, unmapped when absent
  bit debug_open;  // debug accesses permitted for core 0
  int unsigned order;
  int unsigned written;
  int unsigned aw_delays[6] = '{0, 5, 0, 8, 1, 3};
  int unsigned w_delays[6] = '{0, 0, 5, 2, 3, 1};

  function new(slx_tb_env env, virtual slx_tb_ctl_if ctl, int unsigned seed);
    super.new(env, ctl, seed);
  endfunction

  task run(string name);
    case (name)
      "regs_order": test_regs_order();
      default: slx_tb_error($sformatf("unknown register test %s", name));
    endcase
  endtask

  // ADDRESSES
  function bit [11:0] ctx_addr(int unsigned c, bit [11:0] offset);
    return 12'h100 + 12'h40 * c + offset;
  endfunction

  function int unsigned neighbour(int unsigned c);
    return env.num_ctx > 1 ? (c + 1) % env.num_ctx : 1;
  endfunction

  function int unsigned answer_delay(bit [11:0] addr);
    bit [11:0] word = {addr[11:2], 2'b00};
    bit context_mapped = word >= 12'h100 && word < ctx_addr(env.num_ctx, 0);
    if (word == REG_DBG_CTRL) return PointerDelay;
    if (context_mapped && (word[5:0] == REG_SQ_TAIL[5:0] || word[5:0] == REG_CQ_HEAD[5:0])) return PointerDelay;
    return PlainDelay;
  endfunction

  // RAW PORT ACCESSES
  // Each task is entered at a falling edge. AW and W are raised after their
  // own delays in cycles and the handshake edges are reported.
  task offer(bit [11:0] addr, bit [31:0] data, bit [3:0] strb, int unsigned aw_delay, int unsigned w_delay,
             output longint unsigned aw_edge, output longint unsigned w_edge);
    virtual slx_tb_axil_if vif = lite.vif;
    aw_edge = 0;
    w_edge  = 0;
    for (int unsigned count = 0; aw_edge == 0 || w_edge == 0; count++) begin
      if (aw_edge == 0 && count >= aw_delay) begin
        vif.awvalid = 1'b1;
        vif.awaddr  = addr;
      end
      if (w_edge == 0 && count >= w_delay) begin
        vif.wvalid = 1'b1;
        vif.wdata  = data;
        vif.wstrb  = strb;
      end
      @(negedge vif.clk);
      if (vif.awvalid && vif.aw_fire_q) begin
        aw_edge = slx_tb_cycle;
        vif.awvalid = 1'b0;
      end
      if (vif.wvalid && vif.w_fire_q) begin
        w_edge = slx_tb_cycle;
        vif.wvalid = 1'b0;
      end
      if (count > lite.timeout) begin
        slx_tb_error($sformatf("register write %h: AW or W not accepted", addr));
        break;
      end
    end
    vif.awvalid = 1'b0;
    vif.wvalid  = 1'b0;
  endtask

  // BREADY stays low for hold cycles after BVALID rises.
  task answer(int unsigned hold, output longint unsigned b_rise, output longint unsigned b_edge, output int resp);
    virtual slx_tb_axil_if vif = lite.vif;
    b_rise = 0;
    b_edge = 0;
    resp   = RESP_RESET;
    for (int unsigned count = 0; count <= lite.timeout; count++) begin
      if (b_rise == 0 && vif.bvalid === 1'b1) b_rise = slx_tb_cycle;
      if (b_rise != 0 && vif.bvalid !== 1'b1) slx_tb_error("s_axil_bvalid_o fell before its handshake");
      if (b_rise != 0 && slx_tb_cycle >= b_rise + hold) vif.bready = 1'b1;
      @(negedge vif.clk);
      if (vif.bready && vif.b_fire_q) begin
        resp   = vif.bresp_q;
        b_edge = slx_tb_cycle;
        break;
      end
    end
    vif.bready = 1'b0;
    if (resp == RESP_RESET) slx_tb_error("register write: no B response");
  endtask

  // AR is raised at once with RREADY high, so the read follows the last handshake by one cycle.
  task read_now(bit [11:0] addr, output bit [31:0] data, output int resp);
    virtual slx_tb_axil_if vif = lite.vif;
    longint unsigned ar_edge = 0;
    longint unsigned r_rise = 0;
    vif.arvalid = 1'b1;
    vif.araddr = addr;
    vif.rready = 1'b1;
    resp = RESP_RESET;
    data = '0;
    for (int unsigned count = 0; count <= lite.timeout; count++) begin
      @(negedge vif.clk);
      if (vif.arvalid && vif.ar_fire_q) begin
        ar_edge = slx_tb_cycle;
        vif.arvalid = 1'b0;
      end
      if (vif.r_fire_q) begin
        resp = vif.rresp_q;
        data = vif.rdata_q;
        break;
      end
      if (r_rise == 0 && vif.rvalid === 1'b1) r_rise = slx_tb_cycle;
    end
    vif.arvalid = 1'b0;
    vif.rready  = 1'b0;
    if (resp == RESP_RESET) slx_tb_error($sformatf("register read %h: no R response", addr));
    else if (r_rise != ar_edge + 1)
      slx_tb_error($sformatf("register read %h: RVALID rose after edge %0d, AR at %0d", addr, r_rise, ar_edge));
  endtask

  // CHECKED ACCESSES
  task read_check(string name, bit [11:0] addr);
    bit [11:0] word = {addr[11:2], 2'b00};
    bit [31:0] data;
    int resp;
    bit mapped = shadow.exists(word) && (word < 12'h800 || debug_open);
    read_now(addr, data, resp);
    if (mapped && (resp != RESP_OKAY || data != shadow[word]))
      slx_tb_error($sformatf(
                   "%s: read %h answered %0d with %h, expected OKAY with %h", name, addr, resp, data, shadow[word]));
    if (!mapped && (resp != RESP_SLVERR || data != 0))
      slx_tb_error($sformatf("%s: read %h answered %0d with %h, expected SLVERR with zero", name, addr, resp, data));
  endtask

  function void check_write(string name, bit [11:0] addr, int resp, int expected, longint unsigned aw_edge,
                            longint unsigned w_edge, longint unsigned b_rise);
    longint unsigned due = (aw_edge > w_edge ? aw_edge : w_edge) + answer_delay(addr);
    written++;
    if (resp != expected)
      slx_tb_error($sformatf("%s: write %h answered %0d, expected %0d", name, addr, resp, expected));
    if (b_rise != due)
      slx_tb_error($sformatf(
                   "%s: write %h with AW at %0d and W at %0d, BVALID rose after edge %0d, expected %0d",
                   name,
                   addr,
                   aw_edge,
                   w_edge,
                   b_rise,
                   due
                   ));
  endfunction

  function void store(bit [11:0] addr, bit [31:0] data, int expected, bit [31:0] mask);
    if (expected == RESP_OKAY && mask != 0) shadow[{addr[11:2], 2'b00}] = data & mask;
  endfunction

  // One write with the next AW and W order and a random B hold.
  task put(string name, bit [11:0] addr, bit [31:0] data, int expected, bit [31:0] mask = '1, bit [3:0] strb = 4'hF);
    longint unsigned aw_edge;
    longint unsigned w_edge;
    longint unsigned b_rise;
    longint unsigned b_edge;
    int resp;
    int unsigned pick = order++ % 6;
    fork
      offer(addr, data, strb, aw_delays[pick], w_delays[pick], aw_edge, w_edge);
      answer(rng.below(5), b_rise, b_edge, resp);
    join
    check_write(name, addr, resp, expected, aw_edge, w_edge, b_rise);
    store(addr, data, expected, mask);
  endtask

  // A context register written, then read back at once with the same register of the next context.
  task put_read(string name, int unsigned c, bit [11:0] offset, bit [31:0] data, int expected, bit [31:0] mask = '1,
                bit [3:0] strb = 4'hF);
    put(name, ctx_addr(c, offset), data, expected, mask, strb);
    read_check(name, ctx_addr(c, offset));
    read_check(name, ctx_addr(neighbour(c), offset));
  endtask

  // The second write is offered in the cycle after the first is accepted,
  // while the first's B is held for hold cycles. Only one write may be in
  // progress, so the second must not have both AW and W taken before that B.
  task put_pair(string name, bit [11:0] first, bit [31:0] first_data, int first_expected, bit [31:0] first_mask,
                bit [11:0] second, bit [31:0] second_data, int second_expected, bit [31:0] second_mask,
                int unsigned hold, int unsigned aw_delay, int unsigned w_delay, output longint unsigned first_accepted,
                output longint unsigned second_accepted);
    longint unsigned aw_edge[2];
    longint unsigned w_edge[2];
    longint unsigned b_rise[2];
    longint unsigned b_edge[2];
    int resp[2];
    fork
      begin
        offer(first, first_data, 4'hF, 0, 0, aw_edge[0], w_edge[0]);
        offer(second, second_data, 4'hF, aw_delay, w_delay, aw_edge[1], w_edge[1]);
      end
      begin
        answer(hold, b_rise[0], b_edge[0], resp[0]);
        answer(0, b_rise[1], b_edge[1], resp[1]);
      end
    join
    first_accepted  = aw_edge[0] > w_edge[0] ? aw_edge[0] : w_edge[0];
    second_accepted = aw_edge[1] > w_edge[1] ? aw_edge[1] : w_edge[1];
    check_write({name, ", first"}, first, resp[0], first_expected, aw_edge[0], w_edge[0], b_rise[0]);
    check_write({name, ", second"}, second, resp[1], second_expected, aw_edge[1], w_edge[1], b_rise[1]);
    if (second_accepted < b_edge[0])
      slx_tb_error($sformatf(
                   "%s: second write taken at %0d, before the first's B at %0d", name, second_accepted, b_edge[0]));
    store(first, first_data, first_expected, first_mask);
    store(second, second_data, second_expected, second_mask);
  endtask

  function void forget_pointers(int unsigned c);
    shadow[ctx_addr(c, REG_SQ_TAIL)]  = 0;
    shadow[ctx_addr(c, REG_CQ_HEAD)]  = 0;
    shadow[ctx_addr(c, REG_CTX_CTRL)] = 32'h101;
  endfunction

  // Leaves ERROR whatever the error bit shows.
  task restart(int unsigned c);
    slx_tb_job skipped[$];
    lite.write_ok(REG_IRQ_STATUS, 32'h1 << (16 + c));
    env.ctx[c].wait_idle(20000);
    env.ctx[c].settle(skipped);
    env.ctx[c].disable_ctx();
    env.ctx[c].enable();
    forget_pointers(c);
  endtask

  // IRQ_STATUS CLEAR WITH AW AHEAD
  // The record response of one job is released at offset edges from the
  // planned W handshake of the clear, whose AW is taken ClearLead edges
  // earlier. The event survives exactly when it is no more than one edge
  // ahead of the later handshake.
  task clear_trial(int unsigned c, int offset);
    slx_tb_ctx context_model = env.ctx[c];
    bit [63:0] low = context_model.cq_base;
    bit [63:0] high = low + 16 * context_model.cq_size();
    string name = $sformatf("clear with AW ahead, record at %0d", offset);
    longint unsigned start;
    longint unsigned base;
    longint unsigned aw_edge;
    longint unsigned w_edge;
    longint unsigned b_rise;
    longint unsigned b_edge;
    longint unsigned accepted;
    longint unsigned response;
    int unsigned log_start;
    bit [31:0] status;
    int resp;
    bit kept;

    mem.b_hold_low = low;
    mem.b_hold_high = high;
    mem.b_release = '1;
    log_start = mem.log.size();
    env.submit(c, env.take(name));
    start = slx_tb_cycle;
    while (!(mem.b_held() && mem.b_q[0].due <= slx_tb_cycle) && slx_tb_cycle - start < 20000) cycles(1);
    base = slx_tb_cycle + 16;
    mem.b_release = base + longint'(offset) - 1;
    fork
      offer(REG_IRQ_STATUS, 32'h1 << c, 4'hF, base - ClearLead - slx_tb_cycle - 1, base - slx_tb_cycle - 1, aw_edge,
            w_edge);
      answer(0, b_rise, b_edge, resp);
    join
    check_write(name, REG_IRQ_STATUS, resp, RESP_OKAY, aw_edge, w_edge, b_rise);
    cycles(8);
    mem.b_hold_high = 0;
    response = race_response(log_start, low, high);
    accepted = aw_edge > w_edge ? aw_edge : w_edge;
    read_now(REG_IRQ_STATUS, status, resp);
    if (response == 0) slx_tb_error($sformatf("%s: no record response", name));
    kept = response + 1 >= accepted;
    if (status[c] != kept)
      slx_tb_error($sformatf(
                   "%s: AW at %0d, W at %0d, record response at %0d, completion bit %0d",
                   name,
                   aw_edge,
                   w_edge,
                   response,
                   status[c]
                   ));
    if (aw_edge + ClearLead != w_edge) slx_tb_note($sformatf("%s: AW taken at %0d, W at %0d", name, aw_edge, w_edge));
    race_drain(c);
  endtask

  // TEST
  task test_regs_order();
    bit [11:0] config_offsets[5] = '{REG_SQ_BASE_LO, REG_SQ_BASE_HI, REG_CQ_BASE_LO, REG_CQ_BASE_HI, REG_RING_SIZE};
    bit [31:0] config_masks[5] = '{32'hFFFF_FFC0, 32'hFFFF_FFFF, 32'hFFFF_FFF0, 32'hFFFF_FFFF, 32'h0000_0F0F};
    bit [11:0] unmapped[$] = '{12'h02C, 12'h054, 12'h0FC, 12'h12C, 12'h13C, 12'h810, 12'h8FC, 12'h900, 12'hFFC};
    int clear_offsets[4] = '{-7, -4, -2, -1};  // record response from the clear's W, AW is at -ClearLead
    int unsigned other = env.num_ctx > 1 ? 1 : 0;
    longint unsigned first;
    longint unsigned second;
    bit [31:0] value;
    int resp;

    mem.set_latency(20, 60);
    env.consumer_on = 0;
    for (int unsigned c = 0; c < env.num_ctx; c++) begin
      foreach (config_offsets[i]) shadow[ctx_addr(c, config_offsets[i])] = 0;
      shadow[ctx_addr(c, REG_SQ_TAIL)]  = 0;
      shadow[ctx_addr(c, REG_CQ_HEAD)]  = 0;
      shadow[ctx_addr(c, REG_CTX_CTRL)] = 0;
    end
    shadow[REG_IRQ_MASK] = 0;
    shadow[REG_COAL_COUNT] = 1;
    shadow[REG_COAL_TIMEOUT] = 0;
    shadow[REG_KEY_TIMEOUT] = 32'h0010_0000;
    wait_ready();

    // configuration of disabled contexts
    for (int unsigned round = 0; round < 2; round++)
      for (int unsigned c = 0; c < env.num_ctx; c++)
        foreach (config_offsets[i]) begin
          bit [31:0] data;
          data = rng.next32();
          if (config_offsets[i] == REG_RING_SIZE)
            data = data & 32'hFFFF_F0F0 | (1 + rng.below(12)) << 8 | 1 + rng.below(12);
          else data = data & config_masks[i];
          put_read($sformatf("ctx %0d config %h", c, config_offsets[i]), c, config_offsets[i], data, RESP_OKAY,
                   config_masks[i]);
        end
    put_read("SQ base low bits", env.num_ctx - 1, REG_SQ_BASE_LO, 32'h1000_0020, RESP_SLVERR);
    put_read("CQ base low bits", 0, REG_CQ_BASE_LO, 32'h1000_0008, RESP_SLVERR);
    put_read("SQ base partial strobe", env.num_ctx - 1, REG_SQ_BASE_HI, 32'h1234_5678, RESP_SLVERR, '1, 4'h7);
    put_read("enable partial strobe", 0, REG_CTX_CTRL, 32'h0000_0101, RESP_SLVERR, '1, 4'h1);
    env.ctx[0].expect_state(CTX_DISABLED);

    // global registers, address bits 1:0 ignored
    put("IRQ_MASK", REG_IRQ_MASK | 12'h2, rng.next32(), RESP_OKAY);
    read_check("IRQ_MASK", REG_IRQ_MASK | 12'h3);
    put("IRQ_MASK partial strobe", REG_IRQ_MASK, 32'h0, RESP_SLVERR, '1, 4'h1);
    read_check("IRQ_MASK partial strobe", REG_IRQ_MASK);
    put("COAL_COUNT", REG_COAL_COUNT, rng.next32(), RESP_OKAY, 32'hFF);
    put("COAL_COUNT partial strobe", REG_COAL_COUNT, 32'h5, RESP_SLVERR, '1, 4'hE);
    read_check("COAL_COUNT", REG_COAL_COUNT);
    put("COAL_TIMEOUT", REG_COAL_TIMEOUT, rng.next32(), RESP_OKAY, 32'hFFFF);
    read_check("COAL_TIMEOUT", REG_COAL_TIMEOUT);
    put("KEY_TIMEOUT", REG_KEY_TIMEOUT, rng.next32(), RESP_OKAY);
    read_check("KEY_TIMEOUT", REG_KEY_TIMEOUT);

    // unmapped offsets and contexts past NUM_CTX, which must not alias a context
    unmapped.push_back(ctx_addr(env.num_ctx - 1, 12'h2C));
    unmapped.push_back(ctx_addr(env.num_ctx, REG_SQ_BASE_HI));
    unmapped.push_back(ctx_addr(env.num_ctx, REG_SQ_TAIL));
    unmapped.push_back(ctx_addr(CtxMax, REG_SQ_BASE_HI));
    unmapped.push_back(ctx_addr(CtxMax, REG_CQ_HEAD));
    unmapped.push_back(ctx_addr(27, REG_SQ_TAIL));
    foreach (unmapped[i]) begin
      string name = $sformatf("unmapped %h", unmapped[i]);
      put(name, unmapped[i], rng.next32(), RESP_SLVERR);
      read_check(name, unmapped[i]);
      read_check(name, ctx_addr(0, unmapped[i][5:0]));
    end
    for (int unsigned c = 0; c < env.num_ctx; c++) begin
      foreach (config_offsets[i]) read_check("after unmapped writes", ctx_addr(c, config_offsets[i]));
      read_check("after unmapped writes", ctx_addr(c, REG_SQ_TAIL));
      read_check("after unmapped writes", ctx_addr(c, REG_CQ_HEAD));
      read_check("after unmapped writes", ctx_addr(c, REG_CTX_CTRL));
    end
    lite.expect_read(REG_IRQ_STATUS, 0);

    // debug window, strap low then high
    shadow[REG_DBG_CTRL] = 0;
    shadow[DbgSelect] = 0;
    put("DBG_CTRL strap low", REG_DBG_CTRL, 32'h1, RESP_SLVERR);
    read_check("DBG_CTRL strap low", REG_DBG_CTRL);
    put("DBG_SELECT strap low", DbgSelect, 32'h0000_0102, RESP_SLVERR);
    ctl.debug_en = 1'b1;
    cycles(4);
    lite.expect_read(REG_STATUS, 32'h7, 32'hF);
    debug_open = 1;
    read_check("DBG_SELECT strap high", DbgSelect);
    put("DBG_SELECT", DbgSelect, rng.next32(), RESP_OKAY, 32'hFF0F);
    read_check("DBG_SELECT", DbgSelect);
    put("DBG_CTRL halt", REG_DBG_CTRL, 32'h1, RESP_OKAY);
    read_check("DBG_CTRL halt", REG_DBG_CTRL);
    if (env.num_cores < CoresMax) put("DBG_CTRL past NUM_CORES", REG_DBG_CTRL, env.num_cores << 4 | 1, RESP_SLVERR);
    put("DBG_CTRL partial strobe", REG_DBG_CTRL, 32'h0, RESP_SLVERR, '1, 4'h1);
    read_check("DBG_CTRL kept", REG_DBG_CTRL);
    put("DBG_STATUS", REG_DBG_STATUS, 32'h0, RESP_SLVERR);
    put("DBG_DATA", DbgData, 32'h0, RESP_SLVERR);
    put("debug 0x810", 12'h810, 32'h1, RESP_SLVERR);
    put("DBG_CTRL release", REG_DBG_CTRL, 32'h0, RESP_OKAY);
    read_check("DBG_CTRL release", REG_DBG_CTRL);

    // contexts enabled, CTX_CTRL back to back
    put("COAL_COUNT 1", REG_COAL_COUNT, 1, RESP_OKAY);
    put("COAL_TIMEOUT 0", REG_COAL_TIMEOUT, 0, RESP_OKAY);
    put("IRQ_MASK errors", REG_IRQ_MASK, 32'hFFFF_0000, RESP_OKAY);
    for (int unsigned c = 0; c < env.num_ctx; c++) begin
      env.setup(c, 3, 3);
      shadow[ctx_addr(c, REG_SQ_BASE_LO)] = env.ctx[c].sq_base[31:0];
      shadow[ctx_addr(c, REG_SQ_BASE_HI)] = env.ctx[c].sq_base[63:32];
      shadow[ctx_addr(c, REG_CQ_BASE_LO)] = env.ctx[c].cq_base[31:0];
      shadow[ctx_addr(c, REG_CQ_BASE_HI)] = env.ctx[c].cq_base[63:32];
      shadow[ctx_addr(c, REG_RING_SIZE)]  = 32'h303;
      forget_pointers(c);
    end
    for (int unsigned round = 0; round < 2; round++)
      for (int unsigned c = 0; c < env.num_ctx; c++) begin
        bit [31:0] data;
        data = rng.next32() & 32'hFFFF_FFFD | 32'h1;
        if (round == 1) data = data & 32'hFFFF_FFFB;
        put_read($sformatf("ctx %0d CTX_CTRL", c), c, REG_CTX_CTRL, data, RESP_OKAY, 32'h0000_0F07);
      end

    // doorbells back to back, a refused one first
    for (int unsigned c = 0; c < env.num_ctx; c++)
      for (int unsigned i = 0; i < 2; i++) env.ctx[c].push(env.take("regs_order"));
    put_read("doorbell partial strobe", 0, REG_SQ_TAIL, env.ctx[0].tail, RESP_SLVERR, '1, 4'hE);
    env.ctx[0].expect_state(CTX_ACTIVE);
    lite.expect_read(REG_IRQ_STATUS, 0, 32'hFFFF_0000);
    for (int unsigned c = 0; c < env.num_ctx; c += 2) begin
      int unsigned next = c + 1 < env.num_ctx ? c + 1 : 0;
      int unsigned hold = 3 + rng.below(4);
      int unsigned w_delay = rng.below(6);
      put_pair($sformatf("doorbells of ctx %0d and %0d", c, next), ctx_addr(c, REG_SQ_TAIL),
               rng.next32() << 16 | env.ctx[c].tail, RESP_OKAY, 32'hFFFF, ctx_addr(next, REG_SQ_TAIL),
               rng.next32() << 16 | env.ctx[next].tail, RESP_OKAY, 32'hFFFF, hold, rng.below(3), w_delay, first,
               second);
      read_check("doorbell", ctx_addr(c, REG_SQ_TAIL));
      read_check("doorbell", ctx_addr(next, REG_SQ_TAIL));
      read_check("doorbell neighbour", ctx_addr(neighbour(next), REG_SQ_TAIL));
    end

    // completion heads back to back once every record is on the bus
    for (int unsigned c = 0; c < env.num_ctx; c++) begin
      longint unsigned start = slx_tb_cycle;
      do begin
        cycles(50);
        lite.read_ok(env.ctx[c].addr(REG_CQ_TAIL), value);
      end while (value[15:0] != 2 && slx_tb_cycle - start < 100000);
      if (value[15:0] != 2) slx_tb_error($sformatf("ctx %0d: CQ_TAIL %0d, expected 2", c, value[15:0]));
    end
    for (int unsigned c = 0; c < env.num_ctx; c += 2) begin
      int unsigned next = c + 1 < env.num_ctx ? c + 1 : 0;
      put_pair($sformatf("CQ_HEAD of ctx %0d and %0d", c, next), ctx_addr(c, REG_CQ_HEAD), rng.next32() << 16 | 2,
               RESP_OKAY, 32'hFFFF, ctx_addr(next, REG_CQ_HEAD), rng.next32() << 16 | 2, RESP_OKAY, 32'hFFFF,
               3 + rng.below(4), rng.below(6), rng.below(3), first, second);
      read_check("CQ_HEAD", ctx_addr(c, REG_CQ_HEAD));
      read_check("CQ_HEAD", ctx_addr(next, REG_CQ_HEAD));
      read_check("CQ_HEAD neighbour", ctx_addr(neighbour(next), REG_CQ_HEAD));
    end
    for (int unsigned c = 0; c < env.num_ctx; c++) env.ctx[c].consume();

    // refused CQ_HEAD with a write to another context offered behind it
    put("clear all", REG_IRQ_STATUS, 32'hFFFF_FFFF, RESP_OKAY, '0);
    if (other != 0) env.ctx[other].push(env.take("behind a refused CQ_HEAD"));
    put_pair("refused CQ_HEAD, then another context", ctx_addr(0, REG_CQ_HEAD), 2 * env.ctx[0].cq_size(), RESP_SLVERR,
             '1, ctx_addr(1, REG_SQ_TAIL), env.ctx[other].tail, other != 0 ? RESP_OKAY : RESP_SLVERR, 32'hFFFF, 4, 0, 2,
             first, second);
    read_check("refused CQ_HEAD", ctx_addr(0, REG_CQ_HEAD));
    read_check("write behind a refused CQ_HEAD", ctx_addr(1, REG_SQ_TAIL));
    env.ctx[0].expect_state(CTX_ERROR);
    if (other != 0) env.ctx[other].expect_state(CTX_ACTIVE);
    lite.expect_read(REG_IRQ_STATUS, 32'h1 << 16, 32'hFFFF_0000);
    recover(0, "refused CQ_HEAD");
    forget_pointers(0);
    if (other != 0) race_drain(other);

    // refused doorbell with the clear of its error bit offered behind it
    put_pair("refused SQ_TAIL, then its error bit cleared", ctx_addr(other, REG_SQ_TAIL), 2 * env.ctx[other].sq_size(),
             RESP_SLVERR, '1, REG_IRQ_STATUS, 32'h1 << (16 + other), RESP_OKAY, '0, 0, 0, 1, first, second);
    read_check("refused SQ_TAIL", ctx_addr(other, REG_SQ_TAIL));
    env.ctx[other].expect_state(CTX_ERROR);
    // The refusal sets the error bit three edges after its acceptance and the
    // clear takes effect one edge after its own, so only a clear taken by
    // first + 2 leaves the bit set.
    read_now(REG_IRQ_STATUS, value, resp);
    if (value[16+other] != (second <= first + 2))
      slx_tb_error($sformatf("refused SQ_TAIL at %0d, clear at %0d: error bit %0d", first, second, value[16+other]));
    restart(other);

    // IRQ_STATUS clear with AW ahead of W against a record
    put("IRQ_MASK 0", REG_IRQ_MASK, 0, RESP_OKAY);
    mem.b_gap = 0;
    foreach (clear_offsets[i]) clear_trial(0, clear_offsets[i]);
    mem.b_gap = 20;

    // lock set while a CTX_CTRL write waits behind its response
    put_pair("CTX_CTRL weight behind the lock", REG_CTRL, 32'h1, RESP_OKAY, '0, ctx_addr(0, REG_CTX_CTRL),
             shadow[ctx_addr(0, REG_CTX_CTRL)] ^ 32'h0000_0300, RESP_SLVERR, '1, 5, 0, 3, first, second);
    read_check("CTX_CTRL behind the lock", ctx_addr(0, REG_CTX_CTRL));
    lite.expect_read(REG_STATUS, 32'hD, 32'hF);
    debug_open = 0;
    put("DBG_SELECT locked", DbgSelect, 32'h1, RESP_SLVERR);
    read_check("DBG_SELECT locked", DbgSelect);
    put_read("CTX_CTRL unchanged under lock", 0, REG_CTX_CTRL, shadow[ctx_addr(0, REG_CTX_CTRL)] | 32'hF000_0000,
             RESP_OKAY, 32'h0000_0F07);
    ctl.debug_en = 1'b0;

    slx_tb_note($sformatf("regs_order: %0d raw writes checked", written));
    env.consumer_on = 1;
    for (int unsigned c = 0; c < env.num_ctx; c++) env.submit(c, env.take("after the lock"));
    env.finish();
  endtask

endclass
