// Cover points of the staging unit test.
module slx_stage_cover
  import slx_pkg::*;
#(
    parameter int unsigned NUM_CTX = 8
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      disp_valid_i,
    input logic                      disp_ready_o,
    input logic        [NUM_CTX-1:0] abort_i,
    input logic                      rd_req_valid_o,
    input logic                      rd_req_ready_i,
    input logic                      job_valid_o,
    input slx_staged_t               job_o,
    input logic                      job_take_i,
    input logic                      release_i,
    input logic                      cancel_valid_o,
    input logic                      cancel_ready_i,
    input logic                      key_req_valid_o,
    input logic                      key_grant_i
);

  logic taken;
  assign taken = job_valid_o && job_take_i;

  // Verible would put every bin of a coverpoint on one line, so the
  // covergroups are left out of formatting.
  // verilog_format: off
  // STAGED JOBS
  covergroup slx_stage_job_cg;
    status: coverpoint job_o.op_status iff (taken) {
      bins done = {ST_DONE};
      bins zero_operand = {ST_ZERO_OPERAND};
      bins range_error = {ST_RANGE_ERROR};
      bins read_error = {ST_READ_ERROR};
      bins key_error = {ST_KEY_ERROR};
    }
    opcode: coverpoint job_o.job.opcode iff (taken) {
      bins xgcd = {OP_XGCD};
      bins inv = {OP_INV};
    }
    power: coverpoint job_o.power != 0 iff (taken && job_o.op_status == ST_DONE) {
      bins odd = {1'b0};
      bins even = {1'b1};
    }
    swap: coverpoint job_o.swap iff (taken && job_o.op_status == ST_DONE);
    status_opcode: cross status, opcode;
    power_swap: cross power, swap;
  endgroup

  // HANDSHAKES AND ABORTS
  covergroup slx_stage_flow_cg;
    dispatch: coverpoint {disp_valid_i, disp_ready_o} {
      bins stalled = {2'b10};
      bins taken = {2'b11};
    }
    read: coverpoint {rd_req_valid_o, rd_req_ready_i} {
      bins stalled = {2'b10};
      bins taken = {2'b11};
    }
    held: coverpoint job_valid_o && !job_take_i;
    abort: coverpoint |abort_i;
    abort_loading: coverpoint |abort_i && rd_req_valid_o {
      bins hit = {1'b1};
    }
    released: coverpoint release_i;
    cancel: coverpoint {cancel_valid_o, cancel_ready_i} {
      bins stalled = {2'b10};
      bins taken = {2'b11};
    }
    key_request: coverpoint {key_req_valid_o, key_grant_i} {
      bins waiting = {2'b10};
      bins granted = {2'b11};
    }
  endgroup
  // verilog_format: on

  slx_stage_job_cg  job_cg = new();
  slx_stage_flow_cg flow_cg = new();

  always @(posedge clk_i) begin
    if (rst_ni) begin
      job_cg.sample();
      flow_cg.sample();
    end
  end

endmodule

bind slx_stage slx_stage_cover #(
    .NUM_CTX(NUM_CTX)
) stage_cover (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .disp_valid_i(disp_valid_i),
    .disp_ready_o(disp_ready_o),
    .abort_i(abort_i),
    .rd_req_valid_o(rd_req_valid_o),
    .rd_req_ready_i(rd_req_ready_i),
    .job_valid_o(job_valid_o),
    .job_o(job_o),
    .job_take_i(job_take_i),
    .release_i(release_i),
    .cancel_valid_o(cancel_valid_o),
    .cancel_ready_i(cancel_ready_i),
    .key_req_valid_o(key_req_valid_o),
    .key_grant_i(key_grant_i)
);
