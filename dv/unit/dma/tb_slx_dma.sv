// Random multi-client reads and writes through slx_dma against the AXI memory model.
module tb_slx_dma;

  import slx_axi_pkg::*;
  import tb_util_pkg::*;

  parameter int unsigned NUM_CORES = 4;
  localparam int unsigned NR = 1 + NUM_CORES;
  localparam longint unsigned ReadBase = 64'h0000_0001_0000_0000;
  localparam longint unsigned WriteBase = 64'h0000_0002_0000_0000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  // The reset falls after time zero, so the asynchronous resets see an edge.
  initial #1 rst_n = 1'b0;

  always #5 clk = !clk;

  // DUT
  axi_req_t axi_req;
  axi_rsp_t axi_rsp;
  logic [NR-1:0] rd_req_valid;
  dma_rd_req_t [NR-1:0] rd_req;
  logic [NR-1:0] rd_req_ready;
  logic rd_beat_valid;
  dma_rd_beat_t rd_beat;
  logic wr_req_valid;
  dma_wr_req_t wr_req;
  logic wr_req_ready;
  logic wr_data_valid;
  logic [DataBits-1:0] wr_data;
  logic wr_data_ready;
  logic wr_done_valid;
  dma_wr_done_t wr_done;

  slx_dma #(
      .NUM_CORES(NUM_CORES)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .axi_req_o      (axi_req),
      .axi_rsp_i      (axi_rsp),
      .rd_req_valid_i (rd_req_valid),
      .rd_req_i       (rd_req),
      .rd_req_ready_o (rd_req_ready),
      .rd_beat_valid_o(rd_beat_valid),
      .rd_beat_o      (rd_beat),
      .wr_req_valid_i (wr_req_valid),
      .wr_req_i       (wr_req),
      .wr_req_ready_o (wr_req_ready),
      .wr_data_valid_i(wr_data_valid),
      .wr_data_i      (wr_data),
      .wr_data_ready_o(wr_data_ready),
      .wr_done_valid_o(wr_done_valid),
      .wr_done_o      (wr_done)
  );

  tb_axi_mem u_mem (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_i (axi_req),
      .rsp_o (axi_rsp)
  );

  // STIMULUS CONTROL
  bit traffic_on = 0;
  int unsigned reads_left[NR];
  int unsigned writes_left;

  // READ CLIENTS
  typedef struct {
    dma_rd_req_t req;
    int unsigned next_beat;
  } read_open_t;

  read_open_t read_open[NR][$];
  longint unsigned read_cursor[NR];
  int unsigned read_done = 0;
  int unsigned read_gap[NR];

  function automatic dma_rd_req_t make_read(input int unsigned client);
    dma_rd_req_t r;
    longint unsigned page;
    page = longint'(range(0, 255));
    r.client = ClientBits'(client);
    r.tag = ClientTagBits'(range(0, 255));
    // start close to a page end often, so most requests cross 4 KiB
    if (chance(60)) r.addr = ReadBase + page * 4096 + 4096 - 16 * longint'(range(1, 24));
    else r.addr = ReadBase + page * 4096 + 16 * longint'(range(0, 255));
    if (chance(10)) r.beats = XferBeatsBits'(range(100, 400));
    else r.beats = XferBeatsBits'(range(1, 40));
    return r;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_req_valid <= '0;
      for (int unsigned c = 0; c < NR; c++) begin
        read_open[c].delete();
        read_gap[c] = 0;
      end
    end else begin
      for (int unsigned c = 0; c < NR; c++) begin
        if (rd_req_valid[c] && rd_req_ready[c]) begin
          read_open[c].push_back('{req: rd_req[c], next_beat: 0});
          rd_req_valid[c] <= 1'b0;
          reads_left[c]--;
          read_gap[c] = chance(10) ? range(100, 400) : range(0, 30);
        end else if (!rd_req_valid[c] && traffic_on && reads_left[c] > 0 &&
                     read_open[c].size() < 4) begin
          if (read_gap[c] > 0) begin
            read_gap[c]--;
          end else begin
            rd_req_valid[c] <= 1'b1;
            rd_req[c] <= make_read(c);
          end
        end
      end
    end
  end

  // READ BEAT CHECKS
  always @(posedge clk) begin
    if (rst_n && rd_beat_valid) begin
      int unsigned c;
      c = int'(rd_beat.client);
      if (c >= NR || read_open[c].size() == 0) begin
        check(0, $sformatf("read beat for client %0d with no open request", c));
      end else begin
        read_open_t o;
        longint unsigned beat_addr;
        bit expect_error;
        o = read_open[c][0];
        beat_addr = (o.req.addr >> 4) + o.next_beat;
        expect_error = u_mem.error_map.exists(beat_addr);
        check(rd_beat.tag == o.req.tag, $sformatf(
              "client %0d tag %0h, expected %0h", c, rd_beat.tag, o.req.tag));
        check(32'(rd_beat.beat) == o.next_beat, $sformatf(
              "client %0d beat index %0d, expected %0d", c, rd_beat.beat, o.next_beat));
        check(rd_beat.error == expect_error, $sformatf(
              "client %0d beat %0d error %0b", c, o.next_beat, rd_beat.error));
        if (!expect_error) begin
          check(rd_beat.data == u_mem.pattern(beat_addr), $sformatf(
                "client %0d beat %0d data mismatch at %0h", c, o.next_beat, beat_addr << 4));
        end
        check(rd_beat.last == (o.next_beat + 1 == 32'(o.req.beats)), $sformatf(
              "client %0d beat %0d last flag", c, o.next_beat));
        if (o.next_beat + 1 == 32'(o.req.beats)) begin
          void'(read_open[c].pop_front());
          read_done++;
        end else begin
          read_open[c][0].next_beat++;
        end
      end
    end
  end

  // WRITE CLIENT
  typedef struct {
    dma_wr_req_t req;
    logic [DataBits-1:0] data[$];
  } write_open_t;

  write_open_t write_open[$];  // accepted, not yet done
  int unsigned data_request;  // index in write_open of the request being streamed
  int unsigned data_beat;
  longint unsigned write_cursor = WriteBase;
  int unsigned write_done = 0;
  int unsigned write_errors_seen = 0;
  int unsigned write_gap = 0;
  logic [ClientTagBits-1:0] write_tag = '0;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_req_valid  <= 1'b0;
      wr_data_valid <= 1'b0;
      write_open.delete();
      data_request = 0;
      data_beat = 0;
    end else begin
      // requests
      if (wr_req_valid && wr_req_ready) begin
        write_open_t o;
        o.req = wr_req;
        for (int unsigned i = 0; i < 32'(wr_req.beats); i++) o.data.push_back({rand64(), rand64()});
        write_open.push_back(o);
        wr_req_valid <= 1'b0;
        writes_left--;
        // a long gap now and then lets the write engine run empty
        write_gap = chance(15) ? range(100, 300) : range(0, 20);
      end else if (!wr_req_valid && traffic_on && writes_left > 0 && write_open.size() < 12) begin
        if (write_gap > 0) begin
          write_gap--;
        end else begin
          dma_wr_req_t r;
          int unsigned beats;
          beats = chance(10) ? range(40, 120) : range(1, 40);
          // leave a gap and sometimes jump to just before a page end
          write_cursor += 16 * longint'(range(0, 8));
          if (chance(40)) begin
            write_cursor = ((write_cursor >> 12) + 2) * 4096 - 16 * longint'(range(1, 20));
          end
          r.tag   = write_tag;
          r.addr  = write_cursor;
          r.beats = XferBeatsBits'(beats);
          write_cursor += 16 * longint'(beats);
          write_tag <= write_tag + 1'b1;
          wr_req <= r;
          wr_req_valid <= 1'b1;
        end
      end

      // data beats, in request order
      if (wr_data_valid && wr_data_ready) begin
        data_beat++;
        if (data_beat == 32'(write_open[data_request].req.beats)) begin
          data_request++;
          data_beat = 0;
        end
      end
      if (wr_data_valid && !wr_data_ready) begin
        // hold the offered beat
      end else if (data_request < write_open.size() && !chance(15)) begin
        wr_data_valid <= 1'b1;
        wr_data <= write_open[data_request].data[data_beat];
      end else begin
        wr_data_valid <= 1'b0;
      end
    end
  end

  // WRITE DONE CHECKS
  always @(posedge clk) begin
    if (rst_n && wr_done_valid) begin
      if (write_open.size() == 0) begin
        check(0, "write done with no open request");
      end else begin
        write_open_t o;
        bit expect_error;
        longint unsigned base;
        o = write_open[0];
        base = o.req.addr >> 4;
        expect_error = 0;
        for (int unsigned i = 0; i < 32'(o.req.beats); i++) begin
          if (u_mem.error_map.exists(base + i)) expect_error = 1;
        end
        check(wr_done.tag == o.req.tag, $sformatf(
              "write done tag %0h, expected %0h", wr_done.tag, o.req.tag));
        check(wr_done.error == expect_error, $sformatf(
              "write done error %0b for tag %0h", wr_done.error, o.req.tag));
        check(data_request > 0, "write done before its data was sent");
        if (!expect_error) begin
          for (int unsigned i = 0; i < 32'(o.req.beats); i++) begin
            check(u_mem.memory.exists(base + i) && u_mem.memory[base+i] == o.data[i], $sformatf(
                  "write data beat %0d of tag %0h", i, o.req.tag));
          end
        end else begin
          write_errors_seen++;
        end
        void'(write_open.pop_front());
        data_request--;
        write_done++;
      end
    end
  end

  // RESET WINDOW CHECK
  // No transfer may be offered or accepted in reset and in the cycle after it.
  bit reset_window;
  always @(posedge clk) begin
    if (reset_window) begin
      check(
          !axi_req.ar_valid && !axi_req.aw_valid && !axi_req.w_valid && !axi_req.r_ready &&
                !axi_req.b_ready && rd_req_ready == '0 && !wr_req_ready && !wr_data_ready &&
                !rd_beat_valid && !wr_done_valid,
          "DMA active in reset or the cycle after it");
    end
    reset_window <= !rst_n;
  end

  // SEQUENCE
  task automatic inject_errors();
    u_mem.error_map.delete();
    for (int unsigned i = 0; i < 300; i++) begin
      u_mem.error_map[(ReadBase>>4)+longint'(range(0, 256*256-1))] = chance(50) ? RESP_SLVERR :
          RESP_DECERR;
    end
    for (int unsigned i = 0; i < 40; i++) begin
      u_mem.error_map[(WriteBase>>4)+longint'(range(0, 20000))] = chance(50) ? RESP_SLVERR :
          RESP_DECERR;
    end
  endtask

  function automatic bit all_idle();
    for (int unsigned c = 0; c < NR; c++) begin
      if (read_open[c].size() != 0 || rd_req_valid[c] || reads_left[c] != 0) return 0;
    end
    return writes_left == 0 && write_open.size() == 0 && !wr_req_valid;
  endfunction

  task automatic run_traffic(input int unsigned reads, input int unsigned writes,
                             input int unsigned limit);
    for (int unsigned c = 0; c < NR; c++) reads_left[c] = reads;
    writes_left = writes;
    traffic_on  = 1;
    for (int unsigned t = 0; t < limit; t++) begin
      @(posedge clk);
      if (all_idle()) break;
    end
    traffic_on = 0;
  endtask


  initial begin
    seed(64'd20_241);
    reset_window = 1;
    rd_req_valid = '0;
    rd_req = '0;
    wr_req_valid = 1'b0;
    wr_req = '0;
    wr_data_valid = 1'b0;
    wr_data = '0;
    inject_errors();
    repeat (5) @(posedge clk);
    rst_n = 1'b1;

    // first phase, then a reset in mid-traffic, then a clean second phase
    run_traffic(60, 120, 200_000);
    check(all_idle(), "phase 1 traffic did not finish");
    check(u_mem.max_reads == MaxOutstanding, $sformatf("read outstanding peak %0d", u_mem.max_reads
          ));
    check(u_mem.max_writes == MaxOutstanding, $sformatf(
          "write outstanding peak %0d", u_mem.max_writes));

    for (int unsigned c = 0; c < NR; c++) reads_left[c] = 40;
    writes_left = 60;
    traffic_on  = 1;
    repeat (700) @(posedge clk);
    rst_n = 1'b0;
    traffic_on = 0;
    repeat (3) @(posedge clk);
    for (int unsigned c = 0; c < NR; c++) reads_left[c] = 0;
    writes_left = 0;
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    u_mem.latency_min   = 20;
    u_mem.latency_max   = 60;
    u_mem.stall_percent = 50;
    run_traffic(30, 60, 200_000);
    check(all_idle(), "phase 2 traffic did not finish");
    check(u_mem.protocol_errors == 0, $sformatf("%0d AXI protocol errors", u_mem.protocol_errors));
    check(write_errors_seen > 0, "no write error response was exercised");
    $display("reads done %0d, writes done %0d, write errors %0d", read_done, write_done,
             write_errors_seen);
    finish();
  end

  initial begin
    #50_000_000;
    check(0, "timeout");
    finish();
  end

endmodule
