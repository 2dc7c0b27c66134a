// Job sequencing of one core: load, reduction, result passes, check and handoff.
`include "slx_assert.svh"

module slx_seq
  import slx_pkg::*;
  import slx_core_pkg::*;
#(
    parameter int unsigned W = 64,
    parameter int unsigned NUM_CTX = 8,
    localparam int unsigned NX = NUM_CTX
) (
    input logic clk_i,
    input logic rst_ni,

    output logic          clear_done_o,
    output logic          busy_o,
    output logic          secret_o,
    output logic          zeroize_end_o,
    input  logic [NX-1:0] abort_i,

    // stage side
    input  logic               job_valid_i,
    input  slx_staged_t        job_i,
    output logic               job_take_o,
    output logic               word_start_o,
    input  logic               word_valid_i,
    input  logic        [63:0] word_a_i,
    input  logic        [63:0] word_b_i,
    input  logic               word_last_i,
    output logic               release_o,

    // result side
    input  logic        res_slot_ready_i,
    output logic        res_done_valid_o,
    output slx_result_t res_done_o,
    input  logic        res_done_ready_i,

    // reduction
    output slx_cmd_e                       cmd_o,
    output logic           [WidthBits-1:0] bitlen_a_o,
    output logic           [WidthBits-1:0] bitlen_b_o,
    input  logic                           zero_a_i,
    input  logic                           zero_b_i,
    input  logic                           zero_run_i,
    input  logic                           ctl_upset_i,
    output slx_const_cmd_e                 const_cmd_o,
    output logic           [         63:0] const_word_a_o,
    output logic           [         63:0] const_word_b_o,

    // CPA
    output logic             cpa_clear_o,
    output logic             cpa_fill_o,
    input  logic             cpa_full_i,
    output logic             cpa_start_o,
    output slx_pass_e        cpa_pass_o,
    output logic             cpa_negate_o,
    output logic      [ 5:0] cpa_bit_shift_o,
    output logic             cpa_zero_data_o,
    output logic      [ 1:0] cpa_field_o,
    output logic             cpa_write_o,
    output logic             cpa_push_o,
    output logic             cpa_push_lane_b_o,
    output logic             cpa_buffer_zero_o,
    output logic             cpa_minus_a_o,
    output logic             cpa_double_b_o,
    output logic             cpa_modulus_a_o,
    output logic             cpa_in_valid_o,
    output logic             cpa_in_first_o,
    output logic             cpa_in_last_o,
    output logic             cpa_in_zero_o,
    output logic      [63:0] cpa_load_a_o,
    output logic      [63:0] cpa_load_b_o,
    input  logic             cpa_done_i,
    input  logic             cpa_sign_a_i,
    input  logic             cpa_sign_b_i,
    input  logic             cpa_unit_i,

    // checker
    output logic               chk_clear_o,
    output logic         [1:0] chk_fold_enable_o,
    output slx_residue_e [1:0] chk_fold_target_o,
    output logic         [5:0] chk_start_exponent_o,
    output logic               chk_check_start_o,
    output logic               chk_sign_o,
    input  logic               chk_check_done_i,
    input  logic               chk_check_ok_i,
    output logic               chk_port_clear_o,
    output slx_expect_e  [2:0] chk_port_expect_o,
    output logic         [2:0] chk_port_required_o,
    output logic         [5:0] chk_power_residue_o,
    input  logic               chk_port_ok_i,
    output logic               chk_inverse_start_o,
    output logic               chk_coef_from_cm_o,
    output logic         [2:0] chk_inverse_k_o,
    input  logic               chk_inverse_done_i,
    input  logic               chk_inverse_ok_i,

    // debug
    input  logic                  dbg_halt_i,
    input  logic                  dbg_step_i,
    output logic                  dbg_step_taken_o,
    output logic                  dbg_halted_o,
    output logic [           3:0] dbg_state_o,
    output logic [  IterBits-1:0] dbg_count_o,
    output logic [DbgJobBits-1:0] dbg_job_o
);

  localparam int unsigned CountBits = IterBits;
  localparam int unsigned Watchdog = 2 * W + 16;
  localparam int unsigned ZeroLast = slx_zeroize_cycles(W) - 1;
  localparam int unsigned LoadLast = slx_const_words(W) + 1;  // pc while the CPA drains

  slx_seq_state_e state_q, state_d;
  slx_seq_pass_e pass_q, pass_d;
  logic [7:0] pc_q, pc_d;  // cycle within LOAD or a pass
  slx_staged_t job_q;
  slx_result_t result_q, result_d;

  // job facts
  logic is_inv, ct, substitute_q, substitute_d, swap;
  logic substitute2_q;  // second copy, compared
  logic [PowerBits-1:0] power;
  logic [CountBits-1:0] ct_count_q;
  logic ct_last_q;  // the next ITER cycle is the last of a constant-time run
  logic job_parity_q;  // even parity of job_q, taken with the job
  logic job_error, token_error, count_error;
  logic aborting;

  assign is_inv = job_q.job.opcode == OP_INV;
  assign ct = job_q.job.ct;
  assign swap = job_q.swap && !substitute_q;
  assign power = substitute_q ? '0 : job_q.power;
  assign aborting = |(abort_i & (NX'(1) << job_q.job.ctx));

  // run facts
  logic stream_q, stream_d;  // stage words still to come
  logic rerun_q, rerun_d;
  logic [CountBits-1:0] count1_q, count1_d, count2_q, count2_d;  // two copies, compared
  logic zero1_q, zero1_d, zero2_q, zero2_d;
  logic [CountBits-1:0] iter1_q, iter1_d, iter2_q, iter2_d;
  logic [CountBits-1:0] ct_total;  // count at the post check of a constant-time run
  logic sign_r_q, sign_r_d, invertible_q, invertible_d, sign_c_q, sign_c_d;
  logic [1:0] source_q, source_d;
  logic [2:0] k_q, k_d;
  logic check_seen_q, check_seen_d, check_ok_q, check_ok_d;
  logic inverse_started_q, inverse_started_d;
  logic sweep_full_q, sweep_full_d;
  logic unit_modulus;
  logic zero_now;
  logic finish_ready, port_ready, inverse_check;
  slx_seq_state_e handoff;  // a secret job is zeroized before its handoff

  assign zero_now = zero_a_i || zero_b_i;
  assign ct_total = CountBits'(slx_ct_iterations(32'(job_q.job.width))) + CountBits'(2);
  assign unit_modulus = substitute_q ||
      (swap ? job_q.bitlen_a == WidthBits'(1) : job_q.bitlen_b == WidthBits'(1));
  assign handoff = job_q.job.secret ? SQ_ZERO : SQ_RESULT;

  // The port compare is registered a cycle after the last write, so it is
  // not read in the first cycle of SQ_FINISH. The inverse check reads the
  // port residue itself and may start in that cycle.
  assign finish_ready = state_q == SQ_FINISH && check_seen_q;
  assign port_ready = pc_q != '0;
  assign inverse_check = is_inv && (ct || invertible_q);

  // JOB PARITY
  // A single upset of the held job or of the token copied into the result
  // turns the result into a fault without a write. The result copy is
  // checked against the job copy, which the parity bit covers. Once the
  // result is offered, slx_cpl checks the token against its own parity.
  assign job_error = ^{job_q, job_parity_q};
  assign token_error = ^{result_q.job, job_q.job};
  assign count_error = (state_q == SQ_PASS || state_q == SQ_FINISH) &&
      (result_q.iterations != ((substitute_q || job_q.job.secret) ? '0 : iter2_q) ||
       substitute_q != substitute2_q);

  // NEXT STATE
  always_comb begin
    state_d = state_q;
    pass_d = pass_q;
    pc_d = pc_q;
    result_d = result_q;
    substitute_d = substitute_q;
    stream_d = stream_q;
    rerun_d = rerun_q;
    sign_r_d = sign_r_q;
    invertible_d = invertible_q;
    sign_c_d = sign_c_q;
    source_d = source_q;
    k_d = k_q;
    check_seen_d = check_seen_q;
    check_ok_d = check_ok_q;
    inverse_started_d = inverse_started_q;
    sweep_full_d = sweep_full_q;

    if (stream_q && word_valid_i && word_last_i) stream_d = 1'b0;
    if (chk_check_done_i) begin
      check_seen_d = 1'b1;
      check_ok_d   = chk_check_ok_i;
    end

    unique case (state_q)
      SQ_SWEEP: begin
        if (cpa_full_i) sweep_full_d = 1'b1;
        if (sweep_full_q) state_d = SQ_IDLE;
      end

      // The token parity and route are taken from the stage, apart from
      // job_q, so that an upset of job_q before dispatch is still placed.
      SQ_IDLE: begin
        if (job_valid_i) begin
          result_d.job_parity = ^job_i.job;
          result_d.route = slx_route(job_i.job);
          state_d = SQ_DISPATCH;
        end
      end

      // A job that runs holds ST_FAULT until SQ_FINISH sets its status, so
      // an upset of the state that skips to SQ_RESULT reports a fault.
      SQ_DISPATCH: begin
        result_d = '0;
        result_d.job = job_q.job;
        result_d.job_parity = result_q.job_parity;
        result_d.route = result_q.route;
        result_d.status = job_q.op_status;
        rerun_d = 1'b0;
        substitute_d = 1'b0;
        pc_d = '0;
        if (aborting) begin
          result_d.status = ST_ABORTED;
          state_d = handoff;
        end else if (job_q.op_status == ST_DONE) begin
          result_d.status = ST_FAULT;
          state_d = SQ_LOAD;
        end else if ((job_q.op_status == ST_ZERO_OPERAND ||
                      job_q.op_status == ST_RANGE_ERROR) && job_q.job.ct) begin
          result_d.status = ST_FAULT;
          substitute_d = 1'b1;
          state_d = SQ_LOAD;
        end else begin
          state_d = handoff;
        end
      end

      // pc 0 starts the stream and the PRE pass, then one input word a cycle
      SQ_LOAD: begin
        if (pc_q == 8'd0) begin
          stream_d = 1'b1;
          pc_d = 8'd1;
        end else begin
          if (cpa_in_valid_o) pc_d = pc_q + 1'b1;
          if (cpa_done_i) state_d = SQ_INIT_PREP;
        end

        // An upset pc past the last word would stop the word count short of
        // the CPA's, and the load would never end.
        if (pc_q > 8'(LoadLast)) state_d = SQ_FAIL;
        if (aborting) state_d = SQ_ABORT;
      end

      SQ_INIT_PREP: state_d = aborting ? SQ_ABORT : SQ_INIT;

      SQ_INIT: state_d = aborting ? SQ_ABORT : SQ_ITER;

      // The watchdog also covers constant-time runs, because an upset of a
      // counter can move the end of the run past the bound.
      SQ_ITER: begin
        if (ct && ct_last_q) begin
          state_d = SQ_POST_HOLD;
        end else if (!ct && zero_run_i) begin
          state_d = SQ_POST_HOLD;
        end else if (count1_q > CountBits'(Watchdog)) begin
          state_d = SQ_FAIL;
        end
        if (aborting) state_d = SQ_ABORT;
      end

      // one hold so the zero flag reflects the final state
      SQ_POST_HOLD: state_d = aborting ? SQ_ABORT : SQ_POST_CHECK;

      // A constant-time run can reach zero in its last two updates, so the
      // flag is still tracked here. The control checks of slx_ctl report a
      // cycle late, and an upset of op or delta in this cycle no longer
      // reaches the state.
      SQ_POST_CHECK: begin
        if (aborting) begin
          state_d = SQ_ABORT;
        end else if (!zero_now || !zero1_d || zero1_q != zero2_q || count1_q != count2_q ||
                     iter1_q != iter2_q || (ct && count1_q != ct_total) || ctl_upset_i ||
                     substitute_q != substitute2_q) begin
          state_d = SQ_FAIL;
        end else begin
          state_d = SQ_SLOT;
        end
      end

      // Both result slots can hold other contexts' secret packets behind a
      // stalled key port, so an abort ends the job here instead of waiting.
      SQ_SLOT: begin
        result_d.iterations = (substitute_q || job_q.job.secret) ? '0 : iter1_q;
        check_seen_d = 1'b0;
        inverse_started_d = 1'b0;
        if (aborting) begin
          result_d.iterations = '0;
          state_d = SQ_ABORT;
        end else if (res_slot_ready_i) begin
          state_d = SQ_PASS;
          pass_d = PS_SUM;
          pc_d = '0;
        end
      end

      SQ_PASS: begin
        pc_d = pc_q + 1'b1;
        if (cpa_done_i) begin
          pc_d = '0;
          unique case (pass_q)
            PS_SUM: begin
              sign_r_d = cpa_sign_a_i;
              invertible_d = cpa_unit_i && power == '0;
              pass_d = (ct || (cpa_sign_a_i && !(is_inv && cpa_unit_i && power == '0))) ?
                  PS_FIX : PS_COEF;
            end
            PS_FIX:  pass_d = PS_COEF;
            PS_COEF: begin
              sign_c_d = swap ? cpa_sign_b_i : cpa_sign_a_i;
              if (!is_inv) begin
                pass_d = PS_COPY;
              end else if (ct || invertible_q) begin
                pass_d = PS_REDUCE;
              end else begin
                state_d = SQ_FINISH;
              end
            end
            PS_REDUCE: begin
              // lane A holds c - M (c >= 0) or c + M (c < 0)
              if (unit_modulus) begin
                source_d = 2'd3;
                k_d = 3'd0;
              end else if (!sign_c_q) begin
                source_d = cpa_sign_a_i ? 2'd2 : 2'd0;
                k_d = cpa_sign_a_i ? 3'd0 : 3'b111;
              end else begin
                source_d = cpa_sign_a_i ? 2'd1 : 2'd0;
                k_d = cpa_sign_a_i ? 3'd2 : 3'd1;
              end
              if (ct || unit_modulus || (!sign_c_q && cpa_sign_a_i) ||
                  (sign_c_q && cpa_sign_a_i)) begin
                pass_d = PS_PICK;
              end else begin
                state_d = SQ_FINISH;
              end
            end
            default: state_d = SQ_FINISH;
          endcase
        end
      end

      SQ_FINISH: begin
        pc_d = 8'd1;
        if (finish_ready) begin
          if (!check_ok_q) begin
            state_d = SQ_FAIL;
          end else if (!inverse_check) begin
            if (port_ready) state_d = chk_port_ok_i ? handoff : SQ_FAIL;
          end else if (!inverse_started_q) begin
            inverse_started_d = 1'b1;
          end else if (chk_inverse_done_i) begin
            state_d = (chk_port_ok_i && (chk_inverse_ok_i || unit_modulus || !invertible_q)) ?
                handoff : SQ_FAIL;
          end
        end
        if (state_d == handoff) begin
          result_d.write_data = 1'b1;
          result_d.status = substitute_q ? job_q.op_status :
                            (is_inv && !invertible_q) ? ST_NOT_INVERTIBLE : ST_DONE;
        end
      end

      SQ_FAIL: begin
        if (!stream_q) begin
          pc_d = '0;
          if (!rerun_q) begin
            rerun_d = 1'b1;
            result_d.rerun = 1'b1;
            substitute_d = job_q.job.ct &&
                (job_q.op_status == ST_ZERO_OPERAND || job_q.op_status == ST_RANGE_ERROR);
            state_d = SQ_LOAD;
          end else begin
            result_d.status = ST_FAULT;
            result_d.write_data = 1'b0;
            state_d = handoff;
          end
        end
      end

      SQ_ABORT: begin
        result_d.status = ST_ABORTED;
        result_d.write_data = 1'b0;
        if (!stream_q) state_d = handoff;
      end

      // Data-derived job facts are cleared with the datapath.
      SQ_ZERO: begin
        pc_d = pc_q + 1'b1;
        sign_r_d = 1'b0;
        invertible_d = 1'b0;
        sign_c_d = 1'b0;
        source_d = '0;
        k_d = '0;
        check_ok_d = 1'b0;
        if (pc_q == 8'(ZeroLast)) state_d = SQ_RESULT;
      end

      SQ_RESULT: begin
        if (res_done_ready_i) state_d = SQ_IDLE;
      end

      default: state_d = SQ_SWEEP;
    endcase
    if (state_d == SQ_ZERO && state_q != SQ_ZERO) pc_d = '0;

    // The result count is compared with the second copy. The offered result
    // is left unchanged, because slx_cpl checks its token where it takes it.
    if ((state_q == SQ_DISPATCH && job_error) || count_error ||
        (state_q != SQ_SWEEP && state_q != SQ_IDLE && state_q != SQ_DISPATCH &&
         state_q != SQ_RESULT && (job_error || token_error))) begin
      result_d.status = ST_FAULT;
      result_d.write_data = 1'b0;
    end
  end

  // DEBUG HALT
  // A halted core issues holds instead of updates and counts none of them.
  // The zero flag lags the state by two cycles, so the updates behind a
  // zero are the count less the updates issued in the last two cycles.
  logic run_open, halt_run, bubble, bubble1_q, bubble2_q;
  logic [1:0] zero_lag;

  assign run_open = state_q == SQ_INIT || (state_q == SQ_ITER && !(ct ? ct_last_q : zero1_q));
  assign halt_run = dbg_halt_i && run_open;
  assign bubble   = halt_run && !dbg_step_i;
  assign zero_lag = 2'(ZeroLag) - 2'(bubble1_q) - 2'(bubble2_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bubble1_q <= 1'b0;
      bubble2_q <= 1'b0;
    end else begin
      bubble1_q <= bubble;
      bubble2_q <= bubble1_q;
    end
  end

  assign dbg_step_taken_o = halt_run && dbg_step_i;
  // In fast mode a zero flag on the held state ends the halt in the next cycle.
  assign dbg_halted_o = state_q == SQ_ITER && bubble && bubble1_q && bubble2_q && (ct || !zero_now);
  assign dbg_count_o = count1_q;
  assign dbg_job_o = {job_q.job.ct, 4'(job_q.job.opcode), job_q.job.ctx};

  always_comb begin
    unique case (state_q)
      SQ_SWEEP: dbg_state_o = 4'd0;
      SQ_IDLE: dbg_state_o = 4'd1;
      SQ_DISPATCH: dbg_state_o = 4'd2;
      SQ_LOAD: dbg_state_o = 4'd3;
      SQ_INIT_PREP, SQ_INIT: dbg_state_o = 4'd4;
      SQ_ITER: dbg_state_o = 4'd5;
      SQ_POST_HOLD, SQ_POST_CHECK: dbg_state_o = 4'd6;
      SQ_SLOT: dbg_state_o = 4'd7;
      SQ_PASS: dbg_state_o = 4'd8;
      SQ_FINISH: dbg_state_o = 4'd9;
      SQ_FAIL: dbg_state_o = 4'd10;
      SQ_ABORT: dbg_state_o = 4'd11;
      SQ_RESULT: dbg_state_o = 4'd12;
      default: dbg_state_o = 4'd15;
    endcase
  end

  // COMPARED COPIES
  // Each copy steps from its own state, so an upset of one copy stays there
  // and the post check sees the difference.
  logic counting;

  assign counting = state_q == SQ_ITER || state_q == SQ_POST_HOLD || state_q == SQ_POST_CHECK;

  typedef struct packed {
    logic [CountBits-1:0] count;
    logic zero;
    logic [CountBits-1:0] iter;
  } tally_t;

  function automatic tally_t tally_step(input tally_t tally);
    tally_t next;
    next = tally;
    if (state_q == SQ_INIT) begin
      next = '{count: CountBits'(!bubble), zero: 1'b0, iter: '0};
    end else if (state_q == SQ_ZERO) begin
      next = '0;
    end else if (counting) begin
      next.count = tally.count + CountBits'(!bubble);
      if (zero_now && !tally.zero) begin
        next.zero = 1'b1;
        next.iter = tally.count - CountBits'(zero_lag);
      end
    end
    return next;
  endfunction

  always_comb begin
    {count1_d, zero1_d, iter1_d} = tally_step({count1_q, zero1_q, iter1_q});
    {count2_d, zero2_d, iter2_d} = tally_step({count2_q, zero2_q, iter2_q});
  end

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SQ_SWEEP;
      pass_q <= PS_SUM;
      pc_q <= '0;
      job_q <= '0;
      result_q <= '0;
      substitute_q <= 1'b0;
      substitute2_q <= 1'b0;
      stream_q <= 1'b0;
      rerun_q <= 1'b0;
      count1_q <= '0;
      count2_q <= '0;
      zero1_q <= 1'b0;
      zero2_q <= 1'b0;
      iter1_q <= '0;
      iter2_q <= '0;
      sign_r_q <= 1'b0;
      invertible_q <= 1'b0;
      sign_c_q <= 1'b0;
      source_q <= '0;
      k_q <= '0;
      check_seen_q <= 1'b0;
      check_ok_q <= 1'b0;
      inverse_started_q <= 1'b0;
      sweep_full_q <= 1'b0;
      ct_count_q <= '0;
      ct_last_q <= 1'b0;
      job_parity_q <= 1'b0;
    end else begin
      ct_last_q <= count1_d >= ct_count_q;
      state_q <= state_d;
      pass_q <= pass_d;
      pc_q <= pc_d;
      result_q <= result_d;
      substitute_q <= substitute_d;
      if (state_q == SQ_DISPATCH || (state_q == SQ_FAIL && state_d == SQ_LOAD)) begin
        substitute2_q <= substitute_d;
      end
      stream_q <= stream_d;
      rerun_q <= rerun_d;
      count1_q <= count1_d;
      count2_q <= count2_d;
      zero1_q <= zero1_d;
      zero2_q <= zero2_d;
      iter1_q <= iter1_d;
      iter2_q <= iter2_d;
      sign_r_q <= sign_r_d;
      invertible_q <= invertible_d;
      sign_c_q <= sign_c_d;
      source_q <= source_d;
      k_q <= k_d;
      check_seen_q <= check_seen_d;
      check_ok_q <= check_ok_d;
      inverse_started_q <= inverse_started_d;
      sweep_full_q <= sweep_full_d;
      if (state_q == SQ_IDLE && job_valid_i) begin
        job_q <= job_i;
        job_parity_q <= ^job_i;
        ct_count_q <= CountBits'(slx_ct_iterations(32'(job_i.job.width)));
      end
      if (zeroize_end_o) begin
        job_q.power <= '0;
        job_q.swap <= 1'b0;
        job_q.bitlen_a <= '0;
        job_q.bitlen_b <= '0;
        job_q.op_status <= ST_DONE;
        job_parity_q <= ^job_q.job;
      end
    end
  end

  // STAGE AND RESULT PORTS
  assign clear_done_o = state_q != SQ_SWEEP;
  assign busy_o = state_q != SQ_SWEEP && state_q != SQ_IDLE;
  assign secret_o = busy_o && job_q.job.secret;
  assign zeroize_end_o = state_q == SQ_ZERO && pc_q == 8'(ZeroLast);
  assign job_take_o = state_q == SQ_IDLE && job_valid_i;
  assign word_start_o = state_q == SQ_LOAD && pc_q == 8'd0;
  assign res_done_valid_o = state_q == SQ_RESULT;
  assign res_done_o = result_q;
  assign release_o = state_q == SQ_RESULT && res_done_ready_i;
  assign bitlen_a_o = substitute_q ? WidthBits'(1) : job_q.bitlen_a;
  assign bitlen_b_o = substitute_q ? WidthBits'(1) : job_q.bitlen_b;

  // INVERSE CHECK
  assign chk_inverse_start_o = finish_ready && check_ok_q && inverse_check && !inverse_started_q;
  assign chk_coef_from_cm_o = swap;
  assign chk_inverse_k_o = k_q;

  // DATAPATH COMMANDS
  slx_seq_decode #(
      .W(W)
  ) u_decode (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .state_i             (state_q),
      .pass_i              (pass_q),
      .pc_i                (pc_q),
      .is_inv_i            (is_inv),
      .ct_i                (ct),
      .swap_i              (swap),
      .power_i             (power),
      .substitute_i        (substitute_q),
      .stream_i            (stream_q),
      .sweep_full_i        (sweep_full_q),
      .ct_last_i           (ct_last_q),
      .bubble_i            (bubble),
      .sign_r_i            (sign_r_q),
      .sign_c_i            (sign_c_q),
      .invertible_i        (invertible_q),
      .unit_modulus_i      (unit_modulus),
      .source_i            (source_q),
      .zeroize_end_i       (zeroize_end_o),
      .word_valid_i        (word_valid_i),
      .word_a_i            (word_a_i),
      .word_b_i            (word_b_i),
      .cmd_o               (cmd_o),
      .const_cmd_o         (const_cmd_o),
      .const_word_a_o      (const_word_a_o),
      .const_word_b_o      (const_word_b_o),
      .cpa_clear_o         (cpa_clear_o),
      .cpa_fill_o          (cpa_fill_o),
      .cpa_full_i          (cpa_full_i),
      .cpa_start_o         (cpa_start_o),
      .cpa_pass_o          (cpa_pass_o),
      .cpa_negate_o        (cpa_negate_o),
      .cpa_bit_shift_o     (cpa_bit_shift_o),
      .cpa_zero_data_o     (cpa_zero_data_o),
      .cpa_field_o         (cpa_field_o),
      .cpa_write_o         (cpa_write_o),
      .cpa_push_o          (cpa_push_o),
      .cpa_push_lane_b_o   (cpa_push_lane_b_o),
      .cpa_buffer_zero_o   (cpa_buffer_zero_o),
      .cpa_minus_a_o       (cpa_minus_a_o),
      .cpa_double_b_o      (cpa_double_b_o),
      .cpa_modulus_a_o     (cpa_modulus_a_o),
      .cpa_in_valid_o      (cpa_in_valid_o),
      .cpa_in_first_o      (cpa_in_first_o),
      .cpa_in_last_o       (cpa_in_last_o),
      .cpa_in_zero_o       (cpa_in_zero_o),
      .cpa_load_a_o        (cpa_load_a_o),
      .cpa_load_b_o        (cpa_load_b_o),
      .cpa_done_i          (cpa_done_i),
      .chk_clear_o         (chk_clear_o),
      .chk_fold_enable_o   (chk_fold_enable_o),
      .chk_fold_target_o   (chk_fold_target_o),
      .chk_start_exponent_o(chk_start_exponent_o),
      .chk_check_start_o   (chk_check_start_o),
      .chk_sign_o          (chk_sign_o),
      .chk_port_clear_o    (chk_port_clear_o),
      .chk_port_expect_o   (chk_port_expect_o),
      .chk_port_required_o (chk_port_required_o),
      .chk_power_residue_o (chk_power_residue_o)
  );
  // ASSERTIONS
  `SLX_ASSERT_HANDSHAKE(ResultHandshake, res_done_valid_o, res_done_ready_i, res_done_o, clk_i,
                        rst_ni)
  `SLX_ASSERT(TakeOnlyValid, !job_take_o || job_valid_i, clk_i, rst_ni)
  `SLX_ASSERT(WordsOnlyWhenStreaming, !word_valid_i || stream_q, clk_i, rst_ni)
  `SLX_ASSERT(LoadWithinWords, state_q != SQ_LOAD || pc_q <= 8'(LoadLast), clk_i, rst_ni)
  `SLX_ASSERT(CopiesAgree, count1_q == count2_q && zero1_q == zero2_q && iter1_q == iter2_q &&
              substitute_q == substitute2_q, clk_i, rst_ni)

  logic state_cleared;

  assign state_cleared = job_q.power == '0 && !job_q.swap && job_q.bitlen_a == '0 &&
      job_q.bitlen_b == '0 && !sign_r_q && !invertible_q && !sign_c_q && source_q == '0 &&
      k_q == '0 && count1_q == '0 && iter1_q == '0 && !zero1_q && result_q.iterations == '0;

  `SLX_ASSERT(Zeroized, zeroize_end_o |=> state_cleared, clk_i, rst_ni)

  logic zeroized_first;

  assign zeroized_first = !(job_q.job.secret && state_d == SQ_RESULT) || state_q == SQ_ZERO ||
      state_q == SQ_RESULT;

  `SLX_ASSERT(SecretZeroizedFirst, zeroized_first, clk_i, rst_ni)

  logic parity_ok, route_ok;

  assign parity_ok = !(^{res_done_o.job, res_done_o.job_parity});
  assign route_ok  = res_done_o.route == slx_route(res_done_o.job);

  `SLX_ASSERT(TokenCoversResult, !res_done_valid_o || (parity_ok && route_ok), clk_i, rst_ni)

  `SLX_ASSERT(ReleaseWithResult, !release_o || (res_done_valid_o && res_done_ready_i), clk_i,
              rst_ni)

endmodule
