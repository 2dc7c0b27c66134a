// Per-context reorder of completions into sequence order, with a bypass for the next one.
`include "slx_assert.svh"

module slx_cpl_reorder #(
    parameter int unsigned NUM_CTX = 8,
    parameter int unsigned CreditJobs = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input slx_pkg::slx_ctx_cfg_t [NUM_CTX-1:0] cfg_i,
    input logic                  [NUM_CTX-1:0] restart_i, // context enabled, sequence restarts

    // completions in any order, no ready
    input logic                    in_valid_i,
    input slx_cpl_pkg::cpl_entry_t in_entry_i,

    // completions in sequence order per context
    output logic                    out_valid_o,
    output slx_cpl_pkg::cpl_entry_t out_entry_o,
    input  logic                    out_ready_i
);

  import slx_pkg::*;
  import slx_cpl_pkg::*;

  // Status outputs of the post FIFO that are not needed stay open.
  /* verilator lint_off PINCONNECTEMPTY */

  // Entries are indexed by the low sequence bits. A share that is not a power
  // of two is rounded up, because sequence numbers wrap at twice the ring size
  // and a true modulo would alias across the wrap.
  localparam int unsigned IdxBits = $clog2(CreditJobs);
  localparam int unsigned Share = 1 << IdxBits;
  localparam int unsigned RamDepth = NUM_CTX * Share;
  localparam int unsigned RamAddrBits = (RamDepth > 1) ? $clog2(RamDepth) : 1;
  localparam int unsigned CtxIdxBits = (NUM_CTX > 1) ? $clog2(NUM_CTX) : 1;
  localparam int unsigned PostDepth = 4;
  localparam int unsigned PostCountBits = $clog2(PostDepth + 1);

  typedef struct packed {
    logic irq;
    slx_record_t record;
  } payload_t;

  // CONTEXT STATE
  logic [NUM_CTX-1:0][IndexBits-1:0] expected_q;
  logic [NUM_CTX-1:0][Share-1:0] present_q;
  logic [NUM_CTX-1:0][IndexBits-1:0] seq_mask;
  logic [NUM_CTX-1:0] ready_vec;

  for (genvar c = 0; c < NUM_CTX; c++) begin : gen_ctx
    assign seq_mask[c]  = IndexBits'((32'd2 << cfg_i[c].cq_log2) - 1);
    assign ready_vec[c] = present_q[c][expected_q[c][IdxBits-1:0]];
  end

  // INPUT
  logic [CtxIdxBits-1:0] in_ctx;
  logic [IdxBits-1:0] in_idx;
  logic in_next;  // the expected completion of its context

  assign in_ctx  = CtxIdxBits'(in_entry_i.ctx);
  assign in_idx  = in_entry_i.seq[IdxBits-1:0];
  assign in_next = (in_entry_i.seq == expected_q[in_ctx]);

  // STORAGE READ SELECT
  // Round robin over contexts whose expected completion is stored.
  logic [CtxIdxBits-1:0] last_read_q;
  logic [CtxIdxBits-1:0] read_ctx;
  logic read_found;

  slx_rr_pick #(
      .N(NUM_CTX)
  ) u_read_pick (
      .request_i(ready_vec),
      .last_i   (last_read_q),
      .found_o  (read_found),
      .index_o  (read_ctx)
  );

  // POST FIFO SPACE
  // An in-order record goes through the storage while a stored record is
  // ready. A bypass could otherwise take every place that a stored read
  // needs, and a stored record would wait for ever behind in-order records.
  logic [PostCountBits-1:0] post_count;
  logic rd_pending_q;
  logic bypass;
  logic store;
  logic push;
  logic read_allowed;
  logic read;

  assign bypass = in_valid_i && in_next && !read_found && !rd_pending_q &&
      (32'(post_count) < PostDepth);
  assign store = in_valid_i && !bypass;
  assign push = rd_pending_q || bypass;
  assign read_allowed = (32'(post_count) + 32'(rd_pending_q)) < PostDepth;
  assign read = read_found && read_allowed;

  // CONTEXT UPDATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_q <= '0;
      present_q <= '0;
      last_read_q <= CtxIdxBits'(NUM_CTX - 1);
      rd_pending_q <= 1'b0;
    end else begin
      for (int unsigned c = 0; c < NUM_CTX; c++) begin
        if (restart_i[c]) begin
          expected_q[c] <= '0;
          present_q[c]  <= '0;
        end else begin
          if ((bypass && 32'(in_ctx) == c) || (read && 32'(read_ctx) == c)) begin
            expected_q[c] <= (expected_q[c] + 1'b1) & seq_mask[c];
          end
          if (store && 32'(in_ctx) == c) present_q[c][in_idx] <= 1'b1;
          if (read && 32'(read_ctx) == c) present_q[c][expected_q[c][IdxBits-1:0]] <= 1'b0;
        end
      end
      if (read) last_read_q <= read_ctx;
      rd_pending_q <= read;
    end
  end

  // STORAGE
  logic [RamAddrBits-1:0] write_addr;
  logic [RamAddrBits-1:0] read_addr;
  payload_t write_payload;
  payload_t read_payload;
  logic [CtxIdxBits-1:0] rd_ctx_q;
  logic [IndexBits-1:0] rd_seq_q;

  assign write_addr = RamAddrBits'((32'(in_ctx) << IdxBits) | 32'(in_idx));
  assign read_addr = RamAddrBits'((32'(read_ctx) << IdxBits) | 32'(expected_q[read_ctx][IdxBits-1:0]));
  assign write_payload = '{irq: in_entry_i.irq, record: in_entry_i.record};

  slx_ram_1r1w #(
      .Width($bits(payload_t)),
      .Depth(RamDepth)
  ) u_store (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .write_i     (store),
      .write_addr_i(write_addr),
      .write_data_i(write_payload),
      .read_i      (read),
      .read_addr_i (read_addr),
      .read_data_o (read_payload)
  );

  always_ff @(posedge clk_i) begin
    if (read) begin
      rd_ctx_q <= read_ctx;
      rd_seq_q <= expected_q[read_ctx];
    end
  end

  // POST FIFO
  cpl_entry_t push_entry;
  logic push_ready;

  always_comb begin
    if (rd_pending_q) begin
      push_entry = '{
          ctx: CtxBits'(rd_ctx_q),
          seq: rd_seq_q,
          irq: read_payload.irq,
          record: read_payload.record
      };
    end else begin
      push_entry = in_entry_i;
    end
  end

  slx_fifo #(
      .Depth(PostDepth),
      .T    (cpl_entry_t)
  ) u_post (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(push),
      .push_ready_o(push_ready),
      .push_data_i (push_entry),
      .pop_valid_o (out_valid_o),
      .pop_ready_i (out_ready_i),
      .pop_data_o  (out_entry_o),
      .count_o     (post_count),
      .full_o      (),
      .empty_o     ()
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [NUM_CTX-1:0][IndexBits-1:0] posted_next_q;  // sequence the next output must carry
  logic out_take;
  logic [CtxIdxBits-1:0] out_ctx;
  logic [IndexBits-1:0] in_distance;  // sequence steps ahead of the expected one

  assign in_distance = (in_entry_i.seq - expected_q[in_ctx]) & seq_mask[in_ctx];

  assign out_take = out_valid_o && out_ready_i;
  assign out_ctx = CtxIdxBits'(out_entry_o.ctx);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      posted_next_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NUM_CTX; c++) begin
        if (restart_i[c]) posted_next_q[c] <= '0;
        else if (out_take && 32'(out_ctx) == c)
          posted_next_q[c] <= (posted_next_q[c] + 1'b1) & seq_mask[c];
      end
    end
  end

  // A ready stored record is read within NUM_CTX cycles that have a post
  // FIFO place free after the pending read.
  logic post_space;
  logic [NUM_CTX-1:0][CtxIdxBits:0] passed_over_q;  // such cycles spent ready

  assign post_space = (32'(post_count) + 32'(rd_pending_q)) < PostDepth;

  for (genvar c = 0; c < NUM_CTX; c++) begin : gen_turn
    logic read_here;
    logic turn_due;

    assign read_here = read && 32'(read_ctx) == c;
    assign turn_due  = ready_vec[c] && post_space && 32'(passed_over_q[c]) == NUM_CTX - 1;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) passed_over_q[c] <= '0;
      else if (!ready_vec[c] || restart_i[c] || read_here) passed_over_q[c] <= '0;
      else if (post_space) passed_over_q[c] <= passed_over_q[c] + 1'b1;
    end

    `SLX_ASSERT(StoredReadInTurn, turn_due |-> read_here, clk_i, rst_ni)
  end

  `SLX_ASSERT(InContextInRange, !in_valid_i || 32'(in_entry_i.ctx) < NUM_CTX, clk_i, rst_ni)
  `SLX_ASSERT(InSequenceInRing, !in_valid_i || (in_entry_i.seq & ~seq_mask[in_ctx]) == '0, clk_i,
              rst_ni)
  `SLX_ASSERT_IMM(InNotDuplicate, !in_valid_i || !present_q[in_ctx][in_idx], clk_i, rst_ni)
  `SLX_ASSERT(InWithinShare, !in_valid_i || 32'(in_distance) < Share, clk_i, rst_ni)
  `SLX_ASSERT(PushFits, !push || push_ready, clk_i, rst_ni)
  `SLX_ASSERT_IMM(PostedInOrder, !out_take || out_entry_o.seq == posted_next_q[out_ctx], clk_i,
                  rst_ni)
  `SLX_ASSERT_HANDSHAKE(OutStable, out_valid_o, out_ready_i, out_entry_o, clk_i, rst_ni)
`endif

  /* verilator lint_on PINCONNECTEMPTY */

endmodule
