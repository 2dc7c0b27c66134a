// Cover points of the completion unit test.
module slx_cpl_cover
  import slx_pkg::*;
#(
    parameter int unsigned NUM_CORES = 2,
    parameter int unsigned NUM_CTX   = 8
) (
    input logic                                      clk_i,
    input logic                                      rst_ni,
    input logic                      [NUM_CORES-1:0] res_done_valid_i,
    input slx_result_t               [NUM_CORES-1:0] res_done_i,
    input logic                      [NUM_CORES-1:0] res_done_ready_o,
    input logic                                      key_valid_o,
    input logic                                      key_ready_i,
    input logic                                      key_last_o,
    input slx_status_e                               key_status_o,
    input logic                                      key_drop_i,
    input logic                                      err_valid_i,
    input slx_job_t                                  err_job_i,
    input logic                                      err_ready_o,
    input logic                                      wr_done_valid_i,
    input slx_axi_pkg::dma_wr_done_t                 wr_done_i,
    input logic                                      record_error_valid_o,
    input logic                      [  NUM_CTX-1:0] irq_done_o,
    input logic                      [  NUM_CTX-1:0] irq_error_o,
    input logic                                      count_rerun_o,
    input logic                                      count_fault_o
);

  // Verible would put every bin of a coverpoint on one line, so the
  // covergroups are left out of formatting.
  // verilog_format: off
  // CORE RESULTS
  covergroup slx_cpl_result_cg with function sample (int unsigned core, slx_result_t result);
    core: coverpoint core {
      bins core[] = {[0 : NUM_CORES - 1]};
    }
    status: coverpoint result.status {
      bins done = {ST_DONE};
      bins not_invertible = {ST_NOT_INVERTIBLE};
      bins zero_operand = {ST_ZERO_OPERAND};
      bins range_error = {ST_RANGE_ERROR};
      bins aborted = {ST_ABORTED};
      bins fault = {ST_FAULT};
    }
    secret: coverpoint result.job.secret;
    rerun: coverpoint result.rerun;
    status_secret: cross status, secret;
  endgroup

  // ERRORS, SECRET RESULTS AND EVENTS
  covergroup slx_cpl_flow_cg;
    error_status: coverpoint err_job_i.status iff (err_valid_i && err_ready_o) {
      bins bad_opcode = {ST_BAD_OPCODE};
      bins bad_width = {ST_BAD_WIDTH};
      bins bad_buffer = {ST_BAD_BUFFER};
      bins reserved_set = {ST_RESERVED_SET};
      bins desc_error = {ST_DESC_ERROR};
    }
    cancel_key: coverpoint err_job_i.key_valid iff (err_valid_i && err_ready_o &&
                                                    err_job_i.status == ST_ABORTED &&
                                                    err_job_i.secret) {
      bins not_granted = {1'b0};
      bins granted = {1'b1};
    }
    key_word: coverpoint {key_valid_o, key_ready_i} {
      bins stalled = {2'b10};
      bins taken = {2'b11};
    }
    key_drop: coverpoint key_last_o iff (key_valid_o && key_ready_i && key_drop_i) {
      bins middle = {1'b0};
      bins final_word = {1'b1};
    }
    key_drop_status: coverpoint key_status_o iff (key_valid_o && key_ready_i && key_drop_i &&
                                                  key_last_o) {
      bins done = {ST_DONE};
      bins zero_operand = {ST_ZERO_OPERAND};
      bins aborted = {ST_ABORTED};
    }
    key_status: coverpoint key_status_o iff (key_valid_o && key_ready_i && key_last_o) {
      bins done = {ST_DONE};
      bins not_invertible = {ST_NOT_INVERTIBLE};
      bins zero_operand = {ST_ZERO_OPERAND};
      bins fault = {ST_FAULT};
      bins aborted = {ST_ABORTED};
    }
    write_error: coverpoint wr_done_i.error iff (wr_done_valid_i);
    record_error: coverpoint record_error_valid_o;
    irq_done: coverpoint |irq_done_o;
    irq_error: coverpoint |irq_error_o;
    rerun_count: coverpoint count_rerun_o;
    fault_count: coverpoint count_fault_o;
  endgroup
  // verilog_format: on

  slx_cpl_result_cg result_cg = new();
  slx_cpl_flow_cg   flow_cg = new();

  always @(posedge clk_i) begin
    if (rst_ni) begin
      for (int c = 0; c < NUM_CORES; c++) begin
        if (res_done_valid_i[c] && res_done_ready_o[c]) result_cg.sample(c, res_done_i[c]);
      end
      flow_cg.sample();
    end
  end

endmodule

bind slx_cpl slx_cpl_cover #(
    .NUM_CORES(NUM_CORES),
    .NUM_CTX  (NUM_CTX)
) cpl_cover (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .res_done_valid_i(res_done_valid_i),
    .res_done_i(res_done_i),
    .res_done_ready_o(res_done_ready_o),
    .key_valid_o(key_valid_o),
    .key_ready_i(key_ready_i),
    .key_last_o(key_last_o),
    .key_status_o(key_status_o),
    .key_drop_i(key_drop_i),
    .err_valid_i(err_valid_i),
    .err_job_i(err_job_i),
    .err_ready_o(err_ready_o),
    .wr_done_valid_i(wr_done_valid_i),
    .wr_done_i(wr_done_i),
    .record_error_valid_o(record_error_valid_o),
    .irq_done_o(irq_done_o),
    .irq_error_o(irq_error_o),
    .count_rerun_o(count_rerun_o),
    .count_fault_o(count_fault_o)
);
