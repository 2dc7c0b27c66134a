// AXI4 memory slave model with random latency, stalls, error injection and protocol checks.
module tb_axi_mem (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  slx_axi_pkg::axi_req_t req_i,
    output slx_axi_pkg::axi_rsp_t rsp_o
);

  import slx_axi_pkg::*;
  import tb_util_pkg::*;

  // SETTINGS, changed by the testbench
  int unsigned latency_min = 5;
  int unsigned latency_max = 60;
  int unsigned stall_percent = 30;  // each ready and each response valid
  bit [1:0] error_map[longint unsigned];  // beat address to SLVERR or DECERR

  // CONTENTS
  logic [DataBits-1:0] memory[longint unsigned];

  // Unwritten beats read as a pattern of their address.
  function automatic logic [DataBits-1:0] pattern(input longint unsigned beat);
    return {
      beat[31:0] ^ 32'hA5A5_0000,
      ~beat[31:0],
      beat[31:0] * 32'h9E37_79B9,
      32'h1234_0000 | 32'(beat[15:0])
    };
  endfunction

  function automatic logic [DataBits-1:0] read_beat(input longint unsigned beat);
    return memory.exists(beat) ? memory[beat] : pattern(beat);
  endfunction

  // LOG OF COMPLETED WRITES
  typedef struct {
    longint unsigned addr;
    int unsigned beats;
    longint unsigned aw_cycle;
    longint unsigned b_cycle;
    axi_resp_e resp;
  } write_log_t;

  write_log_t write_log[$];

  // STATISTICS AND ERRORS
  int unsigned protocol_errors = 0;
  int unsigned max_reads = 0;
  int unsigned max_writes = 0;
  longint unsigned cycle = 0;

  function automatic void protocol(input bit ok, input string what);
    if (!ok) begin
      protocol_errors++;
      if (protocol_errors <= 10) $display("AXI PROTOCOL at %0t: %s", $time, what);
    end
  endfunction

  function automatic void check_address(input axi_addr_t a, input string channel);
    protocol(a.id == '0, {channel, " id not zero"});
    protocol(a.size == 3'd4, {channel, " size not 16 bytes"});
    protocol(a.burst == 2'b01, {channel, " burst not INCR"});
    protocol(a.cache == 4'b0011 && a.prot == 3'b000, {channel, " cache or prot"});
    protocol(a.addr[3:0] == '0, {channel, " address not aligned"});
    protocol(32'(a.len) < MaxBurst, {channel, " burst longer than 16 beats"});
    protocol((a.addr[11:0] + (longint'(a.len) + 1) * 16) <= 4096, {channel, " burst crosses 4 KiB"
             });
  endfunction

  // QUEUES
  typedef struct {
    axi_addr_t a;
    longint unsigned due;
  } burst_t;

  typedef struct {
    logic [DataBits-1:0] data;
    logic last;
  } wbeat_t;

  typedef struct {
    axi_resp_e resp;
    longint unsigned due;
    int unsigned log_index;
  } bresp_t;

  burst_t reads[$];
  burst_t writes[$];
  wbeat_t wbeats[$];
  bresp_t bresps[$];
  int unsigned r_beat;
  int unsigned reads_open;
  int unsigned writes_open;
  int signed w_ahead;  // W bursts started minus AW bursts accepted
  bit w_in_burst;
  int unsigned w_burst_beats;  // beats of the W burst being received
  bit first_cycle;

  // previous cycle, for the stability checks
  bit ar_wait;
  axi_addr_t ar_last;
  bit aw_wait;
  axi_addr_t aw_last;
  bit w_wait;
  axi_w_t w_last;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_o <= '0;
      reads.delete();
      writes.delete();
      wbeats.delete();
      bresps.delete();
      r_beat = 0;
      reads_open = 0;
      writes_open = 0;
      w_ahead = 0;
      w_in_burst = 0;
      w_burst_beats = 0;
      ar_wait = 0;
      aw_wait = 0;
      w_wait = 0;
      first_cycle = 1;
    end else begin
      cycle++;

      // master must be quiet in the first cycle after reset
      if (first_cycle) begin
        protocol(
            !req_i.ar_valid && !req_i.aw_valid && !req_i.w_valid && !req_i.r_ready &&
                     !req_i.b_ready,
            "master active in the first cycle after reset");
      end else begin
        protocol(req_i.r_ready && req_i.b_ready, "RREADY or BREADY low outside reset");
      end
      first_cycle = 0;

      // stability of waiting requests
      if (ar_wait) protocol(req_i.ar_valid && req_i.ar == ar_last, "AR changed before ready");
      if (aw_wait) protocol(req_i.aw_valid && req_i.aw == aw_last, "AW changed before ready");
      if (w_wait) protocol(req_i.w_valid && req_i.w == w_last, "W changed before ready");
      ar_wait = req_i.ar_valid && !rsp_o.ar_ready;
      ar_last = req_i.ar;
      aw_wait = req_i.aw_valid && !rsp_o.aw_ready;
      aw_last = req_i.aw;
      w_wait  = req_i.w_valid && !rsp_o.w_ready;
      w_last  = req_i.w;

      // AR
      if (req_i.ar_valid && rsp_o.ar_ready) begin
        check_address(req_i.ar, "AR");
        reads.push_back('{a: req_i.ar, due: cycle + range(latency_min, latency_max)});
        reads_open++;
        if (reads_open > max_reads) max_reads = reads_open;
        protocol(reads_open <= MaxOutstanding, "more than eight reads outstanding");
      end

      // R
      if (rsp_o.r_valid && req_i.r_ready) begin
        if (rsp_o.r.last) begin
          void'(reads.pop_front());
          reads_open--;
          r_beat = 0;
        end else begin
          r_beat++;
        end
      end

      // AW
      if (req_i.aw_valid && rsp_o.aw_ready) begin
        check_address(req_i.aw, "AW");
        writes.push_back('{a: req_i.aw, due: cycle});
        writes_open++;
        w_ahead--;
        if (writes_open > max_writes) max_writes = writes_open;
        protocol(writes_open <= MaxOutstanding, "more than eight writes outstanding");
      end

      // W
      if (req_i.w_valid && rsp_o.w_ready) begin
        protocol(req_i.w.strb == '1, "write strobes not all set");
        if (!w_in_burst) begin
          w_ahead++;
          protocol(w_ahead <= 1, "W ahead of AW by more than one burst");
        end
        w_in_burst = !req_i.w.last;
        wbeats.push_back('{data: req_i.w.data, last: req_i.w.last});
      end

      // complete a write once its address and all its beats are in
      if (writes.size() > 0 && wbeats.size() > 0) begin
        int unsigned beats;
        int unsigned have;
        beats = int'(writes[0].a.len) + 1;
        have  = 0;
        for (int unsigned i = 0; i < wbeats.size() && have == 0; i++) begin
          if (wbeats[i].last) have = i + 1;
        end
        if (have != 0) begin
          longint unsigned base;
          axi_resp_e resp;
          protocol(have == beats, "WLAST does not match AWLEN");
          base = writes[0].a.addr >> 4;
          resp = RESP_OKAY;
          for (int unsigned i = 0; i < have; i++) begin
            if (error_map.exists(base + i)) resp = axi_resp_e'(error_map[base+i]);
            else memory[base+i] = wbeats[i].data;
          end
          for (int unsigned i = 0; i < have; i++) void'(wbeats.pop_front());
          write_log.push_back('{addr: writes[0].a.addr, beats: beats, aw_cycle: writes[0].due,
                              b_cycle: 0, resp: resp});
          bresps.push_back('{resp: resp, due: cycle + range(latency_min, latency_max),
                           log_index: write_log.size() - 1});
          void'(writes.pop_front());
        end
      end

      // B
      if (rsp_o.b_valid && req_i.b_ready) begin
        write_log[bresps[0].log_index].b_cycle = cycle;
        void'(bresps.pop_front());
        writes_open--;
      end

      // DRIVE
      rsp_o.ar_ready <= !chance(stall_percent);
      rsp_o.aw_ready <= !chance(stall_percent);
      rsp_o.w_ready  <= !chance(stall_percent);

      if (reads.size() > 0 && reads[0].due <= cycle && !chance(stall_percent)) begin
        longint unsigned beat;
        beat = (reads[0].a.addr >> 4) + r_beat;
        rsp_o.r_valid <= 1'b1;
        rsp_o.r.id <= '0;
        rsp_o.r.data <= read_beat(beat);
        rsp_o.r.resp <= error_map.exists(beat) ? axi_resp_e'(error_map[beat]) : RESP_OKAY;
        rsp_o.r.last <= (r_beat == int'(reads[0].a.len));
      end else begin
        rsp_o.r_valid <= 1'b0;
        rsp_o.r <= 'x;
      end

      if (bresps.size() > 0 && bresps[0].due <= cycle && !chance(stall_percent)) begin
        rsp_o.b_valid <= 1'b1;
        rsp_o.b.id <= '0;
        rsp_o.b.resp <= bresps[0].resp;
      end else begin
        rsp_o.b_valid <= 1'b0;
        rsp_o.b <= 'x;
      end
    end
  end

endmodule
