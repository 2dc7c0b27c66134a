// Splits one DMA request into INCR bursts of at most 16 beats within 4 KiB pages.
`include "slx_assert.svh"

module slx_dma_split #(
    parameter type T = logic  // request metadata carried with every burst
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                                  req_valid_i,
    input  logic [     slx_axi_pkg::AddrBits-1:0] req_addr_i,
    input  logic [slx_axi_pkg::XferBeatsBits-1:0] req_beats_i,
    input  T                                      req_meta_i,
    output logic                                  req_ready_o,

    output logic                                  burst_valid_o,
    output logic [     slx_axi_pkg::AddrBits-1:0] burst_addr_o,
    output logic [      slx_axi_pkg::LenBits-1:0] burst_len_o,    // beats minus one
    output logic [slx_axi_pkg::XferBeatsBits-1:0] burst_first_o,  // index of its first beat
    output logic                                  burst_last_o,   // final burst of the request
    output T                                      burst_meta_o,
    input  logic                                  burst_ready_i
);

  import slx_axi_pkg::*;

  localparam int unsigned PageBits = 12;
  localparam int unsigned PageBeatBits = PageBits - 4;  // beats in a 4 KiB page
  localparam int unsigned PageNumBits = AddrBits - PageBits;
  localparam int unsigned HalfBits = PageNumBits / 2;
  localparam int unsigned BurstBits = $clog2(MaxBurst) + 1;

  // REQUEST STATE
  logic                     busy_q;
  logic [  PageNumBits-1:0] page_q;
  logic [ PageBeatBits-1:0] offset_q;  // beat within the page
  logic [XferBeatsBits-1:0] remaining_q;
  logic [XferBeatsBits-1:0] index_q;
  T                         meta_q;

  // BURST SIZE
  logic [   PageBeatBits:0] to_page;
  logic [    BurstBits-1:0] beats;
  logic [   PageBeatBits:0] offset_sum;
  logic                     last;
  logic                     advance;

  always_comb begin
    to_page = {1'b1, {PageBeatBits{1'b0}}} - {1'b0, offset_q};
    beats   = BurstBits'(MaxBurst);
    if (remaining_q < XferBeatsBits'(MaxBurst)) beats = BurstBits'(remaining_q);
    if ((PageBeatBits + 1)'(beats) > to_page) beats = BurstBits'(to_page);
  end

  assign offset_sum = {1'b0, offset_q} + (PageBeatBits + 1)'(beats);
  assign last = (remaining_q == XferBeatsBits'(beats));

  // PAGE STEP
  // The page number plus one is taken from registers, so that burst_ready_i only
  // drives a select. Both the loaded page and the current page are stepped
  // every cycle without a select, because Yosys would otherwise share one
  // incrementer behind the load mux. The current-page value lags page_q by one
  // cycle, which is safe because a crossing is never followed by another in
  // the next burst.
  logic                   page_cross;
  logic                   load;
  logic                   loaded_q;
  logic [PageNumBits-1:0] req_step_q;
  logic [PageNumBits-1:0] page_step_q;
  logic [PageNumBits-1:0] page_step;

  function automatic logic [PageNumBits-1:0] page_plus_one(input logic [PageNumBits-1:0] page);
    logic [PageNumBits-1:0] stepped;
    stepped[HalfBits-1:0] = page[HalfBits-1:0] + 1'b1;
    stepped[PageNumBits-1:HalfBits] = page[PageNumBits-1:HalfBits] +
        (PageNumBits - HalfBits)'(&page[HalfBits-1:0]);
    return stepped;
  endfunction

  assign page_cross = offset_sum[PageBeatBits];
  assign load = req_ready_o && req_valid_i;
  assign page_step = loaded_q ? req_step_q : page_step_q;

  always_ff @(posedge clk_i) begin
    req_step_q  <= page_plus_one(req_addr_i[AddrBits-1:PageBits]);
    page_step_q <= page_plus_one(page_q);
  end

  // HANDSHAKES
  assign burst_valid_o = busy_q;
  assign burst_addr_o = {page_q, offset_q, 4'b0000};
  assign burst_len_o = LenBits'(beats - 1'b1);
  assign burst_first_o = index_q;
  assign burst_last_o = last;
  assign burst_meta_o = meta_q;

  assign advance = busy_q && burst_ready_i;
  assign req_ready_o = !busy_q || (advance && last);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q   <= 1'b0;
      loaded_q <= 1'b0;
    end else begin
      if (req_ready_o) busy_q <= req_valid_i;
      loaded_q <= load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      page_q <= req_addr_i[AddrBits-1:PageBits];
      offset_q <= req_addr_i[PageBits-1:4];
      remaining_q <= req_beats_i;
      index_q <= '0;
      meta_q <= req_meta_i;
    end else if (advance) begin
      if (page_cross) page_q <= page_step;
      offset_q <= offset_sum[PageBeatBits-1:0];
      remaining_q <= remaining_q - XferBeatsBits'(beats);
      index_q <= index_q + XferBeatsBits'(beats);
    end
  end

  // ASSERTIONS
  `SLX_ASSERT(RequestNotEmpty, !(req_valid_i && req_ready_o) || req_beats_i != '0, clk_i, rst_ni)
  `SLX_ASSERT(RequestAligned, !(req_valid_i && req_ready_o) || req_addr_i[3:0] == '0, clk_i, rst_ni)
  `SLX_ASSERT_IMM(BurstWithinPage,
                  !busy_q || (beats != '0 && (PageBeatBits + 1)'(beats) <= to_page), clk_i, rst_ni)
  `SLX_ASSERT_IMM(BurstWithinRequest, !busy_q || XferBeatsBits'(beats) <= remaining_q, clk_i,
                  rst_ni)
  `SLX_ASSERT_IMM(PageStepReady, !(busy_q && page_cross) || page_step == page_plus_one(page_q),
                  clk_i, rst_ni)
  `SLX_ASSERT_HANDSHAKE(BurstStable, burst_valid_o, burst_ready_i, {
                        burst_addr_o, burst_len_o, burst_first_o, burst_last_o}, clk_i, rst_ni)

endmodule
