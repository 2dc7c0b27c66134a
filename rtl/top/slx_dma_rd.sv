// DMA read engine: client arbitration, AR bursts and in-order routing of R beats.
`include "slx_assert.svh"

module slx_dma_rd #(
    parameter int unsigned NUM_CLIENTS = 3
) (
    input logic clk_i,
    input logic rst_ni,
    input logic active_i, // low in reset and in the first cycle after it

    // AR and R channels
    output logic                   ar_valid_o,
    output slx_axi_pkg::axi_addr_t ar_o,
    input  logic                   ar_ready_i,
    input  logic                   r_valid_i,
    input  slx_axi_pkg::axi_r_t    r_i,
    output logic                   r_ready_o,

    // clients
    input  logic                      [NUM_CLIENTS-1:0] rd_req_valid_i,
    input  slx_axi_pkg::dma_rd_req_t  [NUM_CLIENTS-1:0] rd_req_i,
    output logic                      [NUM_CLIENTS-1:0] rd_req_ready_o,
    output logic                                        rd_beat_valid_o,
    output slx_axi_pkg::dma_rd_beat_t                   rd_beat_o
);

  import slx_axi_pkg::*;

  // Status outputs of the FIFOs and the splitter that are not needed stay open.
  /* verilator lint_off PINCONNECTEMPTY */

  localparam int unsigned ClientIdxBits = (NUM_CLIENTS > 1) ? $clog2(NUM_CLIENTS) : 1;
  localparam int unsigned BurstCountBits = $clog2(MaxBurst);

  typedef struct packed {
    logic [ClientBits-1:0] client;
    logic [ClientTagBits-1:0] tag;
  } meta_t;

  typedef struct packed {
    meta_t meta;
    logic [XferBeatsBits-1:0] first;
    logic [BurstCountBits-1:0] len;
    logic last;  // final burst of the client request
  } track_t;

  // CLIENT ARBITRATION
  // Round robin, starting after the client granted last.
  logic [NUM_CLIENTS-1:0] grant;
  logic [ClientIdxBits-1:0] grant_idx;
  logic [ClientIdxBits-1:0] last_grant_q;
  logic queue_ready;
  logic queue_push;

  logic grant_found;

  slx_rr_pick #(
      .N(NUM_CLIENTS)
  ) u_grant_pick (
      .request_i(rd_req_valid_i),
      .last_i   (last_grant_q),
      .found_o  (grant_found),
      .index_o  (grant_idx)
  );

  assign grant = grant_found ? (NUM_CLIENTS'(1) << grant_idx) : '0;

  assign rd_req_ready_o = grant & {NUM_CLIENTS{queue_ready && active_i}};
  assign queue_push = |(rd_req_valid_i & rd_req_ready_o);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_grant_q <= ClientIdxBits'(NUM_CLIENTS - 1);
    end else if (queue_push) begin
      last_grant_q <= grant_idx;
    end
  end

  // REQUEST QUEUE
  dma_rd_req_t queue_in;
  dma_rd_req_t queue_out;
  logic queue_valid;
  logic queue_pop;

  assign queue_in = rd_req_i[grant_idx];

  slx_fifo #(
      .Depth(2),
      .T    (dma_rd_req_t)
  ) u_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(queue_push),
      .push_ready_o(queue_ready),
      .push_data_i (queue_in),
      .pop_valid_o (queue_valid),
      .pop_ready_i (queue_pop),
      .pop_data_o  (queue_out),
      .count_o     (),
      .full_o      (),
      .empty_o     ()
  );

  // BURST SPLIT
  logic burst_valid;
  logic [AddrBits-1:0] burst_addr;
  logic [LenBits-1:0] burst_len;
  logic [XferBeatsBits-1:0] burst_first;
  logic burst_last;
  meta_t burst_meta;
  logic burst_ready;

  slx_dma_split #(
      .T(meta_t)
  ) u_split (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_valid_i  (queue_valid),
      .req_addr_i   (queue_out.addr),
      .req_beats_i  (queue_out.beats),
      .req_meta_i   ({queue_out.client, queue_out.tag}),
      .req_ready_o  (queue_pop),
      .burst_valid_o(burst_valid),
      .burst_addr_o (burst_addr),
      .burst_len_o  (burst_len),
      .burst_first_o(burst_first),
      .burst_last_o (burst_last),
      .burst_meta_o (burst_meta),
      .burst_ready_i(burst_ready)
  );

  // AR REGISTER
  // A burst enters the tracking FIFO when it is loaded here, so the FIFO depth
  // bounds the bursts in flight, the one waiting on AR included.
  logic ar_valid_q;
  axi_addr_t ar_q;
  logic track_ready;
  logic track_push;
  track_t track_in;

  assign burst_ready = (!ar_valid_q || ar_ready_i) && track_ready;
  assign track_push = burst_valid && burst_ready;

  assign track_in = '{
          meta: burst_meta,
          first: burst_first,
          len: BurstCountBits'(burst_len),
          last: burst_last
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
    end else if (!ar_valid_q || ar_ready_i) begin
      ar_valid_q <= track_push;
    end
  end

  always_ff @(posedge clk_i) begin
    if (track_push) ar_q <= dma_burst(burst_addr, burst_len);
  end

  assign ar_valid_o = ar_valid_q;
  assign ar_o = ar_q;

  // TRACKING FIFO
  track_t track_head;
  logic track_valid;
  logic [$clog2(MaxOutstanding + 1)-1:0] track_count;
  logic r_beat;
  logic r_last;

  assign r_ready_o = active_i;
  assign r_beat = r_valid_i && r_ready_o;
  assign r_last = r_beat && r_i.last;

  slx_fifo #(
      .Depth(MaxOutstanding),
      .T    (track_t)
  ) u_track (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(track_push),
      .push_ready_o(track_ready),
      .push_data_i (track_in),
      .pop_valid_o (track_valid),
      .pop_ready_i (r_last),
      .pop_data_o  (track_head),
      .count_o     (track_count),
      .full_o      (),
      .empty_o     ()
  );

  // BEAT ROUTING
  logic [BurstCountBits-1:0] beat_q;
  logic beat_valid_q;
  dma_rd_beat_t beat_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
      beat_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= r_beat;
      if (r_last) beat_q <= '0;
      else if (r_beat) beat_q <= beat_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_beat) begin
      beat_out_q <= '{
          client: track_head.meta.client,
          tag: track_head.meta.tag,
          beat: track_head.first + XferBeatsBits'(beat_q),
          data: r_i.data,
          error: r_i.resp[1],
          last: track_head.last && r_i.last
      };
    end
  end

  assign rd_beat_valid_o = beat_valid_q;
  assign rd_beat_o = beat_out_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [$clog2(MaxOutstanding + 1)-1:0] outstanding_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      if ((ar_valid_o && ar_ready_i) && !r_last) outstanding_q <= outstanding_q + 1'b1;
      if (!(ar_valid_o && ar_ready_i) && r_last) outstanding_q <= outstanding_q - 1'b1;
    end
  end

  for (genvar c = 0; c < NUM_CLIENTS; c++) begin : gen_client_asserts
    `SLX_ASSERT_HANDSHAKE(ClientRequestStable, rd_req_valid_i[c], rd_req_ready_o[c], rd_req_i[c],
                          clk_i, rst_ni)
  end
  `SLX_ASSERT(OneGrant, $onehot0(rd_req_ready_o), clk_i, rst_ni)
  `SLX_ASSERT_HANDSHAKE(ArStable, ar_valid_o, ar_ready_i, ar_o, clk_i, rst_ni)
  `SLX_ASSERT_IMM(OutstandingBound, 32'(outstanding_q) <= MaxOutstanding, clk_i, rst_ni)
  `SLX_ASSERT(OutstandingTracked, 32'(outstanding_q) <= 32'(track_count), clk_i, rst_ni)
  `SLX_ASSERT(ReadIdZero, !r_beat || r_i.id == '0, clk_i, rst_ni)
  `SLX_ASSERT(BeatHasBurst, !r_beat || track_valid, clk_i, rst_ni)
  `SLX_ASSERT(LastMatchesLength, !r_beat || (r_i.last == (beat_q == track_head.len)), clk_i, rst_ni)
  `SLX_ASSERT(NoTransferInReset, active_i || (!r_beat && rd_req_ready_o == '0), clk_i, 1'b1)
`endif

  /* verilator lint_on PINCONNECTEMPTY */

endmodule
