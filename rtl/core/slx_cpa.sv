// Word-serial carry-propagate unit of a core with two lanes and a word buffer.
`include "slx_assert.svh"

module slx_cpa
  import slx_pkg::*;
  import slx_core_pkg::*;
#(
    parameter  int unsigned W  = 64,
    localparam int unsigned FW = slx_field_words(W),
    localparam int unsigned RA = $clog2(3 * FW)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,  // zeroes the lane registers and empties the buffer
    input logic zeroize_end_i,  // last cycle of a zeroization, assertions only
    input logic buffer_fill_i,  // pushes zero words while the sweep runs
    output logic buffer_full_o,

    // pass setup, taken when start_i is high
    input logic            start_i,
    input slx_pass_e       pass_i,
    input logic            negate_i,       // COEF: both lanes negated
    input logic      [5:0] bit_shift_i,    // SUM: left shift of both lanes within a word
    input logic            zero_data_i,    // written words are zero
    input logic      [1:0] field_i,        // field written by lane A
    input logic            write_i,        // lane A writes the result slot
    input logic            push_i,         // a lane pushes into the buffer
    input logic            push_lane_b_i,
    input logic            buffer_zero_i,  // BUFFER: zero words instead of the buffer
    input logic            minus_a_i,      // REDUCE: lane A adds -M, else +M
    input logic            double_b_i,     // REDUCE: lane B adds 2*M, else nothing
    input logic            modulus_a_i,    // REDUCE: M is a0, else b0

    // input words, one per cycle while in_valid_i is high
    input logic              in_valid_i,
    input logic              in_first_i,
    input logic              in_last_i,
    input logic              in_zero_i,      // SUM: a zero word ahead of the state words
    input logic [63:0]       load_word_a_i,
    input logic [63:0]       load_word_b_i,
    input logic [11:0][63:0] read_word_i,
    input logic [63:0]       const_low_a_i,
    input logic [63:0]       const_low_b_i,

    // triples into slx_red
    output slx_const_cmd_e        triple_cmd_o,
    output logic           [63:0] triple_word_a_o,
    output logic           [63:0] triple_word_b_o,

    // result slot
    output logic          res_wr_valid_o,
    output logic [RA-1:0] res_wr_addr_o,
    output logic [  63:0] res_wr_data_o,

    // end of pass
    output logic done_o,    // pulse with the last output word
    output logic sign_a_o,  // sign of the value on each lane
    output logic sign_b_o,
    output logic unit_o,    // lane A value was 1 or -1

    // words for the checker, inputs in PRE and lane outputs otherwise
    output logic [1:0]       fold_valid_o,
    output logic [1:0]       fold_first_o,
    output logic [1:0]       fold_last_o,
    output logic [1:0][63:0] fold_word_o
);

  localparam int unsigned BufferDepth = slx_buffer_depth(W);

  // PASS SETUP
  slx_pass_e pass_q;
  logic negate_q, zero_data_q, write_q, push_q, push_lane_b_q, buffer_zero_q;
  logic minus_a_q, double_b_q, modulus_a_q;
  logic [5:0] bit_shift_q;
  logic [RA-1:0] field_base_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_q <= PASS_PRE;
      negate_q <= 1'b0;
      zero_data_q <= 1'b0;
      write_q <= 1'b0;
      push_q <= 1'b0;
      push_lane_b_q <= 1'b0;
      buffer_zero_q <= 1'b0;
      minus_a_q <= 1'b0;
      double_b_q <= 1'b0;
      modulus_a_q <= 1'b0;
      bit_shift_q <= '0;
      field_base_q <= '0;
    end else if (start_i || clear_i) begin
      pass_q <= start_i ? pass_i : PASS_PRE;
      negate_q <= start_i && negate_i;
      zero_data_q <= start_i && zero_data_i;
      write_q <= start_i && write_i;
      push_q <= start_i && push_i;
      push_lane_b_q <= start_i && push_lane_b_i;
      buffer_zero_q <= start_i && buffer_zero_i;
      minus_a_q <= start_i && minus_a_i;
      double_b_q <= start_i && double_b_i;
      modulus_a_q <= start_i && modulus_a_i;
      bit_shift_q <= (start_i && pass_i == PASS_SUM) ? bit_shift_i : 6'd0;
      field_base_q <= start_i ? RA'(field_i * FW) : '0;
    end
  end

  // BUFFER
  logic [63:0] buffer_word, push_word;
  logic buffer_pop, buffer_push, unused_push_ready, unused_pop_valid, unused_empty;
  logic [$clog2(BufferDepth+1)-1:0] unused_count;

  assign buffer_pop = in_valid_i && (pass_q == PASS_REDUCE ||
                                     (pass_q == PASS_BUFFER && !buffer_zero_q));

  slx_fifo #(
      .Width(64),
      .Depth(BufferDepth)
  ) u_buffer (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .push_valid_i(buffer_push),
      .push_ready_o(unused_push_ready),
      .push_data_i (push_word),
      .pop_valid_o (unused_pop_valid),
      .pop_ready_i (buffer_pop),
      .pop_data_o  (buffer_word),
      .count_o     (unused_count),
      .full_o      (buffer_full_o),
      .empty_o     (unused_empty)
  );

  // LANE OPERANDS
  logic [63:0] modulus_word, double_word;
  logic load_top_a_q, load_top_b_q, modulus_top_q;
  logic [4:0][63:0] operand_a, operand_b;
  logic [3:0] preset_a, preset_b;

  assign modulus_word = modulus_a_q ? const_low_a_i : const_low_b_i;
  assign double_word  = {modulus_word[62:0], in_first_i ? 1'b0 : modulus_top_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_top_a_q  <= 1'b0;
      load_top_b_q  <= 1'b0;
      modulus_top_q <= 1'b0;
    end else if (clear_i || in_valid_i) begin
      load_top_a_q  <= !clear_i && load_word_a_i[63];
      load_top_b_q  <= !clear_i && load_word_b_i[63];
      modulus_top_q <= !clear_i && modulus_word[63];
    end
  end

  always_comb begin
    operand_a = '0;
    operand_b = '0;
    preset_a  = '0;
    preset_b  = '0;
    unique case (pass_q)
      PASS_PRE: begin
        operand_a[0] = load_word_a_i;
        operand_a[1] = {load_word_a_i[62:0], in_first_i ? 1'b0 : load_top_a_q};
        operand_b[0] = load_word_b_i;
        operand_b[1] = {load_word_b_i[62:0], in_first_i ? 1'b0 : load_top_b_q};
      end
      PASS_SUM: begin
        for (int i = 0; i < 4; i++) begin
          operand_a[i] = in_zero_i ? 64'd0 : read_word_i[i];
          operand_b[i] = ~operand_a[i];
        end
        preset_b = 4'b1111;
      end
      PASS_BUFFER: begin
        operand_a[0] = buffer_zero_q ? 64'd0 : buffer_word;
      end
      PASS_COEF: begin
        for (int i = 0; i < 4; i++) begin
          operand_a[i] = negate_q ? ~read_word_i[4+i] : read_word_i[4+i];
          operand_b[i] = negate_q ? ~read_word_i[8+i] : read_word_i[8+i];
        end
        preset_a = {4{negate_q}};
        preset_b = {4{negate_q}};
      end
      PASS_REDUCE: begin
        operand_a[0] = buffer_word;
        operand_a[1] = minus_a_q ? ~modulus_word : modulus_word;
        preset_a = {3'b000, minus_a_q};
        operand_b[0] = buffer_word;
        operand_b[1] = double_b_q ? double_word : 64'd0;
      end
      default: ;
    endcase
  end

  // LANES
  logic lane_valid_a, lane_first_a, lane_last_a, lane_valid_b, lane_first_b, lane_last_b;
  logic [63:0] lane_word_a, lane_word_b;

  slx_cpa_lane u_lane_a (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_i),
      .zeroize_end_i(zeroize_end_i),
      .valid_i      (in_valid_i),
      .first_i      (in_first_i),
      .last_i       (in_last_i),
      .operand_i    (operand_a),
      .preset_i     (preset_a),
      .valid_o      (lane_valid_a),
      .first_o      (lane_first_a),
      .last_o       (lane_last_a),
      .word_o       (lane_word_a)
  );

  slx_cpa_lane u_lane_b (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_i),
      .zeroize_end_i(zeroize_end_i),
      .valid_i      (in_valid_i),
      .first_i      (in_first_i),
      .last_i       (in_last_i),
      .operand_i    (operand_b),
      .preset_i     (preset_b),
      .valid_o      (lane_valid_b),
      .first_o      (lane_first_b),
      .last_o       (lane_last_b),
      .word_o       (lane_word_b)
  );

  // END-OF-PASS FLAGS
  logic sign_a_q, sign_b_q, unit_one_q, unit_minus_q;
  logic unit_one_d, unit_minus_d;

  assign unit_one_d = (lane_first_a || unit_one_q) &&
      (lane_word_a == (lane_first_a ? 64'd1 : 64'd0));
  assign unit_minus_d = (lane_first_a || unit_minus_q) && (lane_word_a == '1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sign_a_q <= 1'b0;
      sign_b_q <= 1'b0;
      unit_one_q <= 1'b0;
      unit_minus_q <= 1'b0;
    end else if (clear_i) begin
      sign_a_q <= 1'b0;
      sign_b_q <= 1'b0;
      unit_one_q <= 1'b0;
      unit_minus_q <= 1'b0;
    end else if (lane_valid_a) begin
      unit_one_q   <= unit_one_d;
      unit_minus_q <= unit_minus_d;
      if (lane_last_a) begin
        sign_a_q <= lane_word_a[63];
        sign_b_q <= lane_word_b[63];
      end
    end
  end

  assign sign_a_o = sign_a_q;
  assign sign_b_o = sign_b_q;
  assign unit_o   = unit_one_q || unit_minus_q;

  // FUNNEL SHIFT AND OUTPUT REGISTERS
  logic [63:0] previous_a_q, previous_b_q, out_a_q, out_b_q;
  logic out_valid_q, out_last_q;
  logic [RA-1:0] count_q, count_d, addr_q;

  assign count_d = lane_first_a ? '0 : count_q + 1'b1;

  function automatic logic [63:0] funnel(input logic [63:0] word, input logic [63:0] previous,
                                         input logic [5:0] amount);
    return (word << amount) | ((amount == 6'd0) ? 64'd0 : (previous >> (7'd64 - 7'(amount))));
  endfunction

  always_ff @(posedge clk_i) begin
    if (clear_i) begin
      previous_a_q <= '0;
      previous_b_q <= '0;
      out_a_q <= '0;
      out_b_q <= '0;
    end else if (lane_valid_a) begin
      previous_a_q <= lane_word_a;
      previous_b_q <= lane_word_b;
      out_a_q <= funnel(lane_word_a, lane_first_a ? 64'd0 : previous_a_q, bit_shift_q);
      out_b_q <= funnel(lane_word_b, lane_first_a ? 64'd0 : previous_b_q, bit_shift_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_last_q <= 1'b0;
      count_q <= '0;
      addr_q <= '0;
    end else begin
      out_valid_q <= lane_valid_a && !clear_i;
      out_last_q  <= lane_last_a;
      if (lane_valid_a) begin
        count_q <= count_d;
        addr_q  <= field_base_q + count_d;
      end
    end
  end

  assign buffer_push = (out_valid_q && push_q) || buffer_fill_i;
  assign push_word = buffer_fill_i ? 64'd0 : (push_lane_b_q ? out_b_q : out_a_q);

  assign res_wr_valid_o = out_valid_q && write_q;
  assign res_wr_addr_o = addr_q;
  assign res_wr_data_o = zero_data_q ? 64'd0 : out_a_q;

  assign triple_cmd_o = clear_i ? CONST_CLEAR :
                        (out_valid_q && pass_q == PASS_PRE) ? CONST_SHIFT : CONST_HOLD;
  assign triple_word_a_o = out_a_q;
  assign triple_word_b_o = out_b_q;

  assign done_o = out_valid_q && out_last_q;

  // CHECKER PORTS
  assign fold_valid_o[0] = (pass_q == PASS_PRE) ? in_valid_i : lane_valid_a;
  assign fold_first_o[0] = (pass_q == PASS_PRE) ? in_first_i : lane_first_a;
  assign fold_last_o[0] = (pass_q == PASS_PRE) ? in_last_i : lane_last_a;
  assign fold_word_o[0] = (pass_q == PASS_PRE) ? load_word_a_i : lane_word_a;
  assign fold_valid_o[1] = (pass_q == PASS_PRE) ? in_valid_i : lane_valid_b;
  assign fold_first_o[1] = (pass_q == PASS_PRE) ? in_first_i : lane_first_b;
  assign fold_last_o[1] = (pass_q == PASS_PRE) ? in_last_i : lane_last_b;
  assign fold_word_o[1] = (pass_q == PASS_PRE) ? load_word_b_i : lane_word_b;

  // ASSERTIONS
  logic state_cleared;

  assign state_cleared = previous_a_q == '0 && previous_b_q == '0 && out_a_q == '0 && out_b_q == '0 &&
      !load_top_a_q && !load_top_b_q && !modulus_top_q && !sign_a_q && !sign_b_q && !unit_one_q &&
      !unit_minus_q && bit_shift_q == '0 && !negate_q && !minus_a_q && !double_b_q &&
      !modulus_a_q && unused_empty;

  `SLX_ASSERT(Zeroized, zeroize_end_i |=> state_cleared, clk_i, rst_ni)

  // The buffer storage is read through the hierarchy, because the FIFO has
  // no port that shows it.
  for (genvar e = 0; e < BufferDepth; e++) begin : gen_buffer_zeroized
    `SLX_ASSERT(BufferZeroized, zeroize_end_i |=> u_buffer.storage_q[e] == '0, clk_i, rst_ni)
  end

  `SLX_ASSERT(LanesInStep, lane_valid_a == lane_valid_b, clk_i, rst_ni)
  `SLX_ASSERT(NoStartMidPass, !(start_i && (in_valid_i || lane_valid_a)), clk_i, rst_ni)
  `SLX_ASSERT(PopHasData, !buffer_pop || !unused_empty, clk_i, rst_ni)
  `SLX_ASSERT(PushHasRoom, !buffer_push || !buffer_full_o, clk_i, rst_ni)

endmodule
