// Cover points of the DMA unit test.
module slx_dma_cover
  import slx_axi_pkg::*;
#(
    parameter int unsigned NR = 3
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input axi_req_t              axi_req_o,
    input axi_rsp_t              axi_rsp_i,
    input logic         [NR-1:0] rd_req_valid_i,
    input logic         [NR-1:0] rd_req_ready_o,
    input logic                  wr_req_valid_i,
    input logic                  wr_req_ready_o,
    input logic                  wr_done_valid_o,
    input dma_wr_done_t          wr_done_o
);

  logic read_beat;
  logic write_response;
  assign read_beat = axi_rsp_i.r_valid && axi_req_o.r_ready;
  assign write_response = axi_rsp_i.b_valid && axi_req_o.b_ready;

  // Verible would put every bin of a coverpoint on one line, so the
  // covergroups are left out of formatting.
  // verilog_format: off
  // AXI RESPONSES
  covergroup slx_dma_axi_cg;
    read_resp: coverpoint axi_rsp_i.r.resp iff (read_beat) {
      bins okay = {RESP_OKAY};
      bins slverr = {RESP_SLVERR};
      bins decerr = {RESP_DECERR};
    }
    read_last: coverpoint axi_rsp_i.r.last iff (read_beat);
    read_error_place: cross read_resp, read_last;
    write_resp: coverpoint axi_rsp_i.b.resp iff (write_response) {
      bins okay = {RESP_OKAY};
      bins slverr = {RESP_SLVERR};
      bins decerr = {RESP_DECERR};
    }
    ar_stall: coverpoint axi_req_o.ar_valid && !axi_rsp_i.ar_ready {
      bins hit = {1'b1};
    }
    aw_stall: coverpoint axi_req_o.aw_valid && !axi_rsp_i.aw_ready {
      bins hit = {1'b1};
    }
    w_stall: coverpoint axi_req_o.w_valid && !axi_rsp_i.w_ready {
      bins hit = {1'b1};
    }
  endgroup

  // CLIENTS
  covergroup slx_dma_grant_cg with function sample (int unsigned client);
    granted: coverpoint client {
      bins client[] = {[0 : NR - 1]};
    }
  endgroup

  covergroup slx_dma_client_cg;
    contention: coverpoint $countones(rd_req_valid_i) > 1 {
      bins hit = {1'b1};
    }
    write_request: coverpoint {wr_req_valid_i, wr_req_ready_o} {
      bins stalled = {2'b10};
      bins taken = {2'b11};
    }
    write_done: coverpoint wr_done_o.error iff (wr_done_valid_o);
  endgroup
  // verilog_format: on

  slx_dma_axi_cg axi_cg = new();
  slx_dma_grant_cg grant_cg = new();
  slx_dma_client_cg client_cg = new();

  always @(posedge clk_i) begin
    if (rst_ni) begin
      axi_cg.sample();
      client_cg.sample();
      for (int c = 0; c < NR; c++) begin
        if (rd_req_valid_i[c] && rd_req_ready_o[c]) grant_cg.sample(c);
      end
    end
  end

endmodule

bind slx_dma slx_dma_cover #(
    .NR(NR)
) dma_cover (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .axi_req_o(axi_req_o),
    .axi_rsp_i(axi_rsp_i),
    .rd_req_valid_i(rd_req_valid_i),
    .rd_req_ready_o(rd_req_ready_o),
    .wr_req_valid_i(wr_req_valid_i),
    .wr_req_ready_o(wr_req_ready_o),
    .wr_done_valid_o(wr_done_valid_o),
    .wr_done_o(wr_done_o)
);
