// Cover points of the key port unit test.
module slx_key_cover
  import slx_pkg::*;
#(
    parameter int unsigned NC      = 2,
    parameter int unsigned NUM_CTX = 8
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic [NUM_CTX-1:0]      abort_i,
    input logic                    dropped_o,
    input logic                    abandoned_o,
    input logic [       31:0]      key_timeout_i,
    input logic [     NC-1:0]      stage_req_valid_i,
    input logic [     NC-1:0]      stage_grant_o,
    input logic [     NC-1:0][1:0] fail_o,
    input logic                    key_req_valid_o,
    input logic                    key_req_ready_i,
    input logic                    key_in_valid_i,
    input logic                    key_in_ready_o,
    input logic                    key_in_last_i,
    input logic                    key_in_error_i,
    input logic                    key_out_valid_o,
    input logic                    key_out_ready_i,
    input logic                    key_out_last_o,
    input logic [        7:0]      key_out_status_o,
    input logic                    res_valid_i,
    input logic                    res_ready_o,
    input logic                    res_last_i,
    input logic                    res_drop_o
);

  logic word_in;
  assign word_in = key_in_valid_i && key_in_ready_o;

  // a held result word withdrawn at its deadline
  logic held_q;
  logic cut;
  logic drain_q;
  logic drain_words_q;  // more than one word discarded

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
      drain_q <= 1'b0;
      drain_words_q <= 1'b0;
    end else begin
      held_q <= key_out_valid_o && !key_out_ready_i;
      drain_q <= res_drop_o && !res_last_i;
      drain_words_q <= res_drop_o ? !res_last_i || drain_q : drain_words_q && !abandoned_o;
    end
  end

  assign cut = held_q && !key_out_valid_o && res_drop_o;

  // Verible would put every bin of a coverpoint on one line, so the
  // covergroups are left out of formatting.
  // verilog_format: off
  // REQUESTS AND WORDS
  covergroup slx_key_port_cg;
    request: coverpoint {key_req_valid_o, key_req_ready_i} {
      bins stalled = {2'b10};
      bins taken = {2'b11};
    }
    word: coverpoint {key_in_error_i, key_in_last_i} iff (word_in) {
      bins middle = {2'b00};
      bins last = {2'b01};
      bins error = {2'b10, 2'b11};
    }
    word_stall: coverpoint key_in_valid_i && !key_in_ready_o {
      bins hit = {1'b1};
    }
    result: coverpoint {key_out_valid_o, key_out_ready_i} {
      bins stalled = {2'b10};
      bins taken = {2'b11};
    }
    result_status: coverpoint key_out_status_o iff (key_out_valid_o && key_out_ready_i && key_out_last_o) {
      bins done = {ST_DONE};
      bins key_error = {ST_KEY_ERROR};
      bins aborted = {ST_ABORTED};
    }
  endgroup

  // RESULT TIMEOUT
  covergroup slx_key_timeout_cg;
    drain: coverpoint res_last_i iff (res_drop_o && res_valid_i && res_ready_o) {
      bins middle = {1'b0};
      bins final_word = {1'b1};
    }
    held_cut: coverpoint cut {
      bins hit = {1'b1};
    }
    abandoned: coverpoint abandoned_o {
      bins hit = {1'b1};
    }
    drained: coverpoint drain_words_q iff (abandoned_o) {
      bins one_word = {1'b0};
      bins several = {1'b1};
    }
    zero_timeout: coverpoint key_timeout_i == 0 iff (res_drop_o) {
      bins hit = {1'b1};
    }
    cut_status: coverpoint key_out_status_o iff (cut) {
      bins done = {ST_DONE};
      bins key_error = {ST_KEY_ERROR};
      bins not_invertible = {ST_NOT_INVERTIBLE};
    }
  endgroup

  // SLOTS, FAILURES AND ABORTS
  covergroup slx_key_grant_cg with function sample (int unsigned core);
    granted: coverpoint core {
      bins core[] = {[0 : NC - 1]};
    }
  endgroup

  covergroup slx_key_slot_cg;
    waiting: coverpoint $countones(stage_req_valid_i) > 1 {
      bins hit = {1'b1};
    }
    fail: coverpoint |fail_o {
      bins hit = {1'b1};
    }
    dropped: coverpoint dropped_o;
    abort: coverpoint |abort_i;
  endgroup
  // verilog_format: on

  slx_key_port_cg port_cg = new();
  slx_key_grant_cg grant_cg = new();
  slx_key_slot_cg slot_cg = new();
  slx_key_timeout_cg timeout_cg = new();

  always @(posedge clk_i) begin
    if (rst_ni) begin
      port_cg.sample();
      slot_cg.sample();
      timeout_cg.sample();
      for (int c = 0; c < NC; c++) begin
        if (stage_grant_o[c]) grant_cg.sample(c);
      end
    end
  end

endmodule

bind slx_key slx_key_cover #(
    .NC(NC),
    .NUM_CTX(NUM_CTX)
) key_cover (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .abort_i(abort_i),
    .dropped_o(dropped_o),
    .abandoned_o(abandoned_o),
    .key_timeout_i(key_timeout_i),
    .stage_req_valid_i(stage_req_valid_i),
    .stage_grant_o(stage_grant_o),
    .fail_o(fail_o),
    .key_req_valid_o(key_req_valid_o),
    .key_req_ready_i(key_req_ready_i),
    .key_in_valid_i(key_in_valid_i),
    .key_in_ready_o(key_in_ready_o),
    .key_in_last_i(key_in_last_i),
    .key_in_error_i(key_in_error_i),
    .key_out_valid_o(key_out_valid_o),
    .key_out_ready_i(key_out_ready_i),
    .key_out_last_o(key_out_last_o),
    .key_out_status_o(key_out_status_o),
    .res_valid_i(res_valid_i),
    .res_ready_o(res_ready_o),
    .res_last_i(res_last_i),
    .res_drop_o(res_drop_o)
);
