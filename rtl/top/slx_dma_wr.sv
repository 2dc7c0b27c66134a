// DMA write engine: request queue, AW bursts, W streaming and B response counting.
`include "slx_assert.svh"

module slx_dma_wr (
    input logic clk_i,
    input logic rst_ni,
    input logic active_i, // low in reset and in the first cycle after it

    // AW, W and B channels
    output logic                   aw_valid_o,
    output slx_axi_pkg::axi_addr_t aw_o,
    input  logic                   aw_ready_i,
    output logic                   w_valid_o,
    output slx_axi_pkg::axi_w_t    w_o,
    input  logic                   w_ready_i,
    input  logic                   b_valid_i,
    input  slx_axi_pkg::axi_b_t    b_i,
    output logic                   b_ready_o,

    // write client
    input  logic                                                  wr_req_valid_i,
    input  slx_axi_pkg::dma_wr_req_t                              wr_req_i,
    output logic                                                  wr_req_ready_o,
    input  logic                                                  wr_data_valid_i,
    input  logic                      [slx_axi_pkg::DataBits-1:0] wr_data_i,
    output logic                                                  wr_data_ready_o,
    output logic                                                  wr_done_valid_o,
    output slx_axi_pkg::dma_wr_done_t                             wr_done_o
);

  import slx_axi_pkg::*;

  // Status outputs of the FIFOs and the splitter that are not needed stay open.
  /* verilator lint_off PINCONNECTEMPTY */

  localparam int unsigned BurstCountBits = $clog2(MaxBurst);
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned WburstDepth = 4;

  typedef struct packed {
    logic [ClientTagBits-1:0] tag;
    logic last;  // final burst of the request
  } btrack_t;

  typedef struct packed {
    logic [DataBits-1:0] data;
    logic last;
  } wbeat_t;

  // REQUEST QUEUE
  dma_wr_req_t queue_out;
  logic queue_ready;
  logic queue_valid;
  logic queue_pop;

  slx_fifo #(
      .Depth(QueueDepth),
      .T    (dma_wr_req_t)
  ) u_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(wr_req_valid_i && active_i),
      .push_ready_o(queue_ready),
      .push_data_i (wr_req_i),
      .pop_valid_o (queue_valid),
      .pop_ready_i (queue_pop),
      .pop_data_o  (queue_out),
      .count_o     (),
      .full_o      (),
      .empty_o     ()
  );

  assign wr_req_ready_o = queue_ready && active_i;

  // BURST SPLIT
  logic burst_valid;
  logic [AddrBits-1:0] burst_addr;
  logic [LenBits-1:0] burst_len;
  logic burst_last;
  logic [ClientTagBits-1:0] burst_tag;
  logic burst_ready;

  slx_dma_split #(
      .T(logic [ClientTagBits-1:0])
  ) u_split (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_valid_i  (queue_valid),
      .req_addr_i   (queue_out.addr),
      .req_beats_i  (queue_out.beats),
      .req_meta_i   (queue_out.tag),
      .req_ready_o  (queue_pop),
      .burst_valid_o(burst_valid),
      .burst_addr_o (burst_addr),
      .burst_len_o  (burst_len),
      .burst_first_o(),
      .burst_last_o (burst_last),
      .burst_meta_o (burst_tag),
      .burst_ready_i(burst_ready)
  );

  // AW REGISTER
  // Loading a burst here opens it for W beats as well, so W runs ahead of AW by
  // at most the one burst waiting on this register.
  logic aw_valid_q;
  axi_addr_t aw_q;
  logic wburst_ready;
  logic btrack_ready;
  logic aw_load;

  assign burst_ready = (!aw_valid_q || aw_ready_i) && wburst_ready && btrack_ready;
  assign aw_load = burst_valid && burst_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
    end else if (!aw_valid_q || aw_ready_i) begin
      aw_valid_q <= aw_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_load) aw_q <= dma_burst(burst_addr, burst_len);
  end

  assign aw_valid_o = aw_valid_q;
  assign aw_o = aw_q;

  // W BURSTS
  logic [BurstCountBits-1:0] wburst_len;
  logic wburst_valid;
  logic wburst_pop;

  slx_fifo #(
      .Depth(WburstDepth),
      .T    (logic [BurstCountBits-1:0])
  ) u_wburst (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(aw_load),
      .push_ready_o(wburst_ready),
      .push_data_i (BurstCountBits'(burst_len)),
      .pop_valid_o (wburst_valid),
      .pop_ready_i (wburst_pop),
      .pop_data_o  (wburst_len),
      .count_o     (),
      .full_o      (),
      .empty_o     ()
  );

  // W BEATS
  logic [BurstCountBits-1:0] wbeat_q;
  logic wout_ready;
  logic data_take;
  wbeat_t wout_in;
  wbeat_t wout_head;

  assign wr_data_ready_o = active_i && wburst_valid && wout_ready;
  assign data_take = wr_data_valid_i && wr_data_ready_o;
  assign wburst_pop = data_take && (wbeat_q == wburst_len);
  assign wout_in = '{data: wr_data_i, last: wbeat_q == wburst_len};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) wbeat_q <= '0;
    else if (wburst_pop) wbeat_q <= '0;
    else if (data_take) wbeat_q <= wbeat_q + 1'b1;
  end

  slx_fifo #(
      .Depth(2),
      .T    (wbeat_t)
  ) u_wout (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(data_take),
      .push_ready_o(wout_ready),
      .push_data_i (wout_in),
      .pop_valid_o (w_valid_o),
      .pop_ready_i (w_ready_i),
      .pop_data_o  (wout_head),
      .count_o     (),
      .full_o      (),
      .empty_o     ()
  );

  assign w_o = '{data: wout_head.data, strb: '1, last: wout_head.last};

  // B RESPONSES
  btrack_t btrack_head;
  logic btrack_valid;
  logic [$clog2(MaxOutstanding + 1)-1:0] btrack_count;
  logic b_take;
  logic error_q;
  logic done_valid_q;
  dma_wr_done_t done_q;

  assign b_ready_o = active_i;
  assign b_take = b_valid_i && b_ready_o;

  slx_fifo #(
      .Depth(MaxOutstanding),
      .T    (btrack_t)
  ) u_btrack (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(aw_load),
      .push_ready_o(btrack_ready),
      .push_data_i ('{tag: burst_tag, last: burst_last}),
      .pop_valid_o (btrack_valid),
      .pop_ready_i (b_take),
      .pop_data_o  (btrack_head),
      .count_o     (btrack_count),
      .full_o      (),
      .empty_o     ()
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_q <= 1'b0;
      done_valid_q <= 1'b0;
    end else begin
      done_valid_q <= b_take && btrack_head.last;
      if (b_take) error_q <= btrack_head.last ? 1'b0 : (error_q || b_i.resp[1]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_take && btrack_head.last) begin
      done_q <= '{tag: btrack_head.tag, error: error_q || b_i.resp[1]};
    end
  end

  assign wr_done_valid_o = done_valid_q;
  assign wr_done_o = done_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [$clog2(MaxOutstanding + 1)-1:0] outstanding_q;
  logic signed [4:0] w_ahead_q;  // W bursts started minus AW bursts accepted
  logic w_in_burst_q;
  logic aw_take;
  logic w_first;

  assign aw_take = aw_valid_o && aw_ready_i;
  assign w_first = w_valid_o && w_ready_i && !w_in_burst_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      w_ahead_q <= '0;
      w_in_burst_q <= 1'b0;
    end else begin
      if (aw_take && !b_take) outstanding_q <= outstanding_q + 1'b1;
      if (!aw_take && b_take) outstanding_q <= outstanding_q - 1'b1;
      if (w_first && !aw_take) w_ahead_q <= w_ahead_q + 1'b1;
      if (!w_first && aw_take) w_ahead_q <= w_ahead_q - 1'b1;
      if (w_valid_o && w_ready_i) w_in_burst_q <= !w_o.last;
    end
  end

  `SLX_ASSERT_HANDSHAKE(RequestStable, wr_req_valid_i, wr_req_ready_o, wr_req_i, clk_i, rst_ni)
  `SLX_ASSERT_HANDSHAKE(DataStable, wr_data_valid_i, wr_data_ready_o, wr_data_i, clk_i, rst_ni)
  `SLX_ASSERT_HANDSHAKE(AwStable, aw_valid_o, aw_ready_i, aw_o, clk_i, rst_ni)
  `SLX_ASSERT_HANDSHAKE(WStable, w_valid_o, w_ready_i, w_o, clk_i, rst_ni)
  `SLX_ASSERT_IMM(OutstandingBound, 32'(outstanding_q) <= MaxOutstanding, clk_i, rst_ni)
  `SLX_ASSERT(OutstandingTracked, 32'(outstanding_q) <= 32'(btrack_count), clk_i, rst_ni)
  `SLX_ASSERT(WAheadByOneBurst, w_ahead_q <= 5'sd1, clk_i, rst_ni)
  `SLX_ASSERT(WriteIdZero, !b_take || b_i.id == '0, clk_i, rst_ni)
  `SLX_ASSERT(ResponseHasBurst, !b_take || btrack_valid, clk_i, rst_ni)
  `SLX_ASSERT(NoTransferInReset, active_i || (!b_take && !wr_req_ready_o && !wr_data_ready_o),
              clk_i, 1'b1)
`endif

  /* verilator lint_on PINCONNECTEMPTY */

endmodule
