// Fetched descriptors, validated on arrival and released by age to dispatch or the error path.
`include "slx_assert.svh"

module slx_ring_fetched
  import slx_pkg::*;
#(
    parameter int unsigned W = 1024,
    parameter int unsigned NUM_CTX = 8,
    parameter int unsigned Entries = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                      push_valid_i,
    input logic      [  CtxBits-1:0] push_ctx_i,
    input logic      [IndexBits-1:0] push_sq_index_i,
    input logic      [IndexBits-1:0] push_seq_i,
    input logic                      push_read_error_i,
    input slx_desc_t                 push_desc_i,

    input logic [NUM_CTX-1:0] abort_i,

    output logic     disp_valid_o,  // oldest job that can go to a core
    output slx_job_t disp_job_o,
    input  logic     disp_pop_i,

    output logic     err_valid_o,  // oldest invalid or aborted descriptor
    output slx_job_t err_job_o,
    input  logic     err_pop_i,

    output logic [$clog2(Entries+2)-1:0] count_o  // intake register included
);

  localparam int unsigned CountBits = $clog2(Entries + 2);

  // INTAKE
  // The checks run on a registered copy so that they stay off the read beat path.
  logic                        intake_valid_q;
  logic        [  CtxBits-1:0] intake_ctx_q;
  logic        [IndexBits-1:0] intake_sq_index_q;
  logic        [IndexBits-1:0] intake_seq_q;
  logic                        intake_read_error_q;
  slx_desc_t                   intake_desc_q;
  slx_status_e                 check_status;
  slx_job_t                    intake_job;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) intake_valid_q <= 1'b0;
    else intake_valid_q <= push_valid_i;
  end

  always_ff @(posedge clk_i) begin
    if (push_valid_i) begin
      intake_ctx_q <= push_ctx_i;
      intake_sq_index_q <= push_sq_index_i;
      intake_seq_q <= push_seq_i;
      intake_read_error_q <= push_read_error_i;
      intake_desc_q <= push_desc_i;
    end
  end

  slx_ring_check #(
      .W(W)
  ) u_check (
      .desc_i  (intake_desc_q),
      .status_o(check_status)
  );

  // A descriptor that could not be read keeps only its ring fields.
  always_comb begin
    intake_job = '0;
    intake_job.ctx = intake_ctx_q;
    intake_job.sq_index = intake_sq_index_q;
    intake_job.seq = intake_seq_q;
    intake_job.status = ST_DESC_ERROR;
    if (!intake_read_error_q) begin
      intake_job.opcode = slx_opcode_e'(intake_desc_q.opcode);
      intake_job.ct = intake_desc_q.ct;
      intake_job.secret = intake_desc_q.secret;
      intake_job.irq = intake_desc_q.irq;
      intake_job.width = intake_desc_q.width;
      intake_job.key_handle = intake_desc_q.key_handle;
      intake_job.tag = intake_desc_q.tag;
      intake_job.a_addr = intake_desc_q.a_addr;
      intake_job.b_addr = intake_desc_q.b_addr;
      intake_job.res_addr = intake_desc_q.res_addr;
      intake_job.status = check_status;
    end
  end

  // ENTRIES
  // older_q[e] marks the entries that arrived before entry e and are still held, and
  // same_q[e] those of them from the same context. An entry may leave only with same_q
  // clear, which keeps each context in fetch order.
  logic     [Entries-1:0]              valid_q;
  slx_job_t [Entries-1:0]              job_q;
  logic     [Entries-1:0][NUM_CTX-1:0] ctx_hot_q;
  logic     [Entries-1:0][Entries-1:0] older_q;
  logic     [Entries-1:0][Entries-1:0] same_q;
  logic     [Entries-1:0]              free_pick;
  logic     [Entries-1:0]              write;
  logic     [Entries-1:0]              leave;
  logic     [Entries-1:0]              remain;
  logic     [Entries-1:0]              same_ctx;
  logic     [NUM_CTX-1:0]              intake_hot;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CTX; c++) intake_hot[c] = intake_ctx_q == CtxBits'(c);
  end

  assign free_pick = ~valid_q & (valid_q + 1'b1);
  assign write = intake_valid_q ? free_pick : '0;
  assign remain = valid_q & ~leave;

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      same_ctx[e] = |(ctx_hot_q[e] & intake_hot);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      older_q <= '0;
      same_q  <= '0;
    end else begin
      valid_q <= remain | write;
      for (int unsigned e = 0; e < Entries; e++) begin
        if (write[e]) begin
          older_q[e] <= remain;
          same_q[e]  <= remain & same_ctx;
        end else begin
          older_q[e] <= older_q[e] & ~leave;
          same_q[e]  <= same_q[e] & ~leave;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned e = 0; e < Entries; e++) begin
      if (write[e]) begin
        job_q[e] <= intake_job;
        ctx_hot_q[e] <= intake_hot;
      end
    end
  end

  // SELECTION
  // Abort is applied here rather than on arrival, so an entry of a context that starts
  // aborting while it waits still takes the error path.
  logic [Entries-1:0] to_err;
  logic [Entries-1:0] err_ready;
  logic [Entries-1:0] disp_ready;
  logic [Entries-1:0] err_pick;
  logic [Entries-1:0] disp_pick;
  logic [Entries-1:0] aborting;

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      aborting[e] = |(abort_i & ctx_hot_q[e]);
      to_err[e] = aborting[e] || (job_q[e].status != ST_DONE);
      err_ready[e] = valid_q[e] && to_err[e] && (same_q[e] == '0);
      disp_ready[e] = valid_q[e] && !to_err[e] && (same_q[e] == '0);
    end
  end

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      err_pick[e]  = err_ready[e] && ((older_q[e] & err_ready) == '0);
      disp_pick[e] = disp_ready[e] && ((older_q[e] & disp_ready) == '0);
    end
  end

  always_comb begin
    err_job_o  = '0;
    disp_job_o = '0;
    for (int unsigned e = 0; e < Entries; e++) begin
      if (err_pick[e]) err_job_o = err_job_o | job_q[e];
      if (disp_pick[e]) disp_job_o = disp_job_o | job_q[e];
    end
    if (|(err_pick & aborting)) err_job_o.status = ST_ABORTED;
  end

  assign err_valid_o = |err_ready;
  assign disp_valid_o = |disp_ready;
  assign leave = (err_pop_i ? err_pick : '0) | (disp_pop_i ? disp_pick : '0);
  assign count_o = CountBits'($countones(valid_q)) + CountBits'(intake_valid_q);

  // ASSERTIONS
  `SLX_ASSERT(IntakeRoom, intake_valid_q |-> !(&valid_q), clk_i, rst_ni)
  `SLX_ASSERT(ErrPopValid, err_pop_i |-> err_valid_o, clk_i, rst_ni)
  `SLX_ASSERT(DispPopValid, disp_pop_i |-> disp_valid_o, clk_i, rst_ni)
  `SLX_ASSERT(PicksOneHot, $onehot0(err_pick) && $onehot0(disp_pick), clk_i, rst_ni)
  `SLX_ASSERT(PicksApart, (err_pick & disp_pick) == '0, clk_i, rst_ni)

  for (genvar e = 0; e < Entries; e++) begin : gen_entry_assert
    logic [Entries-1:0] same_now;

    for (genvar f = 0; f < Entries; f++) begin : gen_pair
      assign same_now[f] = valid_q[f] && (ctx_hot_q[f] == ctx_hot_q[e]) && older_q[e][f];
      // Age is a strict order among the held entries.
      `SLX_ASSERT(AgeOrder, valid_q[e] && valid_q[f] && e != f |-> older_q[e][f] != older_q[f][e],
                  clk_i, rst_ni)
    end

    `SLX_ASSERT(SameOlder, valid_q[e] |-> same_q[e] == same_now, clk_i, rst_ni)
    `SLX_ASSERT(NotSelfOlder, !older_q[e][e], clk_i, rst_ni)
    `SLX_ASSERT(OlderHeld, (older_q[e] & ~valid_q) == '0, clk_i, rst_ni)
  end

`ifdef FORMAL
  always @(posedge clk_i) begin
    if (rst_ni) begin
      assert ((err_pick & disp_pick) == '0);
      assert (!intake_valid_q || !(&valid_q));
      for (int unsigned e = 0; e < Entries; e++) begin
        assert (!older_q[e][e]);
        assert ((older_q[e] & ~valid_q) == '0);
        assert ((same_q[e] & ~older_q[e]) == '0);
        for (int unsigned f = 0; f < Entries; f++) begin
          if (valid_q[e] && valid_q[f] && e != f) assert (older_q[e][f] != older_q[f][e]);
          if (valid_q[e] && valid_q[f] && older_q[e][f])
            assert (same_q[e][f] == (ctx_hot_q[e] == ctx_hot_q[f]));
        end
      end
    end
  end
`endif

endmodule
