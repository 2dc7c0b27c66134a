// AXI4 master shared by the descriptor, operand, result and record transfers.
`include "slx_assert.svh"

module slx_dma #(
    parameter int unsigned NUM_CORES = 2,
    localparam int unsigned NR = 1 + NUM_CORES
) (
    input logic clk_i,
    input logic rst_ni,

    output slx_axi_pkg::axi_req_t axi_req_o,
    input  slx_axi_pkg::axi_rsp_t axi_rsp_i,

    // read clients, 0 is slx_ring and 1 + c is the stage of core c
    input  logic                      [NR-1:0] rd_req_valid_i,
    input  slx_axi_pkg::dma_rd_req_t  [NR-1:0] rd_req_i,
    output logic                      [NR-1:0] rd_req_ready_o,
    output logic                               rd_beat_valid_o,
    output slx_axi_pkg::dma_rd_beat_t          rd_beat_o,

    // write client, slx_cpl
    input  logic                                                  wr_req_valid_i,
    input  slx_axi_pkg::dma_wr_req_t                              wr_req_i,
    output logic                                                  wr_req_ready_o,
    input  logic                                                  wr_data_valid_i,
    input  logic                      [slx_axi_pkg::DataBits-1:0] wr_data_i,
    output logic                                                  wr_data_ready_o,
    output logic                                                  wr_done_valid_o,
    output slx_axi_pkg::dma_wr_done_t                             wr_done_o
);

  // ACTIVE FLAG
  // Held low through reset and the cycle after it, so no channel transfers then.
  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) active_q <= 1'b0;
    else active_q <= 1'b1;
  end

  // READ ENGINE
  slx_dma_rd #(
      .NUM_CLIENTS(NR)
  ) u_rd (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .active_i       (active_q),
      .ar_valid_o     (axi_req_o.ar_valid),
      .ar_o           (axi_req_o.ar),
      .ar_ready_i     (axi_rsp_i.ar_ready),
      .r_valid_i      (axi_rsp_i.r_valid),
      .r_i            (axi_rsp_i.r),
      .r_ready_o      (axi_req_o.r_ready),
      .rd_req_valid_i (rd_req_valid_i),
      .rd_req_i       (rd_req_i),
      .rd_req_ready_o (rd_req_ready_o),
      .rd_beat_valid_o(rd_beat_valid_o),
      .rd_beat_o      (rd_beat_o)
  );

  // WRITE ENGINE
  slx_dma_wr u_wr (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .active_i       (active_q),
      .aw_valid_o     (axi_req_o.aw_valid),
      .aw_o           (axi_req_o.aw),
      .aw_ready_i     (axi_rsp_i.aw_ready),
      .w_valid_o      (axi_req_o.w_valid),
      .w_o            (axi_req_o.w),
      .w_ready_i      (axi_rsp_i.w_ready),
      .b_valid_i      (axi_rsp_i.b_valid),
      .b_i            (axi_rsp_i.b),
      .b_ready_o      (axi_req_o.b_ready),
      .wr_req_valid_i (wr_req_valid_i),
      .wr_req_i       (wr_req_i),
      .wr_req_ready_o (wr_req_ready_o),
      .wr_data_valid_i(wr_data_valid_i),
      .wr_data_i      (wr_data_i),
      .wr_data_ready_o(wr_data_ready_o),
      .wr_done_valid_o(wr_done_valid_o),
      .wr_done_o      (wr_done_o)
  );

  // ASSERTIONS
  `SLX_ASSERT_KNOWN(ArValidKnown, axi_req_o.ar_valid, clk_i, rst_ni)
  `SLX_ASSERT_KNOWN(AwValidKnown, axi_req_o.aw_valid, clk_i, rst_ni)
  `SLX_ASSERT_KNOWN(WValidKnown, axi_req_o.w_valid, clk_i, rst_ni)
  `SLX_ASSERT_KNOWN(BeatValidKnown, rd_beat_valid_o, clk_i, rst_ni)
  `SLX_ASSERT_KNOWN(DoneValidKnown, wr_done_valid_o, clk_i, rst_ni)
  `SLX_ASSERT(
      ValidsLowAfterReset,
      active_q || !(axi_req_o.ar_valid || axi_req_o.aw_valid || axi_req_o.w_valid || rd_beat_valid_o || wr_done_valid_o),
      clk_i, 1'b1)

endmodule
