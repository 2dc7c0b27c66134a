// AXI4 memory slave with latency, stalls, error injection, rule checks and an access log

// Called by the memory on every accepted write address, before the burst's data.
virtual class slx_tb_mem_watch;
  pure virtual function void write_addr(bit [63:0] addr, int unsigned beats);
endclass

class slx_tb_mem;

  typedef struct {
    bit write;
    bit [63:0] low;
    bit [63:0] high;  // exclusive
    bit [1:0] resp;
    int hits;  // responses left to corrupt, negative for no limit
  } error_rule_t;

  typedef struct {
    bit [63:0]   low;
    bit [63:0]   high;
    int unsigned extra;
  } slow_rule_t;

  typedef struct {
    bit [63:0] addr;
    int unsigned beats;
    longint unsigned due;
    bit [1:0] resp;
    longint unsigned start;  // edge from which its latency counts
    longint unsigned accepted;  // edge of the address handshake
  } burst_t;

  typedef struct {
    bit [63:0] low;
    bit [63:0] high;  // exclusive
    longint unsigned record;  // edge closing the first cycle of the record's AW
    string owner;
  } closed_t;

  typedef struct {
    bit [127:0] data;
    bit [15:0] strb;
    bit last;
  } beat_t;

  virtual slx_tb_axi_if vif;
  slx_tb_rng rng;
  slx_tb_mem_watch watch;

  // STORAGE
  bit [7:0] bytes[bit [63:0]];

  // BEHAVIOUR
  int unsigned latency_min = 150;
  int unsigned latency_max = 300;
  int unsigned aw_stall = 20;  // percent of cycles with ready low or valid held back
  int unsigned w_stall = 20;
  int unsigned ar_stall = 20;
  int unsigned r_gap = 20;
  int unsigned b_gap = 20;
  int unsigned read_extra;  // cycles added to the latency of every read burst
  error_rule_t errors[$];
  slow_rule_t slow[$];
  bit [63:0] b_hold_low;  // write responses in [low, high) wait for b_release
  bit [63:0] b_hold_high;
  longint unsigned b_release;

  // LOG
  slx_tb_access_t log[$];
  int unsigned reads_open;
  int unsigned writes_open;
  int unsigned worst_latency;  // longest burst latency since reset, as the abort bound counts it
  int unsigned worst_write;  // longest write burst latency since reset

  // OPERAND BUFFERS OF RECORDED JOBS
  closed_t closed[$];
  int unsigned closed_checks;  // records checked against their reads

  // IN FLIGHT
  burst_t read_q[$];
  int unsigned read_beat;
  burst_t aw_q[$];
  beat_t w_q[$];
  int unsigned w_bursts;  // complete W bursts in w_q
  int unsigned w_started;  // W bursts begun, complete or not
  int unsigned aw_count;
  burst_t b_q[$];
  bit r_driven;
  bit b_driven;
  longint unsigned aw_rise;
  longint unsigned ar_rise;
  longint unsigned w_rise;
  longint unsigned w_starts[$];  // first W beat presented, per burst begun

  // protocol state of the previous edge
  bit aw_held;
  bit ar_held;
  bit w_held;
  axi_addr_t aw_last;
  axi_addr_t ar_last;
  axi_w_t w_last;

  function new(virtual slx_tb_axi_if vif, int unsigned seed);
    this.vif = vif;
    rng = new(seed);
  endfunction

  // CONFIGURATION
  function void set_latency(int unsigned low, int unsigned high);
    latency_min = low;
    latency_max = high;
  endfunction

  function void set_stalls(int unsigned percent);
    aw_stall = percent;
    w_stall = percent;
    ar_stall = percent;
    r_gap = percent;
    b_gap = percent;
  endfunction

  function void add_error(bit write, bit [63:0] low, bit [63:0] high, bit [1:0] resp, int hits = -1);
    errors.push_back('{write, low, high, resp, hits});
  endfunction

  function void add_slow(bit [63:0] low, bit [63:0] high, int unsigned extra);
    slow.push_back('{low, high, extra});
  endfunction

  // BYTE ACCESS
  function bit [7:0] peek(bit [63:0] addr);
    if (bytes.exists(addr)) return bytes[addr];
    return addr[7:0] ^ addr[15:8] ^ 8'h5A;
  endfunction

  function void poke(bit [63:0] addr, bit [7:0] value);
    bytes[addr] = value;
  endfunction

  function void poke_value(bit [63:0] addr, slx_tb_big_t value, int unsigned count);
    for (int unsigned i = 0; i < count; i++) bytes[addr+i] = value[8*i+:8];
  endfunction

  function slx_tb_big_t peek_value(bit [63:0] addr, int unsigned count);
    slx_tb_big_t value = '0;
    for (int unsigned i = 0; i < count; i++) value[8*i+:8] = peek(addr + i);
    return value;
  endfunction

  function void fill(bit [63:0] addr, int unsigned count, bit [7:0] value);
    for (int unsigned i = 0; i < count; i++) bytes[addr+i] = value;
  endfunction

  // QUERIES
  function bit touched(bit [63:0] low, int unsigned count, int unsigned from = 0);
    for (int unsigned i = from; i < log.size(); i++) begin
      if (log[i].kind inside {ACC_AR, ACC_AW} && log[i].addr < low + count && low < log[i].addr + 16 * log[i].beats)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function bit write_pending(bit [63:0] low, int unsigned count);
    foreach (aw_q[i]) if (aw_q[i].addr < low + count && low < aw_q[i].addr + 16 * aw_q[i].beats) return 1'b1;
    foreach (b_q[i]) if (b_q[i].addr < low + count && low < b_q[i].addr + 16 * b_q[i].beats) return 1'b1;
    return 1'b0;
  endfunction

  function bit b_held();
    return b_q.size() != 0 && b_q[0].addr >= b_hold_low && b_q[0].addr < b_hold_high && slx_tb_cycle < b_release;
  endfunction

  function bit idle();
    return read_q.size() == 0 && aw_q.size() == 0 && b_q.size() == 0 && w_q.size() == 0;
  endfunction

  // RULES
  function bit [1:0] response(bit write, bit [63:0] addr, int unsigned beats);
    foreach (errors[i]) begin
      if (errors[i].write == write && errors[i].hits != 0 &&
          addr < errors[i].high && errors[i].low < addr + 16 * beats) begin
        if (errors[i].hits > 0) errors[i].hits--;
        return errors[i].resp;
      end
    end
    return RESP_OKAY;
  endfunction

  function longint unsigned due(bit write, bit [63:0] addr, int unsigned beats);
    longint unsigned delay = latency_min + rng.below(latency_max - latency_min + 1);
    if (!write) delay += read_extra;
    foreach (slow[i]) if (addr < slow[i].high && slow[i].low < addr + 16 * beats) delay += slow[i].extra;
    return slx_tb_cycle + delay;
  endfunction

  function void check_burst(string channel, axi_addr_t request);
    bit [63:0] last = request.addr + 16 * (request.len + 1) - 1;
    if (request.id != 0) slx_tb_error($sformatf("%s id %0d, not 0", channel, request.id));
    if (request.burst != 2'b01) slx_tb_error($sformatf("%s burst type %0d, not INCR", channel, request.burst));
    if (request.size != 3'd4) slx_tb_error($sformatf("%s size %0d, not 4", channel, request.size));
    if (request.len > 15) slx_tb_error($sformatf("%s %0d beats, above 16", channel, request.len + 1));
    if (request.addr[3:0] != 0) slx_tb_error($sformatf("%s address %h not 16-byte aligned", channel, request.addr));
    if (request.addr[63:12] != last[63:12])
      slx_tb_error($sformatf("%s %h+%0d beats crosses 4 KiB", channel, request.addr, request.len + 1));
    if (request.cache != 4'b0011) slx_tb_error($sformatf("%s cache %b, not 0011", channel, request.cache));
    if (request.prot != 3'b000) slx_tb_error($sformatf("%s prot %b, not 000", channel, request.prot));
  endfunction

  function void note(slx_tb_access_e kind, bit [63:0] addr, int unsigned beats, bit [1:0] resp);
    log.push_back('{slx_tb_cycle, kind, addr, beats, resp});
  endfunction

  // READS BEHIND A RECORD
  // Software takes a job's operand buffers back when it sees the record, so
  // every read of them must be answered before the record's AW is presented,
  // and none may be accepted after it. The testbench never places the buffers
  // of two jobs in flight on the same bytes, and a buffer placed again for a
  // new job is opened again when that job is submitted.
  function void close_reads(bit [63:0] low, bit [63:0] high, string owner);
    string late = "";
    closed_checks++;
    foreach (read_q[i])
    if (late == "" && read_q[i].addr < high && low < read_q[i].addr + 16 * read_q[i].beats)
      late = $sformatf(
          "the read of %h accepted at %0d has not had its last R beat", read_q[i].addr, read_q[i].accepted
      );
    for (int i = log.size() - 1; i >= 0 && log[i].cycle >= aw_rise; i--)
    if (log[i].kind inside {ACC_AR, ACC_R} && log[i].addr < high && low < log[i].addr + 16 * log[i].beats)
      late = $sformatf(
          "%s of %h at %0d is not before it", log[i].kind == ACC_AR ? "AR" : "an R beat", log[i].addr, log[i].cycle
      );
    if (late != "") slx_tb_error($sformatf("%s: record presented on AW at %0d, but %s", owner, aw_rise, late));
    closed.push_back('{low, high, aw_rise, owner});
  endfunction

  function void open_reads(bit [63:0] low, bit [63:0] high);
    for (int i = closed.size() - 1; i >= 0; i--) if (closed[i].low < high && low < closed[i].high) closed.delete(i);
  endfunction

  function void check_closed(bit [63:0] addr, int unsigned beats);
    foreach (closed[i])
    if (addr < closed[i].high && closed[i].low < addr + 16 * beats)
      slx_tb_error($sformatf(
                   "%s: AR of %h accepted at %0d, after the record presented on AW at %0d",
                   closed[i].owner,
                   addr,
                   slx_tb_cycle,
                   closed[i].record
                   ));
  endfunction

  // RESET
  function void clear();
    read_q.delete();
    aw_q.delete();
    w_q.delete();
    b_q.delete();
    read_beat = 0;
    w_bursts = 0;
    w_started = 0;
    aw_count = 0;
    reads_open = 0;
    writes_open = 0;
    r_driven = 0;
    b_driven = 0;
    aw_held = 0;
    ar_held = 0;
    w_held = 0;
    w_starts.delete();
    worst_latency = 0;
    worst_write   = 0;
  endfunction

  function void drive_idle();
    vif.awready = 1'b0;
    vif.wready  = 1'b0;
    vif.arready = 1'b0;
    vif.rvalid  = 1'b0;
    vif.bvalid  = 1'b0;
    vif.rid     = '0;
    vif.bid     = '0;
    vif.rresp   = '0;
    vif.bresp   = '0;
    vif.rlast   = 1'b0;
    vif.rdata   = '0;
  endfunction

  // EDGE PROCESSING
  function void sample ();
    // stability of held requests
    if (aw_held && (!vif.aw_valid_q || vif.aw_q != aw_last)) slx_tb_error("AW changed or dropped before AWREADY");
    if (ar_held && (!vif.ar_valid_q || vif.ar_q != ar_last)) slx_tb_error("AR changed or dropped before ARREADY");
    if (w_held && (!vif.w_valid_q || vif.w_q != w_last)) slx_tb_error("W changed or dropped before WREADY");
    if (vif.aw_valid_q && !aw_held) aw_rise = slx_tb_cycle;
    if (vif.ar_valid_q && !ar_held) ar_rise = slx_tb_cycle;
    if (vif.w_valid_q && !w_held && (w_q.size() == 0 || w_q[$].last)) w_rise = slx_tb_cycle;
    aw_held = vif.aw_valid_q && !vif.aw_ready_q;
    ar_held = vif.ar_valid_q && !vif.ar_ready_q;
    w_held  = vif.w_valid_q && !vif.w_ready_q;
    aw_last = vif.aw_q;
    ar_last = vif.ar_q;
    w_last  = vif.w_q;

    // write address
    if (vif.aw_valid_q && vif.aw_ready_q) begin
      check_burst("AW", vif.aw_q);
      aw_q.push_back('{vif.aw_q.addr, vif.aw_q.len + 1, 0, RESP_OKAY, aw_rise, slx_tb_cycle});
      aw_count++;
      writes_open++;
      if (writes_open > MaxOutstanding) slx_tb_error($sformatf("%0d write bursts outstanding", writes_open));
      note(ACC_AW, vif.aw_q.addr, vif.aw_q.len + 1, RESP_OKAY);
      if (watch != null) watch.write_addr(vif.aw_q.addr, vif.aw_q.len + 1);
    end

    // write data
    if (vif.w_valid_q && vif.w_ready_q) begin
      if (w_q.size() == 0 || w_q[$].last) begin
        w_starts.push_back(w_rise);
        w_started++;
        if (w_started > aw_count + 1) slx_tb_error("W runs ahead of AW by more than one burst");
      end
      w_q.push_back('{vif.w_q.data, vif.w_q.strb, vif.w_q.last});
      if (vif.w_q.strb != '1) slx_tb_error($sformatf("write strobes %h, not all ones", vif.w_q.strb));
      if (vif.w_q.last) w_bursts++;
    end

    // pair bursts with their data
    while (aw_q.size() != 0 && w_bursts != 0) begin
      burst_t burst = aw_q.pop_front();
      int unsigned count = 0;
      beat_t beats[$];
      do begin
        beats.push_back(w_q.pop_front());
        count++;
      end while (!beats[$].last);
      w_bursts--;
      w_started--;
      aw_count--;
      if (w_starts.size() != 0) begin
        longint unsigned first_beat = w_starts.pop_front();
        if (first_beat > burst.start) burst.start = first_beat;
      end
      if (count != burst.beats)
        slx_tb_error($sformatf("write burst at %h has %0d beats, AWLEN says %0d", burst.addr, count, burst.beats));
      burst.resp = response(1'b1, burst.addr, burst.beats);
      if (burst.resp == RESP_OKAY)
        foreach (beats[i]) for (int unsigned j = 0; j < 16; j++) bytes[burst.addr+16*i+j] = beats[i].data[8*j+:8];
      for (int unsigned i = 0; i < count; i++) note(ACC_W, burst.addr + 16 * i, 1, RESP_OKAY);
      burst.due = due(1'b1, burst.addr, burst.beats);
      b_q.push_back(burst);
    end

    // write response
    if (vif.b_fire_q) begin
      burst_t burst = b_q.pop_front();
      note(ACC_B, burst.addr, burst.beats, burst.resp);
      if (slx_tb_cycle - burst.start > worst_latency) worst_latency = slx_tb_cycle - burst.start;
      if (slx_tb_cycle - burst.start > worst_write) worst_write = slx_tb_cycle - burst.start;
      writes_open--;
      b_driven = 0;
    end

    // read address
    if (vif.ar_valid_q && vif.ar_ready_q) begin
      check_burst("AR", vif.ar_q);
      read_q.push_back('{vif.ar_q.addr, vif.ar_q.len + 1, due(1'b0, vif.ar_q.addr, vif.ar_q.len + 1), RESP_OKAY,
                       ar_rise, slx_tb_cycle});
      reads_open++;
      check_closed(vif.ar_q.addr, vif.ar_q.len + 1);
      if (reads_open > MaxOutstanding) slx_tb_error($sformatf("%0d read bursts outstanding", reads_open));
      note(ACC_AR, vif.ar_q.addr, vif.ar_q.len + 1, RESP_OKAY);
    end

    // read data
    if (vif.r_fire_q) begin
      note(ACC_R, read_q[0].addr + 16 * read_beat, 1, vif.rresp);
      r_driven = 0;
      read_beat++;
      if (read_beat == read_q[0].beats) begin
        if (slx_tb_cycle - read_q[0].start > worst_latency) worst_latency = slx_tb_cycle - read_q[0].start;
        void'(read_q.pop_front());
        read_beat = 0;
        reads_open--;
      end
    end
  endfunction

  function void drive();
    vif.awready = !rng.chance(aw_stall);
    vif.wready  = !rng.chance(w_stall);
    vif.arready = !rng.chance(ar_stall);

    if (!r_driven && read_q.size() != 0 && read_q[0].due <= slx_tb_cycle && !rng.chance(r_gap)) begin
      bit [63:0] addr = read_q[0].addr + 16 * read_beat;
      for (int unsigned j = 0; j < 16; j++) vif.rdata[8*j+:8] = peek(addr + j);
      vif.rresp = response(1'b0, addr, 1);
      vif.rlast = read_beat + 1 == read_q[0].beats;
      vif.rid   = '0;
      r_driven  = 1;
    end
    vif.rvalid = r_driven;

    if (!b_driven && b_q.size() != 0 && b_q[0].due <= slx_tb_cycle && !b_held() && !rng.chance(b_gap)) begin
      vif.bresp = b_q[0].resp;
      vif.bid   = '0;
      b_driven  = 1;
    end
    vif.bvalid = b_driven;
  endfunction

  task run();
    drive_idle();
    forever begin
      @(negedge vif.clk);
      if (!vif.rst_n || !vif.rst_q) begin
        clear();
        drive_idle();
      end else begin
        sample ();
        drive();
      end
      vif.worst_latency = worst_latency;
    end
  endtask

endclass
