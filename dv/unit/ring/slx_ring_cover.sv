// Cover points of the ring unit test.
module slx_ring_cover
  import slx_pkg::*;
#(
    parameter int unsigned NUM_CORES = 2,
    parameter int unsigned NUM_CTX   = 8
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input slx_ctx_status_t [  NUM_CTX-1:0] status_o,
    input logic            [  NUM_CTX-1:0] abort_req_i,
    input logic            [  NUM_CTX-1:0] bad_pointer_i,
    input logic                            rd_req_valid_o,
    input logic                            rd_req_ready_i,
    input logic            [NUM_CORES-1:0] disp_valid_o,
    input logic            [NUM_CORES-1:0] disp_ready_i,
    input logic                            err_valid_o,
    input slx_job_t                        err_job_o,
    input logic                            err_ready_i,
    input logic                            record_error_valid_i
);

  // Verible would put every bin of a coverpoint on one line, so the
  // covergroups are left out of formatting.
  // verilog_format: off
  // CONTEXT STATES
  covergroup slx_ring_state_cg with function sample (slx_ctx_state_e state, logic idle);
    state: coverpoint state {
      bins disabled = {CTX_DISABLED};
      bins active = {CTX_ACTIVE};
      bins aborting = {CTX_ABORTING};
      bins error = {CTX_ERROR};
    }
    idle: coverpoint idle;
    state_idle: cross state, idle;
  endgroup

  // REQUESTS AND EVENTS
  covergroup slx_ring_flow_cg;
    fetch: coverpoint {rd_req_valid_o, rd_req_ready_i} {
      bins stalled = {2'b10};
      bins taken = {2'b11};
    }
    dispatch: coverpoint {|disp_valid_o, |(disp_valid_o & disp_ready_i)} {
      bins stalled = {2'b10};
      bins taken = {2'b11};
    }
    abort: coverpoint |abort_req_i;
    bad_pointer: coverpoint |bad_pointer_i;
    record_error: coverpoint record_error_valid_i;
  endgroup

  // DESCRIPTOR CHECKS
  covergroup slx_ring_error_cg;
    status: coverpoint err_job_o.status iff (err_valid_o && err_ready_i) {
      bins bad_opcode = {ST_BAD_OPCODE};
      bins bad_width = {ST_BAD_WIDTH};
      bins bad_buffer = {ST_BAD_BUFFER};
      bins reserved_set = {ST_RESERVED_SET};
      bins desc_error = {ST_DESC_ERROR};
      bins aborted = {ST_ABORTED};
    }
    stall: coverpoint err_ready_i iff (err_valid_o);
  endgroup
  // verilog_format: on

  slx_ring_state_cg state_cg = new();
  slx_ring_flow_cg  flow_cg = new();
  slx_ring_error_cg error_cg = new();

  always @(posedge clk_i) begin
    if (rst_ni) begin
      for (int c = 0; c < NUM_CTX; c++) state_cg.sample(status_o[c].state, status_o[c].idle);
      flow_cg.sample();
      error_cg.sample();
    end
  end

endmodule

bind slx_ring slx_ring_cover #(
    .NUM_CORES(NUM_CORES),
    .NUM_CTX  (NUM_CTX)
) ring_cover (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .status_o(status_o),
    .abort_req_i(abort_req_i),
    .bad_pointer_i(bad_pointer_i),
    .rd_req_valid_o(rd_req_valid_o),
    .rd_req_ready_i(rd_req_ready_i),
    .disp_valid_o(disp_valid_o),
    .disp_ready_i(disp_ready_i),
    .err_valid_o(err_valid_o),
    .err_job_o(err_job_o),
    .err_ready_i(err_ready_i),
    .record_error_valid_i(record_error_valid_i)
);
