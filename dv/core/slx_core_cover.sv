// Cover points of the core testbench.
module slx_core_cover
  import slx_pkg::*;
  import slx_core_pkg::*;
#(
    parameter int unsigned NX = 8
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  busy_o,
    input logic         [NX-1:0] abort_i,
    input logic                  job_valid_i,
    input slx_staged_t           job_i,
    input logic                  job_take_o,
    input logic                  res_slot_ready_i,
    input logic                  res_done_valid_o,
    input slx_result_t           res_done_o,
    input logic                  res_done_ready_i,
    input slx_dbg_rsp_t          dbg_rsp_o
);

  logic taken;
  logic finished;
  assign taken = job_valid_i && job_take_o;
  assign finished = res_done_valid_o && res_done_ready_i;

  // Verible would put every bin of a coverpoint on one line, so the
  // covergroups are left out of formatting.
  // verilog_format: off
  // JOBS TAKEN
  covergroup slx_core_job_cg;
    opcode: coverpoint job_i.job.opcode iff (taken) {
      bins xgcd = {OP_XGCD};
      bins inv = {OP_INV};
    }
    mode: coverpoint job_i.job.ct iff (taken) {
      bins fast = {1'b0};
      bins constant_time = {1'b1};
    }
    secret: coverpoint job_i.job.secret iff (taken);
    power: coverpoint job_i.power != 0 iff (taken) {
      bins odd = {1'b0};
      bins even = {1'b1};
    }
    swap: coverpoint job_i.swap iff (taken);
    opcode_mode_secret: cross opcode, mode, secret;
  endgroup

  // RESULTS
  covergroup slx_core_result_cg;
    status: coverpoint res_done_o.status iff (finished) {
      bins done = {ST_DONE};
      bins not_invertible = {ST_NOT_INVERTIBLE};
      bins zero_operand = {ST_ZERO_OPERAND};
      bins range_error = {ST_RANGE_ERROR};
      bins aborted = {ST_ABORTED};
      bins fault = {ST_FAULT};
    }
    rerun: coverpoint res_done_o.rerun iff (finished);
    mode: coverpoint res_done_o.job.ct iff (finished);
    status_mode: cross status, mode;
  endgroup

  // BACKPRESSURE, ABORTS AND DEBUG
  covergroup slx_core_flow_cg;
    result_stall: coverpoint res_done_valid_o && !res_done_ready_i {
      bins hit = {1'b1};
    }
    slot_busy: coverpoint busy_o && !res_slot_ready_i {
      bins hit = {1'b1};
    }
    abort_busy: coverpoint busy_o && |abort_i {
      bins hit = {1'b1};
    }
    halted: coverpoint dbg_rsp_o.halted;
    step: coverpoint dbg_rsp_o.step_taken {
      bins hit = {1'b1};
    }
  endgroup
  // verilog_format: on

  slx_core_job_cg job_cg = new();
  slx_core_result_cg result_cg = new();
  slx_core_flow_cg flow_cg = new();

  always @(posedge clk_i) begin
    if (rst_ni) begin
      job_cg.sample();
      result_cg.sample();
      flow_cg.sample();
    end
  end

endmodule

bind slx_core slx_core_cover #(
    .NX(NX)
) core_cover (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .busy_o(busy_o),
    .abort_i(abort_i),
    .job_valid_i(job_valid_i),
    .job_i(job_i),
    .job_take_o(job_take_o),
    .res_slot_ready_i(res_slot_ready_i),
    .res_done_valid_o(res_done_valid_o),
    .res_done_o(res_done_o),
    .res_done_ready_i(res_done_ready_i),
    .dbg_rsp_o(dbg_rsp_o)
);
