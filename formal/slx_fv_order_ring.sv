// Proof harness for acceptance order and abort progress in slx_ring.
`include "slx_assert.svh"

module slx_fv_order_ring
  import slx_pkg::*;
  import slx_axi_pkg::*;
#(
    parameter int unsigned NUM_CTX = 2,
    parameter int unsigned CreditJobs = 2,
    parameter int unsigned RingLog2 = 1,
    parameter int unsigned Latency = 2,  // partner answers within this many cycles
    parameter int unsigned ReadLatency = Latency  // the same for the read DMA
) (
    input logic                    clk_i,
    input logic [NUM_CTX-1:0]      doorbell_i,
    input logic [NUM_CTX-1:0]      consume_i,
    input logic [NUM_CTX-1:0]      abort_req_i,
    input logic [NUM_CTX-1:0][3:0] weight_i,
    input logic                    rd_req_ready_i,
    input logic                    beat_valid_i,
    input logic                    beat_error_i,
    input logic                    beat_good_i,     // descriptor passes validation
    input logic                    disp_ready_i,    // the core may stay busy for ever
    input logic                    halted_i,
    input logic                    err_ready_i,
    input logic                    notice_valid_i,
    input logic                    notice_ctx_i,
    input logic                    notice_failed_i  // record write failed
);

  localparam int unsigned IndexSpan = 2 << RingLog2;
  localparam int unsigned DescBeats = 4;
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned WaitBits = 4;
  localparam int unsigned OwedBits = 4;

  // RESET
  logic init_q = 1'b1;
  logic rst_ni;

  always_ff @(posedge clk_i) init_q <= 1'b0;
  assign rst_ni = !init_q;

  // SOFTWARE MODEL
  slx_ctx_cfg_t [NUM_CTX-1:0] cfg;
  slx_ctx_status_t [NUM_CTX-1:0] status;
  logic [NUM_CTX-1:0][IndexBits-1:0] sq_tail_q;
  logic [NUM_CTX-1:0][IndexBits-1:0] cq_head_q;
  logic [IndexBits-1:0] index_mask;

  assign index_mask = IndexBits'(IndexSpan - 1);

  always_comb begin
    cfg = '0;
    for (int unsigned c = 0; c < NUM_CTX; c++) begin
      cfg[c].enable  = 1'b1;
      cfg[c].weight  = weight_i[c];
      cfg[c].sq_log2 = 4'(RingLog2);
      cfg[c].cq_log2 = 4'(RingLog2);
      cfg[c].sq_tail = sq_tail_q[c];
      cfg[c].cq_head = cq_head_q[c];
    end
  end

  // Software posts a descriptor only into a free slot and consumes only written records.
  always_ff @(posedge clk_i) begin
    for (int unsigned c = 0; c < NUM_CTX; c++) begin
      if (!rst_ni) begin
        sq_tail_q[c] <= '0;
        cq_head_q[c] <= '0;
      end else begin
        if (doorbell_i[c]) sq_tail_q[c] <= (sq_tail_q[c] + 1'b1) & index_mask;
        if (consume_i[c]) cq_head_q[c] <= (cq_head_q[c] + 1'b1) & index_mask;
      end
    end
  end

  // DESIGN
  logic rd_req_valid;
  dma_rd_req_t rd_req;
  dma_rd_beat_t rd_beat;
  logic [0:0] disp_valid;
  slx_job_t disp_job;
  logic err_valid;
  slx_job_t err_job;
  logic [NUM_CTX-1:0] abort;
  logic notice_valid;
  logic record_error_valid;

  slx_ring #(
      .W         (64),
      .NUM_CORES (1),
      .NUM_CTX   (NUM_CTX),
      .CreditJobs(CreditJobs)
  ) u_ring (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .cfg_i               (cfg),
      .status_o            (status),
      .abort_req_i         (abort_req_i),
      .bad_pointer_i       ('0),
      .sweep_done_i        (1'b1),
      .abort_o             (abort),
      .rd_req_valid_o      (rd_req_valid),
      .rd_req_o            (rd_req),
      .rd_req_ready_i      (rd_req_ready_i),
      .rd_beat_valid_i     (beat_valid_i),
      .rd_beat_i           (rd_beat),
      .disp_valid_o        (disp_valid),
      .disp_job_o          (disp_job),
      .disp_ready_i        (disp_ready_i),
      .core_halted_i       (halted_i),
      .cancel_valid_i      (1'b0),
      .cancel_job_i        ('0),
      .cancel_ready_o      (),
      .err_valid_o         (err_valid),
      .err_job_o           (err_job),
      .err_ready_i         (err_ready_i),
      .notice_valid_i      (notice_valid),
      .notice_ctx_i        (CtxBits'(notice_ctx_i)),
      .record_error_valid_i(record_error_valid),
      .record_error_ctx_i  (CtxBits'(notice_ctx_i))
  );

  assign notice_valid = notice_valid_i && !notice_failed_i;
  assign record_error_valid = notice_valid_i && notice_failed_i;

  // READ RETURN MODEL
  // Beats come back in request order, four per descriptor, tagged with the context.
  logic [QueueDepth-1:0][ClientTagBits-1:0] tag_queue_q;
  logic [2:0] queue_count_q;
  logic [1:0] beat_q;
  logic req_take;
  logic beat_last;
  logic [127:0] beat_data;

  assign req_take  = rd_req_valid && rd_req_ready_i;
  assign beat_last = beat_valid_i && beat_q == 2'(DescBeats - 1);

  // A good descriptor is a secret XGCD at width 64, so its buffers are not checked.
  always_comb begin
    beat_data = '0;
    if (beat_q == 2'd0) begin
      beat_data[3:0] = beat_good_i ? 4'(OP_XGCD) : 4'hf;
      beat_data[5] = 1'b1;
      beat_data[27:16] = 12'd64;
    end
  end

  always_comb begin
    rd_beat = '0;
    rd_beat.tag = tag_queue_q[0];
    rd_beat.beat = XferBeatsBits'(beat_q);
    rd_beat.data = beat_data;
    rd_beat.error = beat_error_i;
    rd_beat.last = beat_q == 2'(DescBeats - 1);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      queue_count_q <= '0;
      beat_q <= '0;
    end else begin
      if (beat_valid_i) beat_q <= beat_q + 1'b1;
      if (beat_last) begin
        for (int unsigned k = 0; k < QueueDepth - 1; k++) tag_queue_q[k] <= tag_queue_q[k+1];
      end
      if (req_take) tag_queue_q[3'(32'(queue_count_q)-32'(beat_last))] <= rd_req.tag;
      queue_count_q <= queue_count_q + 3'(req_take) - 3'(beat_last);
    end
  end

  // RECORD MODEL
  // A record is owed for every job taken from the dispatch or error output.
  logic [NUM_CTX-1:0][OwedBits-1:0] owed_q;
  logic disp_take;
  logic err_take;

  assign disp_take = disp_valid[0] && disp_ready_i;
  assign err_take  = err_valid && err_ready_i;

  always_ff @(posedge clk_i) begin
    for (int unsigned c = 0; c < NUM_CTX; c++) begin
      if (!rst_ni) begin
        owed_q[c] <= '0;
      end else begin
        owed_q[c] <= owed_q[c] + OwedBits'(disp_take && 32'(disp_job.ctx) == c) +
            OwedBits'(err_take && 32'(err_job.ctx) == c) -
            OwedBits'(notice_valid_i && 32'(notice_ctx_i) == c);
      end
    end
  end

  // PARTNER LATENCY
  logic [WaitBits-1:0] req_wait_q;
  logic [WaitBits-1:0] beat_wait_q;
  logic [WaitBits-1:0] err_wait_q;
  logic [NUM_CTX-1:0][WaitBits-1:0] notice_wait_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      req_wait_q <= '0;
      beat_wait_q <= '0;
      err_wait_q <= '0;
      notice_wait_q <= '0;
    end else begin
      req_wait_q  <= (rd_req_valid && !rd_req_ready_i) ? req_wait_q + 1'b1 : '0;
      beat_wait_q <= (queue_count_q != '0 && !beat_valid_i) ? beat_wait_q + 1'b1 : '0;
      err_wait_q  <= (err_valid && !err_ready_i) ? err_wait_q + 1'b1 : '0;
      for (int unsigned c = 0; c < NUM_CTX; c++) begin
        notice_wait_q[c] <= (abort[c] && owed_q[c] != '0 &&
                             !(notice_valid_i && 32'(notice_ctx_i) == c)) ? notice_wait_q[c] + 1'b1 :
                                                                             '0;
      end
    end
  end

  // PARTNER RULES
  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (beat_valid_i) assume (queue_count_q != '0);
      if (notice_valid_i) assume (32'(notice_ctx_i) < NUM_CTX && owed_q[notice_ctx_i] != '0);
      assume (32'(req_wait_q) < ReadLatency);
      assume (32'(beat_wait_q) < ReadLatency);
      if (disp_valid[0]) assume (disp_ready_i);
      assume (32'(err_wait_q) < Latency);
      for (int unsigned c = 0; c < NUM_CTX; c++) begin
        assume (32'(notice_wait_q[c]) < Latency);
        if (doorbell_i[c]) begin
          assume (((sq_tail_q[c] + 1'b1 - status[c].sq_head) & index_mask) <= (1 << RingLog2));
        end
        if (consume_i[c]) assume (cq_head_q[c] != status[c].cq_tail);
      end
    end
  end

  logic unused_job;
  assign unused_job = ^{disp_job, err_job, rd_req};

`ifdef SLX_FV_INVARIANTS
  // INDUCTION INVARIANTS
  // Every reserved slot without a record is counted once, in the meta FIFO, the intake
  // register, the fetch buffer, an output register or the owed records. With the index
  // ranges and the request pipeline below, this lets the abort bound close by induction.
  localparam int unsigned MetaSlots = 4;
  localparam int unsigned Entries = 4;

  logic [2:0] meta_count;
  logic [MetaSlots-1:0] meta_held;
  logic [MetaSlots-1:0][CtxBits-1:0] meta_ctx;
  logic [Entries-1:0] entry_valid;
  logic [Entries-1:0][CtxBits-1:0] entry_ctx;
  logic [NUM_CTX-1:0][3:0] requested;
  logic [NUM_CTX-1:0][3:0] held;
  logic [NUM_CTX-1:0][IndexBits-1:0] outstanding;
  logic [NUM_CTX-1:0][IndexBits-1:0] fetch_ahead;
  logic [NUM_CTX-1:0] active;

  assign meta_count  = u_ring.u_meta_fifo.write_ptr_q - u_ring.u_meta_fifo.read_ptr_q;
  assign entry_valid = u_ring.u_fetched.valid_q;

  always_comb begin
    for (int unsigned j = 0; j < MetaSlots; j++) begin
      meta_held[j] = 3'(2'(j - 32'(u_ring.u_meta_fifo.read_ptr_q[1:0]))) < meta_count;
      meta_ctx[j]  = u_ring.u_meta_fifo.storage_q[j].ctx;
    end
    for (int unsigned e = 0; e < Entries; e++) entry_ctx[e] = u_ring.u_fetched.job_q[e].ctx;
  end

  always_comb begin
    for (int unsigned c = 0; c < NUM_CTX; c++) begin
      requested[c] = '0;
      for (int unsigned j = 0; j < MetaSlots; j++) begin
        requested[c] += 4'(meta_held[j] && 32'(meta_ctx[j]) == c);
      end

      held[c] = requested[c] + 4'(owed_q[c]);
      for (int unsigned e = 0; e < Entries; e++) begin
        held[c] += 4'(entry_valid[e] && 32'(entry_ctx[e]) == c);
      end
      held[c] += 4'(u_ring.u_fetched.intake_valid_q && 32'(u_ring.u_fetched.intake_ctx_q) == c);
      held[c] += 4'(u_ring.disp_valid_q[0] && 32'(u_ring.disp_job_q.ctx) == c);
      held[c] += 4'(u_ring.err_valid_q && 32'(u_ring.err_job_q.ctx) == c);

      outstanding[c] = (status[c].cq_reserved - status[c].cq_tail) & index_mask;
      fetch_ahead[c] = (u_ring.sq_fetch_q[c] - status[c].sq_head) & index_mask;
      active[c] = status[c].state != CTX_DISABLED;
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      // slot accounting
      for (int unsigned c = 0; c < NUM_CTX; c++) begin
        assert (IndexBits'(held[c]) == outstanding[c]);
        assert (IndexBits'(requested[c]) == fetch_ahead[c]);
        assert (32'(owed_q[c]) <= CreditJobs);
      end
      for (int unsigned j = 0; j < MetaSlots; j++) begin
        if (meta_held[j]) assert (32'(meta_ctx[j]) < NUM_CTX);
      end
      for (int unsigned e = 0; e < Entries; e++) begin
        if (entry_valid[e]) begin
          assert (32'(entry_ctx[e]) < NUM_CTX);
          assert (u_ring.u_fetched.ctx_hot_q[e] == NUM_CTX'(1) << entry_ctx[e]);
        end
      end
      if (u_ring.u_fetched.intake_valid_q) assert (32'(u_ring.u_fetched.intake_ctx_q) < NUM_CTX);
      if (u_ring.disp_valid_q[0]) assert (32'(u_ring.disp_job_q.ctx) < NUM_CTX);
      if (u_ring.err_valid_q) assert (32'(u_ring.err_job_q.ctx) < NUM_CTX);

      // index ranges
      for (int unsigned c = 0; c < NUM_CTX; c++) begin
        assert ((sq_tail_q[c] & ~index_mask) == '0 && (cq_head_q[c] & ~index_mask) == '0);
        assert ((status[c].sq_head & ~index_mask) == '0 && (status[c].cq_tail & ~index_mask) == '0);
        assert ((u_ring.sq_fetch_q[c] & ~index_mask) == '0);
        assert ((status[c].cq_reserved & ~index_mask) == '0);
        assert (((sq_tail_q[c] - status[c].sq_head) & index_mask) <= (1 << RingLog2));
        assert (fetch_ahead[c] <= ((sq_tail_q[c] - status[c].sq_head) & index_mask));
        assert (((status[c].cq_tail - cq_head_q[c]) & index_mask) <=
                ((status[c].cq_reserved - cq_head_q[c]) & index_mask));
        if (!active[c]) begin
          assert (sq_tail_q[c] == '0 && cq_head_q[c] == '0 && u_ring.sq_fetch_q[c] == '0);
          assert (status[c].sq_head == '0 && status[c].cq_tail == '0);
          assert (status[c].cq_reserved == '0 && owed_q[c] == '0);
        end
      end

      // request pipeline
      assert (32'(meta_count) == 32'(u_ring.pick_valid_q) + 32'(u_ring.req_valid_q) +
              32'(queue_count_q));
      assert (queue_count_q != '0 || beat_q == '0);
      assert (active == '0 || u_ring.u_meta_fifo.active_q);
      assert (u_ring.cur_q != '0 && (u_ring.cur_q & (u_ring.cur_q - 1'b1)) == '0);

      // A registered eligible bit is stale only in the cycle after a pick.
      for (int unsigned c = 0; c < NUM_CTX; c++) begin
        if (u_ring.eligible_q[c] && !u_ring.pick_valid_q && status[c].state == CTX_ACTIVE) begin
          assert (u_ring.fetchable[c]);
        end
      end
    end
  end
`endif

endmodule
