// Stored records of the reorder storage against in-order records of other contexts.
module slx_cpl_reorder_wait
  import slx_pkg::*;
  import slx_cpl_pkg::*;
  import tb_util_pkg::*;
#(
    parameter int unsigned NUM_CTX = 4,
    parameter int unsigned CreditJobs = 4,
    parameter int unsigned PostDepth = 4,  // post FIFO of slx_cpl_reorder
    parameter int unsigned FloodSteps = 64  // drain periods of one flood
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic start_i,
    output logic done_o
);

  localparam int unsigned CqLog2 = 3;
  localparam int unsigned SeqMask = (2 << CqLog2) - 1;

  // A stored record whose turn has come may have the records already in the
  // post FIFO and one record of every other context ahead of it.
  localparam int unsigned MostAhead = PostDepth + NUM_CTX - 1;

  // DUT
  slx_ctx_cfg_t [NUM_CTX-1:0] cfg;
  logic [NUM_CTX-1:0] restart;
  logic in_valid;
  cpl_entry_t in_entry;
  logic out_valid;
  cpl_entry_t out_entry;
  logic out_ready;

  always_comb begin
    cfg = '0;
    for (int unsigned c = 0; c < NUM_CTX; c++) begin
      cfg[c].enable  = 1'b1;
      cfg[c].sq_log2 = 4'(CqLog2);
      cfg[c].cq_log2 = 4'(CqLog2);
    end
  end

  slx_cpl_reorder #(
      .NUM_CTX   (NUM_CTX),
      .CreditJobs(CreditJobs)
  ) u_reorder (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .cfg_i      (cfg),
      .restart_i  (restart),
      .in_valid_i (in_valid),
      .in_entry_i (in_entry),
      .out_valid_o(out_valid),
      .out_entry_o(out_entry),
      .out_ready_i(out_ready)
  );

  // PRODUCER
  // Each context hands out sequence numbers in order and keeps at most
  // CreditJobs records between input and output.
  int unsigned issued[NUM_CTX];
  int unsigned in_flight[NUM_CTX];
  int unsigned expect_seq[NUM_CTX];
  int unsigned next_other;

  function automatic cpl_entry_t make_entry(input int unsigned c, input int unsigned seq);
    cpl_entry_t entry;
    entry = '0;
    entry.ctx = CtxBits'(c);
    entry.seq = IndexBits'(seq);
    entry.record.tag = {32'(c), 32'(seq)};
    entry.record.sq_index = IndexBits'(seq);
    return entry;
  endfunction

  task automatic send(input int unsigned c, input int unsigned seq);
    in_valid <= 1'b1;
    in_entry <= make_entry(c, seq);
    in_flight[c]++;
  endtask

  task automatic send_next(input int unsigned c);
    send(c, issued[c]);
    issued[c] = (issued[c] + 1) & SeqMask;
  endtask

  // next other context with credit left, round robin, or zero for none
  function automatic int unsigned pick_other();
    for (int unsigned step = 0; step < NUM_CTX - 1; step++) begin
      int unsigned c;
      c = 1 + (next_other + step) % (NUM_CTX - 1);
      if (in_flight[c] < CreditJobs) begin
        next_other = c % (NUM_CTX - 1);
        return c;
      end
    end
    return 0;
  endfunction

  // OUTPUT CHECKS
  bit watching;
  int unsigned watch_seq;
  int unsigned ahead;
  int unsigned worst_ahead = 0;
  int unsigned watched = 0;

  always @(posedge clk_i) begin
    if (rst_ni && out_valid && out_ready) begin
      int unsigned c;
      int unsigned seq;
      c   = 32'(out_entry.ctx);
      seq = 32'(out_entry.seq);
      if (c >= NUM_CTX) begin
        check(0, $sformatf("reorder wait: output context %0d out of range", c));
      end else begin
        check(seq == expect_seq[c] && out_entry.record.tag == {32'(c), 32'(seq)}, $sformatf(
              "reorder wait: context %0d sequence %0d tag %h, expected sequence %0d",
              c,
              seq,
              out_entry.record.tag,
              expect_seq[c]
              ));
        expect_seq[c] = (expect_seq[c] + 1) & SeqMask;
        in_flight[c]--;
        if (watching && c == 0 && seq == watch_seq) begin
          check(ahead <= MostAhead, $sformatf(
                "reorder wait: stored record of context 0 left after %0d other records, at most %0d allowed",
                ahead,
                MostAhead
                ));
          if (ahead > worst_ahead) worst_ahead = ahead;
          watched++;
          watching = 0;
        end else if (watching) begin
          ahead++;
        end
      end
    end
  end

  // SEQUENCE
  // Records leave one in every period cycles, and one in-order record of
  // another context arrives in the cycle after each of them, which is the
  // drain rate. With behind set, the watched record of context 0 arrives
  // before the older one, which then passes it.
  task automatic flood(input int unsigned period, input bit behind);
    int unsigned watch;

    // in-order records of other contexts fill the post FIFO
    out_ready <= 1'b0;
    for (int unsigned i = 0; i < PostDepth - (behind ? 1 : 0); i++) begin
      @(posedge clk_i);
      send_next(pick_other());
    end

    // the watched record waits in the storage
    watch = issued[0];
    if (behind) begin
      @(posedge clk_i);
      send(0, (watch + 1) & SeqMask);
      @(posedge clk_i);
      send(0, watch);
      issued[0] = (watch + 2) & SeqMask;
      watch = (watch + 1) & SeqMask;
    end else begin
      @(posedge clk_i);
      send_next(0);
    end
    @(posedge clk_i);
    in_valid <= 1'b0;
    watch_seq = watch;
    ahead = 0;
    watching = 1;

    // the post FIFO drains while in-order records keep its last place busy
    for (int unsigned step = 0; step < FloodSteps * period; step++) begin
      int unsigned c;
      @(posedge clk_i);
      out_ready <= (step % period) == 0;
      in_valid  <= 1'b0;
      c = 0;
      if (step > 0 && (step % period) == (1 % period)) c = pick_other();
      if (c != 0) send_next(c);
    end

    // drain
    @(posedge clk_i);
    in_valid  <= 1'b0;
    out_ready <= 1'b1;
    for (int unsigned t = 0; t < 200 && watching; t++) @(posedge clk_i);
    check(!watching, $sformatf(
          "reorder wait: stored record of context 0 (period %0d) not out 200 cycles after the flood",
          period
          ));
    watching = 0;
    for (int unsigned t = 0; t < 50; t++) @(posedge clk_i);
    for (int unsigned c = 0; c < NUM_CTX; c++) begin
      check(in_flight[c] == 0, $sformatf(
            "reorder wait: %0d records of context %0d not out", in_flight[c], c));
    end
  endtask

  initial begin
    done_o = 1'b0;
    restart = '0;
    in_valid = 1'b0;
    in_entry = '0;
    out_ready = 1'b0;
    watching = 0;
    next_other = 0;
    for (int unsigned c = 0; c < NUM_CTX; c++) begin
      issued[c] = 0;
      in_flight[c] = 0;
      expect_seq[c] = 0;
    end
    wait (start_i && rst_ni);
    for (int unsigned period = 1; period <= 3; period++) begin
      flood(period, 1'b0);
      flood(period, 1'b1);
    end
    check(watched == 6, $sformatf("reorder wait: %0d of 6 stored records seen", watched));
    $display("reorder wait: most records ahead of a stored record %0d, bound %0d", worst_ahead,
             MostAhead);
    done_o = 1'b1;
  end

endmodule
