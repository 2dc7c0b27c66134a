// Datapath commands of one core, decoded from the sequencer state.
`include "slx_assert.svh"

module slx_seq_decode
  import slx_pkg::*;
  import slx_core_pkg::*;
#(
    parameter int unsigned W = 64
) (
    input logic clk_i,
    input logic rst_ni,

    // sequencer state
    input slx_seq_state_e                 state_i,
    input slx_seq_pass_e                  pass_i,
    input logic           [          7:0] pc_i,
    input logic                           is_inv_i,
    input logic                           ct_i,
    input logic                           swap_i,
    input logic           [PowerBits-1:0] power_i,
    input logic                           substitute_i,
    input logic                           stream_i,
    input logic                           sweep_full_i,
    input logic                           ct_last_i,
    input logic                           bubble_i,
    input logic                           sign_r_i,
    input logic                           sign_c_i,
    input logic                           invertible_i,
    input logic                           unit_modulus_i,
    input logic           [          1:0] source_i,
    input logic                           zeroize_end_i,

    // stage words
    input logic        word_valid_i,
    input logic [63:0] word_a_i,
    input logic [63:0] word_b_i,

    // reduction
    output slx_cmd_e              cmd_o,
    output slx_const_cmd_e        const_cmd_o,
    output logic           [63:0] const_word_a_o,
    output logic           [63:0] const_word_b_o,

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

    // checker
    output logic               chk_clear_o,
    output logic         [1:0] chk_fold_enable_o,
    output slx_residue_e [1:0] chk_fold_target_o,
    output logic         [5:0] chk_start_exponent_o,
    output logic               chk_check_start_o,
    output logic               chk_sign_o,
    output logic               chk_port_clear_o,
    output slx_expect_e  [2:0] chk_port_expect_o,
    output logic         [2:0] chk_port_required_o,
    output logic         [5:0] chk_power_residue_o
);

  localparam int unsigned NP = slx_field_words(W);  // words per result pass
  localparam int unsigned NC = slx_const_words(W);  // words of the constant registers
  localparam int unsigned FillLast = slx_buffer_depth(W);

  logic [5:0] word_shift;

  assign word_shift = power_i[PowerBits-1:6];

  // LOAD WORDS
  // Stage words while the stream runs, then zero words up to the register size.
  // A substituted job still waits for the stage stream and only replaces its
  // data, so its load takes exactly as long as that of a valid job.
  logic load_active, load_valid;
  logic [63:0] load_a, load_b;

  assign load_active = state_i == SQ_LOAD && pc_i != 8'd0 && pc_i <= 8'(NC);
  assign load_valid = load_active && (stream_i ? word_valid_i : 1'b1);
  assign load_a = substitute_i ? {63'd0, pc_i == 8'd1} : stream_i ? word_a_i : '0;
  assign load_b = substitute_i ? {63'd0, pc_i == 8'd1} : stream_i ? word_b_i : '0;

  // PASS INPUTS
  logic pass_input;

  assign pass_input = state_i == SQ_PASS && pc_i != 8'd0 && pc_i <= 8'(NP);

  // COMMAND FOR THE NEXT CYCLE
  always_comb begin
    cmd_o = CMD_HOLD;
    unique case (state_i)
      SQ_SWEEP: cmd_o = CMD_CLEAR;
      SQ_INIT_PREP: cmd_o = CMD_INIT;
      SQ_INIT: cmd_o = bubble_i ? CMD_HOLD : CMD_ITER;
      SQ_ITER: cmd_o = ((ct_i && ct_last_i) || bubble_i) ? CMD_HOLD : CMD_ITER;
      SQ_ABORT, SQ_ZERO: cmd_o = CMD_CLEAR;
      SQ_PASS: begin
        if (pass_i == PS_SUM && 9'(pc_i) + 9'd1 >= 9'(word_shift) + 9'd1 &&
            9'(pc_i) + 9'd1 <= 9'(NP)) begin
          cmd_o = CMD_READ_AB;
        end else if (pass_i == PS_COEF && 9'(pc_i) + 9'd1 <= 9'(NP)) begin
          cmd_o = CMD_READ_BZ;
        end
      end
      default: ;
    endcase
  end

  // CONSTANT REGISTERS
  always_comb begin
    const_cmd_o = CONST_HOLD;
    const_word_a_o = load_a;
    const_word_b_o = load_b;
    if (state_i == SQ_SWEEP || state_i == SQ_ABORT || state_i == SQ_ZERO) begin
      const_cmd_o = CONST_CLEAR;
    end else if (load_valid) begin
      const_cmd_o = CONST_SHIFT;
    end else if (pass_input && pass_i == PS_REDUCE) begin
      const_cmd_o = CONST_SHIFT;
      const_word_a_o = '0;
      const_word_b_o = '0;
    end
  end

  // CPA CONTROL
  // A zeroization empties the buffer, writes zeros to every entry and empties
  // it again, so it always takes the same number of cycles.
  logic pass_setup, zero_clear, zero_fill;

  assign zero_clear = state_i == SQ_ZERO && (pc_i == 8'd0 || pc_i == 8'(FillLast + 1));
  assign zero_fill = state_i == SQ_ZERO && pc_i != 8'd0 && pc_i <= 8'(FillLast);

  assign pass_setup = state_i == SQ_PASS && pc_i == 8'd0;
  assign cpa_clear_o = (state_i == SQ_SWEEP && sweep_full_i) || state_i == SQ_ABORT ||
      (state_i == SQ_LOAD && pc_i == 8'd0) || (pass_setup && pass_i == PS_COEF) || zero_clear;
  assign cpa_fill_o = (state_i == SQ_SWEEP && !cpa_full_i && !sweep_full_i) || zero_fill;
  assign cpa_start_o = (state_i == SQ_LOAD && pc_i == 8'd0) || pass_setup;
  assign cpa_bit_shift_o = power_i[5:0];
  assign cpa_negate_o = sign_r_i;
  assign cpa_modulus_a_o = swap_i;
  assign cpa_minus_a_o = !sign_c_i;
  assign cpa_double_b_o = sign_c_i;
  assign cpa_buffer_zero_o = pass_i == PS_PICK && source_i == 2'd3;
  assign cpa_zero_data_o = substitute_i;

  always_comb begin
    cpa_pass_o = PASS_PRE;
    cpa_field_o = 2'd0;
    cpa_write_o = 1'b0;
    cpa_push_o = 1'b0;
    cpa_push_lane_b_o = 1'b1;
    if (state_i == SQ_PASS) begin
      unique case (pass_i)
        PS_SUM: begin
          cpa_pass_o  = PASS_SUM;
          cpa_write_o = 1'b1;
          cpa_push_o  = 1'b1;
        end
        PS_FIX: begin
          cpa_pass_o  = PASS_BUFFER;
          cpa_write_o = sign_r_i && !(is_inv_i && invertible_i);
        end
        PS_COEF: begin
          cpa_pass_o = PASS_COEF;
          cpa_field_o = swap_i ? 2'd2 : 2'd1;
          cpa_write_o = !is_inv_i;
          cpa_push_o = 1'b1;
          cpa_push_lane_b_o = !is_inv_i || swap_i;
        end
        PS_COPY: begin
          cpa_pass_o  = PASS_BUFFER;
          cpa_field_o = swap_i ? 2'd1 : 2'd2;
          cpa_write_o = 1'b1;
        end
        PS_REDUCE: begin
          cpa_pass_o  = PASS_REDUCE;
          cpa_write_o = invertible_i;
          cpa_push_o  = 1'b1;
        end
        PS_PICK: begin
          cpa_pass_o  = PASS_BUFFER;
          cpa_write_o = invertible_i && (source_i == 2'd1 || source_i == 2'd2 || source_i == 2'd3);
        end
        default: ;
      endcase
    end
  end

  assign cpa_in_valid_o = load_valid || pass_input;
  assign cpa_in_first_o = (load_valid && pc_i == 8'd1) || (pass_input && pc_i == 8'd1);
  assign cpa_in_last_o  = (load_valid && pc_i == 8'(NC)) || (pass_input && pc_i == 8'(NP));
  assign cpa_in_zero_o  = 9'(pc_i) < 9'(word_shift) + 9'd1;
  assign cpa_load_a_o   = load_a;
  assign cpa_load_b_o   = load_b;

  // CHECKER CONTROL
  // the SUM pass runs q words late, so its first word has weight 2^(-64q)
  logic [7:0] triple_shift, shift_residue;
  logic [5:0] sum_exponent_q;

  assign triple_shift = 8'(3) * 8'(word_shift);
  assign shift_residue = (triple_shift >= 8'd61) ? triple_shift - 8'd61 : triple_shift;
  assign chk_clear_o = state_i == SQ_SWEEP || state_i == SQ_ABORT || state_i == SQ_ZERO;
  assign chk_start_exponent_o = (state_i == SQ_PASS && pass_i == PS_SUM) ? sum_exponent_q : 6'd0;
  assign chk_check_start_o = state_i == SQ_PASS && pass_i == PS_COEF && cpa_done_i;
  assign chk_sign_o = sign_r_i;

  // RESULT PORT CHECK
  // An inverse is checked against c + k*M instead, except the zero written
  // for a modulus of 1.
  // The power residue and the weight of the first SUM word are registered to
  // keep the mod-61 reductions off the paths into the residues. Their inputs
  // are fixed from dispatch, long before the first pass.
  logic [7:0] power_sum;
  logic [5:0] power_residue_q;

  assign power_sum = shift_residue + 8'(power_i[5:0]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      power_residue_q <= '0;
      sum_exponent_q  <= '0;
    end else if (zeroize_end_i) begin
      power_residue_q <= '0;
      sum_exponent_q  <= '0;
    end else begin
      power_residue_q <= (power_sum >= 8'd122) ? 6'(power_sum - 8'd122) :
                         (power_sum >= 8'd61) ? 6'(power_sum - 8'd61) : 6'(power_sum);
      sum_exponent_q <= (shift_residue != '0) ? 6'(8'd61 - shift_residue) : 6'd0;
    end
  end

  assign chk_power_residue_o = power_residue_q;
  assign chk_port_clear_o = state_i == SQ_SLOT;
  assign chk_port_required_o = is_inv_i ? 3'b001 : 3'b111;

  always_comb begin
    chk_port_expect_o = {EXPECT_NONE, EXPECT_NONE, EXPECT_NONE};
    if (substitute_i) begin
      chk_port_expect_o = is_inv_i ? {EXPECT_NONE, EXPECT_NONE, EXPECT_ZERO} :
                                     {EXPECT_ZERO, EXPECT_ZERO, EXPECT_ZERO};
    end else if (!is_inv_i) begin
      chk_port_expect_o = swap_i ? {EXPECT_CU, EXPECT_CM, EXPECT_G} :
                                   {EXPECT_CM, EXPECT_CU, EXPECT_G};
    end else if (!invertible_i) begin
      chk_port_expect_o[0] = EXPECT_G;
    end else if (unit_modulus_i) begin
      chk_port_expect_o[0] = EXPECT_ZERO;
    end
  end

  always_comb begin
    chk_fold_enable_o = '0;
    chk_fold_target_o = {RES_B0, RES_A0};
    unique case (state_i)
      SQ_LOAD: chk_fold_enable_o = 2'b11;
      SQ_PASS: begin
        unique case (pass_i)
          PS_SUM: begin
            chk_fold_enable_o = 2'b01;
            chk_fold_target_o = {RES_B0, RES_SUM};
          end
          PS_COEF: begin
            chk_fold_enable_o = 2'b11;
            chk_fold_target_o = {RES_CM, RES_CU};
          end
          default: ;
        endcase
      end
      default: ;
    endcase
  end

  // ASSERTIONS
  `SLX_ASSERT(ResidueZeroized, zeroize_end_i |=> power_residue_q == '0 && sum_exponent_q == '0,
              clk_i, rst_ni)
  `SLX_ASSERT_KNOWN(CommandKnown, {cmd_o, const_cmd_o, cpa_pass_o}, clk_i, rst_ni)

endmodule
