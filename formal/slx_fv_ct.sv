// Proof harness: two slx_core copies on different operands in constant-time mode.
`include "slx_assert.svh"

module slx_fv_ct
  import slx_pkg::*;
  import slx_core_pkg::*;
#(
    parameter int unsigned W = 8,
    localparam int unsigned FW = slx_field_words(W),
    localparam int unsigned RA = $clog2(3 * FW)
) (
    input logic clk_i,
    input logic rst_ni
);

  // JOB AND STAGE LATENCY, shared by both copies
  logic inv_q;
  logic [WidthBits-1:0] width_q;
  logic [1:0] latency_q;  // 1 to 4 cycles from word_start to the first word

  // OPERANDS AND STAGE FINDINGS, one set per copy
  logic [1:0][W-1:0] a0_q, b0_q;
  logic [1:0] swap_q;
  logic [1:0][PowerBits-1:0] power_q;
  slx_status_e [1:0] op_status_q;

  always_ff @(posedge clk_i) begin
    inv_q <= inv_q;
    width_q <= width_q;
    latency_q <= latency_q;
    a0_q <= a0_q;
    b0_q <= b0_q;
    swap_q <= swap_q;
    power_q <= power_q;
    op_status_q <= op_status_q;
  end

  function automatic logic [WidthBits-1:0] bit_length(input logic [W-1:0] value);
    bit_length = '0;
    for (int i = 0; i < W; i++) if (value[i]) bit_length = WidthBits'(i + 1);
  endfunction

  // COPIES
  logic [1:0] job_take, word_start, release_job, res_wr_valid, res_done_valid, busy;
  logic [1:0][RA-1:0] res_wr_addr;
  logic [1:0][63:0] res_wr_data;
  slx_result_t [1:0] res_done;

  for (genvar c = 0; c < 2; c++) begin : gen_copy
    slx_staged_t staged;
    logic [3:0] start_pipe_q;

    always_comb begin
      staged = '0;
      staged.job.opcode = inv_q ? OP_INV : OP_XGCD;
      staged.job.ct = 1'b1;
      staged.job.width = width_q;
      staged.job.status = ST_DONE;
      staged.power = power_q[c];
      staged.swap = swap_q[c];
      staged.bitlen_a = bit_length(a0_q[c]);
      staged.bitlen_b = bit_length(b0_q[c]);
      staged.op_status = op_status_q[c];
    end

    // one stage word, latency_q + 1 cycles after word_start
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) start_pipe_q <= '0;
      else start_pipe_q <= {start_pipe_q[2:0], word_start[c]};
    end

    slx_core #(
        .W      (W),
        .NUM_CTX(2)
    ) u_core (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .clear_done_o    (),
        .busy_o          (busy[c]),
        .secret_o        (),
        .abort_i         ('0),
        .job_valid_i     (1'b1),
        .job_i           (staged),
        .job_take_o      (job_take[c]),
        .word_start_o    (word_start[c]),
        .word_valid_i    (start_pipe_q[latency_q]),
        .word_a_i        (64'(a0_q[c])),
        .word_b_i        (64'(b0_q[c])),
        .word_last_i     (start_pipe_q[latency_q]),
        .release_o       (release_job[c]),
        .res_slot_ready_i(1'b1),
        .res_wr_valid_o  (res_wr_valid[c]),
        .res_wr_addr_o   (res_wr_addr[c]),
        .res_wr_data_o   (res_wr_data[c]),
        .res_done_valid_o(res_done_valid[c]),
        .res_done_o      (res_done[c]),
        .res_done_ready_i(1'b1),
        .dbg_req_i       ('0),
        .dbg_rsp_o       ()
    );
  end

  // ASSUMPTIONS
  logic first_q = 1'b1;
  logic [1:0] post_check, zero_now;

  assign post_check[0] = gen_copy[0].u_core.u_seq.u_fv_tap.post_check_i;
  assign post_check[1] = gen_copy[1].u_core.u_seq.u_fv_tap.post_check_i;
  assign zero_now[0] = gen_copy[0].u_core.zero_a || gen_copy[0].u_core.zero_b;
  assign zero_now[1] = gen_copy[1].u_core.zero_a || gen_copy[1].u_core.zero_b;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  always_comb begin
    if (first_q) assume (!rst_ni);
    else assume (rst_ni);
    assume (width_q >= WidthBits'(1) && width_q <= WidthBits'(W));
    for (int c = 0; c < 2; c++) begin
`ifdef SLX_FV_CT_ERRORS
      assume (op_status_q[c] == ST_DONE || op_status_q[c] == ST_ZERO_OPERAND ||
              op_status_q[c] == ST_RANGE_ERROR);
`else
      assume (op_status_q[c] == ST_DONE);
`endif
      if (op_status_q[c] == ST_DONE) begin
        assume (a0_q[c] != '0 && b0_q[c][0]);
        assume ((W'(a0_q[c]) >> width_q) == '0 && (W'(b0_q[c]) >> width_q) == '0);
        assume (power_q[c] < PowerBits'(width_q));
      end
    end
    // Checker verdicts are cut from their arithmetic and pass, as they do
    // without an upset, so a rerun can only come from the control.
    assume (gen_copy[0].u_core.chk_check_ok && gen_copy[1].u_core.chk_check_ok);
    assume (gen_copy[0].u_core.chk_port_ok && gen_copy[1].u_core.chk_port_ok);
    assume (gen_copy[0].u_core.chk_inverse_ok && gen_copy[1].u_core.chk_inverse_ok);
    // The zero flags are cut as well. Each copy has seen the zero by the
    // check after the run, as the termination proof gives.
    assume (!post_check[0] || (zero_now[0] && gen_copy[0].u_core.u_seq.zero1_q));
    assume (!post_check[1] || (zero_now[1] && gen_copy[1].u_core.u_seq.zero1_q));
    // The upset flags of slx_ctl are cut and held clear, as ctl_upset proves
    // them for any input. Left in, they cost the solver the one-hot op and
    // the delta parity of every update in both copies.
    assume (!gen_copy[0].u_core.u_ctl.upset_q && !gen_copy[1].u_core.u_ctl.upset_q);
  end

  // PROPERTIES
  // Takes, results and releases of the two copies fall in the same cycles, so
  // the cycle count from job take to result is the same. Result-slot writes
  // stay inside the engine and may differ, because a negative a + b writes the
  // negated g in a constant-time job and a positive one does not.
  always_comb begin
    if (rst_ni) begin
      SameTake : assert (job_take[0] == job_take[1]);
      SameResult : assert (res_done_valid[0] == res_done_valid[1]);
      SameRelease : assert (release_job[0] == release_job[1]);
    end
  end

  // The first result falls inside the proof depth for every input, so the
  // bounded proof spans a whole job.
  localparam int unsigned LastStep = 102;
  logic [6:0] step_q;
  logic done_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= '0;
      done_seen_q <= 1'b0;
    end else begin
      if (step_q != '1) step_q <= step_q + 1'b1;
      if (res_done_valid[0]) done_seen_q <= 1'b1;
    end
  end

  always_comb begin
    if (rst_ni && 32'(step_q) == LastStep) begin
      JobInDepth : assert (done_seen_q);
    end
  end

  always_comb if (rst_ni) JobDone : cover (res_done_valid[0]);

endmodule

// The post-check state is named inside slx_seq, so a state added there
// cannot shift it.
module slx_fv_seq_tap (
    input logic post_check_i
);
endmodule

bind slx_seq slx_fv_seq_tap u_fv_tap (.post_check_i(state_q == SQ_POST_CHECK));
