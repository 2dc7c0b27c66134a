// Submission rings: context state, weighted round-robin fetch, validation and dispatch.
`include "slx_assert.svh"

module slx_ring
  import slx_pkg::*;
  import slx_axi_pkg::*;
#(
    parameter int unsigned W = 1024,
    parameter int unsigned NUM_CORES = 2,
    parameter int unsigned NUM_CTX = 8,
    parameter int unsigned CreditJobs = 4 * NUM_CORES
) (
    input logic clk_i,
    input logic rst_ni,

    input  slx_ctx_cfg_t    [NUM_CTX-1:0] cfg_i,
    output slx_ctx_status_t [NUM_CTX-1:0] status_o,
    input  logic            [NUM_CTX-1:0] abort_req_i,
    input  logic            [NUM_CTX-1:0] bad_pointer_i,
    input  logic                          sweep_done_i,
    output logic            [NUM_CTX-1:0] abort_o,

    output logic         rd_req_valid_o,
    output dma_rd_req_t  rd_req_o,
    input  logic         rd_req_ready_i,
    input  logic         rd_beat_valid_i,
    input  dma_rd_beat_t rd_beat_i,

    output logic     [NUM_CORES-1:0] disp_valid_o,
    output slx_job_t                 disp_job_o,
    input  logic     [NUM_CORES-1:0] disp_ready_i,
    input  logic     [NUM_CORES-1:0] core_halted_i,

    input  logic     [NUM_CORES-1:0] cancel_valid_i,
    input  slx_job_t [NUM_CORES-1:0] cancel_job_i,
    output logic     [NUM_CORES-1:0] cancel_ready_o,

    output logic     err_valid_o,
    output slx_job_t err_job_o,
    input  logic     err_ready_i,

    input logic               notice_valid_i,
    input logic [CtxBits-1:0] notice_ctx_i,
    input logic               record_error_valid_i,
    input logic [CtxBits-1:0] record_error_ctx_i
);

  localparam int unsigned FetchSlots = 4;  // descriptor reads outstanding or buffered
  localparam int unsigned SlotBits = $clog2(FetchSlots + 1);
  localparam int unsigned DescBeats = 4;
  localparam int unsigned SizeBits = IndexBits + 1;
  localparam int unsigned RunBits = 4;  // descriptors in a row, up to the largest weight
  localparam int unsigned DescShift = 6;  // 64-byte descriptors

  if (NUM_CTX < 1 || NUM_CTX > CtxMax) begin : gen_ctx_check
    $fatal(1, "slx_ring: NUM_CTX %0d out of range", NUM_CTX);
  end
  if (NUM_CORES < 1 || NUM_CORES > CoresMax) begin : gen_core_check
    $fatal(1, "slx_ring: NUM_CORES %0d out of range", NUM_CORES);
  end
  if (CreditJobs < 2 || CreditJobs > 64) begin : gen_credit_check
    $fatal(1, "slx_ring: CreditJobs %0d out of range", CreditJobs);
  end

  typedef struct packed {
    logic [CtxBits-1:0]   ctx;
    logic [IndexBits-1:0] sq_index;
    logic [IndexBits-1:0] seq;
  } fetch_meta_t;

  // INDEX HELPERS
  // Indices count modulo twice the ring size.
  function automatic logic [IndexBits-1:0] index_mask(input logic [3:0] log2);
    logic [SizeBits-1:0] span;
    span = SizeBits'(2) << log2;
    return IndexBits'(span - SizeBits'(1));
  endfunction

  function automatic logic [SizeBits-1:0] ring_size(input logic [3:0] log2);
    return SizeBits'(1) << log2;
  endfunction

  function automatic logic [NUM_CTX-1:0] ctx_onehot(input logic [CtxBits-1:0] ctx);
    logic [NUM_CTX-1:0] hot;
    for (int unsigned c = 0; c < NUM_CTX; c++) begin
      hot[c] = (ctx == CtxBits'(c));
    end
    return hot;
  endfunction

  function automatic logic [CtxBits-1:0] ctx_encode(input logic [NUM_CTX-1:0] hot);
    logic [CtxBits-1:0] ctx;
    ctx = '0;
    for (int unsigned c = 0; c < NUM_CTX; c++) begin
      if (hot[c]) ctx = ctx | CtxBits'(c);
    end
    return ctx;
  endfunction

  // CONTEXT STATE
  slx_ctx_state_e                 state_q          [NUM_CTX];
  slx_ctx_state_e                 state_d          [NUM_CTX];
  logic           [IndexBits-1:0] sq_head_q        [NUM_CTX];  // descriptors fully read
  logic           [IndexBits-1:0] sq_head_d        [NUM_CTX];
  logic           [IndexBits-1:0] sq_fetch_q       [NUM_CTX];  // descriptors requested
  logic           [IndexBits-1:0] sq_fetch_d       [NUM_CTX];
  logic           [IndexBits-1:0] cq_tail_q        [NUM_CTX];
  logic           [IndexBits-1:0] cq_tail_d        [NUM_CTX];
  logic           [IndexBits-1:0] cq_reserved_q    [NUM_CTX];
  logic           [IndexBits-1:0] cq_reserved_d    [NUM_CTX];

  logic           [  NUM_CTX-1:0] idle;
  logic           [  NUM_CTX-1:0] fetchable;
  logic           [  NUM_CTX-1:0] eligible_q;
  logic           [  NUM_CTX-1:0] eligible;
  logic           [  NUM_CTX-1:0] enable_rise;
  logic           [  NUM_CTX-1:0] abort_done;
  logic           [  NUM_CTX-1:0] notice_hot;
  logic           [  NUM_CTX-1:0] record_error_hot;
  logic           [  NUM_CTX-1:0] arrive_hot;
  logic           [  NUM_CTX-1:0] pick_hot;
  logic           [  NUM_CTX-1:0] under_weight;
  logic                           pick_fire;
  logic                           desc_arrive;
  logic           [  RunBits-1:0] run_q;
  fetch_meta_t                    meta_head;

  assign notice_hot = notice_valid_i ? ctx_onehot(notice_ctx_i) : '0;
  assign record_error_hot = record_error_valid_i ? ctx_onehot(record_error_ctx_i) : '0;
  assign arrive_hot = desc_arrive ? ctx_onehot(meta_head.ctx) : '0;

  logic [IndexBits-1:0] sq_mask    [NUM_CTX];
  logic [IndexBits-1:0] cq_mask    [NUM_CTX];
  logic [IndexBits-1:0] cq_used    [NUM_CTX];  // reserved slots not yet freed by software
  logic [IndexBits-1:0] outstanding[NUM_CTX];  // reserved slots without a record

  for (genvar c = 0; c < NUM_CTX; c++) begin : gen_ctx
    logic [RunBits-1:0] weight;
    logic pending;
    logic cq_free;
    logic credit_free;

    assign sq_mask[c] = index_mask(cfg_i[c].sq_log2);
    assign cq_mask[c] = index_mask(cfg_i[c].cq_log2);
    assign cq_used[c] = (cq_reserved_q[c] - cfg_i[c].cq_head) & cq_mask[c];
    assign outstanding[c] = (cq_reserved_q[c] - cq_tail_q[c]) & cq_mask[c];
    assign pending = sq_fetch_q[c] != cfg_i[c].sq_tail;
    assign weight = (cfg_i[c].weight == '0) ? RunBits'(1) : cfg_i[c].weight;

    assign idle[c] = cq_tail_q[c] == cq_reserved_q[c];
    assign cq_free = SizeBits'(cq_used[c]) < ring_size(cfg_i[c].cq_log2);
    assign credit_free = 32'(outstanding[c]) < CreditJobs;
    assign fetchable[c] = (state_q[c] == CTX_ACTIVE) && pending && cq_free && credit_free;
    assign eligible[c] = eligible_q[c] && (state_q[c] == CTX_ACTIVE) && cfg_i[c].enable &&
                         !cfg_i[c].drain;
    assign under_weight[c] = run_q < weight;
    assign enable_rise[c] = (state_q[c] == CTX_DISABLED) && cfg_i[c].enable;
    assign abort_done[c] = (state_q[c] == CTX_ABORTING) && idle[c];
    assign abort_o[c] = state_q[c] == CTX_ABORTING;

    always_comb begin
      state_d[c] = state_q[c];
      sq_head_d[c] = sq_head_q[c];
      sq_fetch_d[c] = sq_fetch_q[c];
      cq_tail_d[c] = cq_tail_q[c];
      cq_reserved_d[c] = cq_reserved_q[c];

      if (pick_hot[c]) begin
        sq_fetch_d[c] = (sq_fetch_q[c] + 1'b1) & sq_mask[c];
        cq_reserved_d[c] = (cq_reserved_q[c] + 1'b1) & cq_mask[c];
      end
      if (arrive_hot[c]) sq_head_d[c] = (sq_head_q[c] + 1'b1) & sq_mask[c];
      // A failed record still moves the tail past its slot, so the context
      // can drain to idle and software can clear it out of ERROR.
      if (notice_hot[c] || record_error_hot[c]) begin
        cq_tail_d[c] = (cq_tail_q[c] + 1'b1) & cq_mask[c];
      end

      // The head jumps over every descriptor posted before the abort ended.
      if (abort_done[c]) begin
        state_d[c] = CTX_ACTIVE;
        sq_head_d[c] = cfg_i[c].sq_tail;
        sq_fetch_d[c] = cfg_i[c].sq_tail;
      end
      // An error during an abort leaves it running to ACTIVE, as an abort from ERROR does.
      if ((bad_pointer_i[c] || record_error_hot[c]) && state_q[c] != CTX_ABORTING) begin
        state_d[c] = CTX_ERROR;
      end
      if (abort_req_i[c] && (state_q[c] == CTX_ACTIVE || state_q[c] == CTX_ERROR)) begin
        state_d[c] = CTX_ABORTING;
      end

      if (enable_rise[c]) begin
        state_d[c] = CTX_ACTIVE;
        sq_head_d[c] = '0;
        sq_fetch_d[c] = '0;
        cq_tail_d[c] = '0;
        cq_reserved_d[c] = '0;
      end

      // A cleared enable takes effect once the context is idle, so a fetch that started in
      // the cycle of the enable write still completes.
      if (!cfg_i[c].enable && idle[c]) state_d[c] = CTX_DISABLED;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        state_q[c] <= CTX_DISABLED;
        sq_head_q[c] <= '0;
        sq_fetch_q[c] <= '0;
        cq_tail_q[c] <= '0;
        cq_reserved_q[c] <= '0;
      end else begin
        state_q[c] <= state_d[c];
        sq_head_q[c] <= sq_head_d[c];
        sq_fetch_q[c] <= sq_fetch_d[c];
        cq_tail_q[c] <= cq_tail_d[c];
        cq_reserved_q[c] <= cq_reserved_d[c];
      end
    end

    assign status_o[c].state = state_q[c];
    assign status_o[c].sq_head = sq_head_q[c];
    assign status_o[c].cq_tail = cq_tail_q[c];
    assign status_o[c].cq_reserved = cq_reserved_q[c];
    assign status_o[c].idle = idle[c];
  end

  // WEIGHTED ROUND-ROBIN
  // The current context keeps the grant for up to its weight in picks, and then the
  // grant rotates to the next eligible context above it.
  logic [ NUM_CTX-1:0] cur_q;  // one-hot, context of the last pick
  logic [ NUM_CTX-1:0] rotate_pick;
  logic                stay;
  logic                pick_valid_q;
  logic [SlotBits-1:0] inflight_q;
  logic [SlotBits-1:0] pops;

  slx_rr_onehot #(
      .N(NUM_CTX)
  ) u_ctx_pick (
      .request_i(eligible),
      .last_i   (cur_q),
      .pick_o   (rotate_pick)
  );

  assign stay = |(eligible & cur_q & under_weight);

  // Eligibility is registered for timing, so it lags the indices by a cycle. A pick
  // therefore blocks the next cycle (pick_valid_q), and a context entering ACTIVE starts
  // from a cleared copy, so a stale copy never grants a slot or a credit twice.
  assign pick_fire = sweep_done_i && !pick_valid_q && (inflight_q < SlotBits'(FetchSlots)) &&
                     (|eligible);
  assign pick_hot = pick_fire ? (stay ? cur_q : rotate_pick) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_q <= NUM_CTX'(1) << (NUM_CTX - 1);
      run_q <= '0;
      eligible_q <= '0;
      inflight_q <= '0;
    end else begin
      eligible_q <= fetchable;
      if (pick_fire) begin
        cur_q <= pick_hot;
        run_q <= stay ? run_q + 1'b1 : RunBits'(1);
      end
      inflight_q <= inflight_q + SlotBits'(pick_fire) - pops;
    end
  end

  // FETCH REQUEST
  // A pick reserves the completion slot and moves the fetch index at once. The request
  // address is formed one cycle later and split at bit 32 as a carry select.
  fetch_meta_t                 pick_meta;
  logic        [  NUM_CTX-1:0] pick_ctx_q;
  logic        [IndexBits-1:0] pick_index_q;
  logic        [         63:0] pick_base;
  logic        [          3:0] pick_log2;
  logic        [IndexBits-1:0] pick_slot;
  logic        [         32:0] addr_low;
  logic        [         31:0] addr_high;
  logic                        req_valid_q;
  dma_rd_req_t                 req_q;
  logic                        req_load;

  always_comb begin
    pick_meta = '0;
    for (int unsigned c = 0; c < NUM_CTX; c++) begin
      if (pick_hot[c]) begin
        pick_meta.ctx = pick_meta.ctx | CtxBits'(c);
        pick_meta.sq_index = pick_meta.sq_index | sq_fetch_q[c];
        pick_meta.seq = pick_meta.seq | cq_reserved_q[c];
      end
    end
  end

  always_comb begin
    pick_base = '0;
    pick_log2 = '0;
    for (int unsigned c = 0; c < NUM_CTX; c++) begin
      if (pick_ctx_q[c]) begin
        pick_base = pick_base | cfg_i[c].sq_base;
        pick_log2 = pick_log2 | cfg_i[c].sq_log2;
      end
    end
  end

  assign pick_slot = pick_index_q & IndexBits'(ring_size(pick_log2) - SizeBits'(1));
  assign addr_low  = {1'b0, pick_base[31:0]} + (33'(pick_slot) << DescShift);
  assign addr_high = addr_low[32] ? pick_base[63:32] + 32'd1 : pick_base[63:32];
  assign req_load  = pick_valid_q && (!req_valid_q || rd_req_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q <= 1'b0;
      req_valid_q  <= 1'b0;
    end else begin
      if (pick_fire) pick_valid_q <= 1'b1;
      else if (req_load) pick_valid_q <= 1'b0;
      if (req_load) req_valid_q <= 1'b1;
      else if (rd_req_ready_i) req_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pick_fire) begin
      pick_ctx_q   <= pick_hot;
      pick_index_q <= pick_meta.sq_index;
    end
    if (req_load) begin
      req_q.client <= '0;
      req_q.tag <= ClientTagBits'(ctx_encode(pick_ctx_q));
      req_q.addr <= {addr_high, addr_low[31:0]};
      req_q.beats <= XferBeatsBits'(DescBeats);
    end
  end

  assign rd_req_valid_o = req_valid_q;
  assign rd_req_o = req_q;

  // DESCRIPTOR ASSEMBLY
  // Beats return in request order, so the oldest pick owns every arriving beat.
  logic                beat_take;
  logic [BeatBits-1:0] assembly_q        [DescBeats-1];
  logic                read_error_q;
  logic                meta_valid;
  logic                meta_ready;
  logic [SlotBits-1:0] meta_count;
  logic                unused_meta_full;
  logic                unused_meta_empty;

  assign beat_take   = rd_beat_valid_i && (rd_beat_i.client == '0);
  assign desc_arrive = beat_take && rd_beat_i.last;

  always_ff @(posedge clk_i) begin
    for (int unsigned b = 0; b < DescBeats - 1; b++) begin
      if (beat_take && rd_beat_i.beat == XferBeatsBits'(b)) assembly_q[b] <= rd_beat_i.data;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) read_error_q <= 1'b0;
    else if (desc_arrive) read_error_q <= 1'b0;
    else if (beat_take) read_error_q <= read_error_q | rd_beat_i.error;
  end

  slx_fifo #(
      .Depth(FetchSlots),
      .T    (fetch_meta_t)
  ) u_meta_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(pick_fire),
      .push_ready_o(meta_ready),
      .push_data_i (pick_meta),
      .pop_valid_o (meta_valid),
      .pop_ready_i (desc_arrive),
      .pop_data_o  (meta_head),
      .count_o     (meta_count),
      .full_o      (unused_meta_full),
      .empty_o     (unused_meta_empty)
  );

  // FETCHED DESCRIPTORS
  logic                                 fetched_disp_valid;
  slx_job_t                             fetched_disp_job;
  logic                                 fetched_err_valid;
  slx_job_t                             fetched_err_job;
  logic      [$clog2(FetchSlots+2)-1:0] fetched_count;
  logic                                 pop_to_disp;
  logic                                 pop_to_err;
  slx_desc_t                            arrive_desc;

  assign arrive_desc = slx_desc_t'({rd_beat_i.data, assembly_q[2], assembly_q[1], assembly_q[0]});

  slx_ring_fetched #(
      .W      (W),
      .NUM_CTX(NUM_CTX),
      .Entries(FetchSlots)
  ) u_fetched (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_valid_i(desc_arrive),
      .push_ctx_i(meta_head.ctx),
      .push_sq_index_i(meta_head.sq_index),
      .push_seq_i(meta_head.seq),
      .push_read_error_i(read_error_q | rd_beat_i.error),
      .push_desc_i(arrive_desc),
      .abort_i(abort_o),
      .disp_valid_o(fetched_disp_valid),
      .disp_job_o(fetched_disp_job),
      .disp_pop_i(pop_to_disp),
      .err_valid_o(fetched_err_valid),
      .err_job_o(fetched_err_job),
      .err_pop_i(pop_to_err),
      .count_o(fetched_count)
  );

  assign pops = SlotBits'(pop_to_disp) + SlotBits'(pop_to_err);

  // DISPATCH
  // The job goes to a core with a free slot whose halt bit is clear, rotating from the
  // last one used. The stage keeps its slot free until the offer is taken, so the offer
  // is accepted in the next cycle.
  logic     [NUM_CORES-1:0] disp_valid_q;
  slx_job_t                 disp_job_q;
  logic     [NUM_CORES-1:0] last_core_q;
  logic     [NUM_CORES-1:0] core_avail;
  logic     [NUM_CORES-1:0] core_pick;
  logic                     disp_fire;
  logic                     disp_open;

  assign disp_fire  = |(disp_valid_q & disp_ready_i);
  assign disp_open  = !(|disp_valid_q) || disp_fire;
  assign core_avail = disp_ready_i & ~disp_valid_q & ~core_halted_i;

  slx_rr_onehot #(
      .N(NUM_CORES)
  ) u_core_pick (
      .request_i(core_avail),
      .last_i   (last_core_q),
      .pick_o   (core_pick)
  );

  assign pop_to_disp = sweep_done_i && fetched_disp_valid && disp_open && (|core_avail);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      disp_valid_q <= '0;
      last_core_q  <= NUM_CORES'(1) << (NUM_CORES - 1);
    end else begin
      if (pop_to_disp) begin
        disp_valid_q <= core_pick;
        last_core_q  <= core_pick;
      end else if (disp_fire) begin
        disp_valid_q <= '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop_to_disp) disp_job_q <= fetched_disp_job;
  end

  assign disp_valid_o = disp_valid_q;
  assign disp_job_o   = disp_job_q;

  // ERROR PATH
  // Invalid and aborted descriptors and cancelled staged jobs take turns. Source 0 is
  // the fetched buffer and source 1 + c the stage of core c.
  localparam int unsigned ErrSources = NUM_CORES + 1;

  logic                      err_valid_q;
  slx_job_t                  err_job_q;
  logic                      err_open;
  logic     [ErrSources-1:0] err_request;
  logic     [ErrSources-1:0] err_last_q;
  logic     [ErrSources-1:0] err_pick;
  logic                      err_load;
  slx_job_t                  err_next;

  assign err_open = !err_valid_q || err_ready_i;
  assign err_request = {cancel_valid_i, fetched_err_valid};

  slx_rr_onehot #(
      .N(ErrSources)
  ) u_err_pick (
      .request_i(err_request),
      .last_i   (err_last_q),
      .pick_o   (err_pick)
  );

  assign err_load = sweep_done_i && err_open && (|err_request);
  assign pop_to_err = err_load && err_pick[0];
  assign cancel_ready_o = err_load ? err_pick[ErrSources-1:1] : '0;

  always_comb begin
    err_next = err_pick[0] ? fetched_err_job : '0;
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      if (err_pick[c+1]) err_next = err_next | cancel_job_i[c];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
      err_last_q  <= ErrSources'(1) << (ErrSources - 1);
    end else begin
      if (err_load) begin
        err_valid_q <= 1'b1;
        err_last_q  <= err_pick;
      end else if (err_ready_i) begin
        err_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (err_load) err_job_q <= err_next;
  end

  assign err_valid_o = err_valid_q;
  assign err_job_o   = err_job_q;

  // ASSERTIONS
  logic [NUM_CORES+$bits(slx_job_t)-1:0] disp_payload;
  assign disp_payload = {disp_valid_o, disp_job_o};

  `SLX_ASSERT_HANDSHAKE(RdReqStable, rd_req_valid_o, rd_req_ready_i, rd_req_o, clk_i, rst_ni)
  `SLX_ASSERT_HANDSHAKE(DispStable, |disp_valid_o, disp_fire, disp_payload, clk_i, rst_ni)
  `SLX_ASSERT_HANDSHAKE(ErrStable, err_valid_o, err_ready_i, err_job_o, clk_i, rst_ni)
  `SLX_ASSERT(DispOneHot, $onehot0(disp_valid_o), clk_i, rst_ni)
  `SLX_ASSERT(DispValidJob, |disp_valid_o |-> disp_job_o.status == ST_DONE, clk_i, rst_ni)
  `SLX_ASSERT(NoPickHalted, pop_to_disp |-> !(|(core_pick & core_halted_i)), clk_i, rst_ni)
  `SLX_ASSERT(PopsApart, pop_to_disp && pop_to_err |-> fetched_disp_job.ctx != fetched_err_job.ctx,
              clk_i, rst_ni)
  `SLX_ASSERT(ErrInvalidJob, err_valid_o |-> err_job_o.status != ST_DONE, clk_i, rst_ni)
  `SLX_ASSERT(MetaRoom, pick_fire |-> meta_ready, clk_i, rst_ni)
  `SLX_ASSERT(BeatOwned, desc_arrive |-> meta_valid, clk_i, rst_ni)
  `SLX_ASSERT(
      BeatIndex,
      beat_take |-> rd_beat_i.beat < XferBeatsBits'(DescBeats) && rd_beat_i.last == (rd_beat_i.beat == XferBeatsBits'(DescBeats - 1)),
      clk_i, rst_ni)
  `SLX_ASSERT(BeatTag, beat_take |-> meta_valid && rd_beat_i.tag == ClientTagBits'(meta_head.ctx),
              clk_i, rst_ni)
  `SLX_ASSERT(InflightCount, 32'(inflight_q) == 32'(meta_count) + 32'(fetched_count), clk_i, rst_ni)
  `SLX_ASSERT(InflightBound, inflight_q <= SlotBits'(FetchSlots), clk_i, rst_ni)
  `SLX_ASSERT(NoticeUnknownCtx, notice_valid_i |-> 32'(notice_ctx_i) < NUM_CTX, clk_i, rst_ni)

  for (genvar c = 0; c < NUM_CORES; c++) begin : gen_cancel_assert
    `SLX_ASSERT_HANDSHAKE(CancelStable, cancel_valid_i[c], cancel_ready_o[c], cancel_job_i[c],
                          clk_i, rst_ni)
    `SLX_ASSERT(CancelAborted,
                cancel_valid_i[c] |-> cancel_job_i[c].status == ST_ABORTED && |(abort_o & ctx_onehot(
                    cancel_job_i[c].ctx
                )),
                clk_i, rst_ni)
  end

  for (genvar c = 0; c < NUM_CTX; c++) begin : gen_ctx_assert
    logic                 enabled;
    logic [IndexBits-1:0] fetch_ahead;
    logic [IndexBits-1:0] posted;

    assign enabled = state_q[c] != CTX_DISABLED;
    assign fetch_ahead = (sq_fetch_q[c] - sq_head_q[c]) & sq_mask[c];
    assign posted = (cfg_i[c].sq_tail - sq_head_q[c]) & sq_mask[c];

    `SLX_ASSERT(CreditBound, enabled |-> 32'(outstanding[c]) <= CreditJobs, clk_i, rst_ni)
    `SLX_ASSERT(CqBound, enabled |-> SizeBits'(cq_used[c]) <= ring_size(cfg_i[c].cq_log2), clk_i,
                rst_ni)
    `SLX_ASSERT(TailBehindReserved, enabled |-> outstanding[c] <= cq_used[c], clk_i, rst_ni)
    `SLX_ASSERT(FetchBehindTail, enabled |-> fetch_ahead <= posted, clk_i, rst_ni)
    `SLX_ASSERT(PostedBound, enabled |-> SizeBits'(posted) <= ring_size(cfg_i[c].sq_log2), clk_i,
                rst_ni)
    `SLX_ASSERT(FetchReserved, enabled |-> fetch_ahead <= outstanding[c], clk_i, rst_ni)
    `SLX_ASSERT(NoticeNotIdle, notice_hot[c] |-> !idle[c], clk_i, rst_ni)
    `SLX_ASSERT(IdleWhenDisabled, !enabled |-> idle[c], clk_i, rst_ni)

`ifndef SYNTHESIS
    // Shadow order: every context leaves the buffer in slot order and ring order.
    logic [IndexBits-1:0] next_seq_q;
    logic [IndexBits-1:0] next_index_q;
    logic                 pop_here;
    logic                 disp_pop_here;
    logic                 err_pop_here;
    logic                 disp_here;

    logic [IndexBits-1:0] pop_seq;
    logic [IndexBits-1:0] pop_index;

    assign disp_pop_here = pop_to_disp && fetched_disp_job.ctx == CtxBits'(c);
    assign err_pop_here = pop_to_err && fetched_err_job.ctx == CtxBits'(c);
    assign pop_here = disp_pop_here || err_pop_here;
    assign pop_seq = err_pop_here ? fetched_err_job.seq : fetched_disp_job.seq;
    assign pop_index = err_pop_here ? fetched_err_job.sq_index : fetched_disp_job.sq_index;
    assign disp_here = disp_fire && disp_job_o.ctx == CtxBits'(c);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        next_seq_q   <= '0;
        next_index_q <= '0;
      end else if (enable_rise[c]) begin
        next_seq_q   <= '0;
        next_index_q <= '0;
      end else begin
        if (abort_done[c]) next_index_q <= cfg_i[c].sq_tail;
        if (pop_here) begin
          next_seq_q   <= (next_seq_q + 1'b1) & cq_mask[c];
          next_index_q <= (next_index_q + 1'b1) & sq_mask[c];
        end
      end
    end

    // Shadow dispatch order
    // A job goes to a core on the oldest slot of its context that was neither dispatched nor
    // taken by the record path. Record-path entries can leave the buffer while an older job
    // still waits in the dispatch register, so passed_q counts them until that job goes.
    logic [IndexBits-1:0] disp_next_q;
    logic [IndexBits-1:0] passed_q;
    logic                 disp_wait_q;  // a job of this context waits in the dispatch register
    logic [IndexBits-1:0] err_seq_next;

    assign err_seq_next = (disp_next_q + IndexBits'(disp_wait_q) + passed_q) & cq_mask[c];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        disp_next_q <= '0;
        passed_q    <= '0;
        disp_wait_q <= 1'b0;
      end else if (enable_rise[c]) begin
        disp_next_q <= '0;
        passed_q    <= '0;
        disp_wait_q <= 1'b0;
      end else begin
        disp_wait_q <= disp_pop_here || (disp_wait_q && !disp_here);
        if (disp_here) begin
          disp_next_q <= (disp_next_q + 1'b1 + passed_q + IndexBits'(err_pop_here)) & cq_mask[c];
          passed_q <= '0;
        end else if (err_pop_here && disp_wait_q) begin
          passed_q <= passed_q + 1'b1;
        end else if (err_pop_here) begin
          disp_next_q <= (disp_next_q + 1'b1) & cq_mask[c];
        end
      end
    end

    `SLX_ASSERT(PopSeqOrder, pop_here |-> pop_seq == next_seq_q, clk_i, rst_ni)
    `SLX_ASSERT(PopIndexOrder, pop_here |-> pop_index == next_index_q, clk_i, rst_ni)
    `SLX_ASSERT(DispSeqOrder, disp_here |-> disp_wait_q && disp_job_o.seq == disp_next_q, clk_i,
                rst_ni)
    `SLX_ASSERT(ErrSeqOrder, err_pop_here |-> fetched_err_job.seq == err_seq_next, clk_i, rst_ni)
`endif
  end

`ifdef FORMAL
  // INVARIANTS FOR THE PROOF
  for (genvar c = 0; c < NUM_CTX; c++) begin : gen_ctx_formal
    always @(posedge clk_i) begin
      if (rst_ni && state_q[c] != CTX_DISABLED) begin
        assert (32'(outstanding[c]) <= CreditJobs);
        assert (SizeBits'(cq_used[c]) <= ring_size(cfg_i[c].cq_log2));
        assert (outstanding[c] <= cq_used[c]);
        assert (((sq_fetch_q[c] - sq_head_q[c]) & sq_mask[c]) <= outstanding[c]);
      end
      if (rst_ni && state_q[c] == CTX_DISABLED) assert (idle[c]);
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      assert (inflight_q <= SlotBits'(FetchSlots));
      assert (32'(inflight_q) == 32'(meta_count) + 32'(fetched_count));
      assert ((disp_valid_q & (disp_valid_q - 1'b1)) == '0);
    end
  end
`endif

  // UNUSED
  logic unused_beat;
  assign unused_beat = ^{rd_beat_i.tag, meta_valid, meta_ready, meta_count, fetched_count};

endmodule
