// Debug readout of one halted core: a 32-bit word of a reduction register, converted in place.
`include "slx_assert.svh"

module slx_dbg
  import slx_pkg::*;
  import slx_core_pkg::*;
#(
    parameter  int unsigned W  = 64,
    localparam int unsigned NA = W + 2,
    localparam int unsigned NB = W + 4,
    localparam int unsigned D  = slx_delta_bits(W)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic       halted_i,    // state stable, no update in flight
    input logic       select_i,    // restart with a new selection
    input logic [3:0] register_i,
    input logic [7:0] word_i,

    input logic        [           1:0][NA-1:0] ab_sum_i,
    input logic        [           1:0][NA-1:0] ab_carry_i,
    input logic        [           3:0][NB-1:0] bz_sum_i,    // u y m n
    input logic        [           3:0][NB-1:0] bz_carry_i,
    input logic signed [         D-1:0]         delta_i,
    input logic        [  IterBits-1:0]         count_i,
    input logic        [DbgJobBits-1:0]         job_i,

    output logic        ready_o,
    output logic [31:0] data_o
);

  // TopChunk holds bit W and the top bits that every cycle folds into the
  // sum vector. Words above it read as the sign of the value.
  localparam int unsigned TopChunk = W / 32;
  localparam int unsigned Chunks = TopChunk + 1;
  localparam int unsigned Groups = (Chunks + 7) / 8;
  localparam int unsigned PadBits = 256 * Groups;
  localparam int unsigned Pairs = 6;
  localparam int unsigned Picks = Pairs * 8;

  // SIGN-EXTENDED PAIRS
  logic [Pairs-1:0][PadBits-1:0] pad_sum, pad_carry;

  for (genvar v = 0; v < 2; v++) begin : gen_pad_ab
    assign pad_sum[v]   = PadBits'($signed(ab_sum_i[v]));
    assign pad_carry[v] = PadBits'($signed(ab_carry_i[v]));
  end

  for (genvar v = 0; v < 4; v++) begin : gen_pad_bz
    assign pad_sum[2+v]   = PadBits'($signed(bz_sum_i[v]));
    assign pad_carry[2+v] = PadBits'($signed(bz_carry_i[v]));
  end

  // CONVERSION CONTROL
  logic active_q, done_q;
  logic [3:0] register_q;
  logic [7:0] word_q;
  logic [6:0] chunk_q, last_q;
  logic [Pairs-1:0] pair_hot_q;
  logic s0_valid_q, s1_valid_q, s2_valid_q;
  logic s0_first_q, s1_first_q, s2_first_q;
  logic s0_last_q, s1_last_q, s2_last_q;
  logic flush, busy, start;

  assign flush = select_i || !halted_i;
  assign busy  = active_q || s0_valid_q || s1_valid_q || s2_valid_q;
  assign start = !flush && !busy && !done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q   <= 1'b0;
      register_q <= '0;
      word_q     <= '0;
      chunk_q    <= '0;
      last_q     <= '0;
      pair_hot_q <= '0;
    end else if (flush) begin
      active_q <= 1'b0;
    end else if (start) begin
      active_q <= 1'b1;
      register_q <= register_i;
      word_q <= word_i;
      chunk_q <= '0;
      last_q     <= (register_i >= 4'(Pairs)) ? 7'd0 :
                    (32'(word_i) > TopChunk) ? 7'(TopChunk) : 7'(word_i);
      for (int p = 0; p < Pairs; p++) pair_hot_q[p] <= register_i == 4'(p);
    end else if (active_q) begin
      chunk_q <= chunk_q + 7'd1;
      if (chunk_q == last_q) active_q <= 1'b0;
    end
  end

  // STAGE 0: ONE-HOT PICKS
  // The picks are registered once per group, so each copy drives only the
  // 64 bits of its own group.
  logic [Groups-1:0][Picks-1:0] pick_q;
  logic [Groups-1:0] group_hot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s0_valid_q <= 1'b0;
      s0_first_q <= 1'b0;
      s0_last_q  <= 1'b0;
    end else begin
      s0_valid_q <= active_q && !flush;
      s0_first_q <= chunk_q == '0;
      s0_last_q  <= chunk_q == last_q;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int g = 0; g < Groups; g++) begin
      group_hot_q[g] <= 32'(chunk_q[6:3]) == g;
      for (int p = 0; p < Pairs; p++) begin
        for (int l = 0; l < 8; l++) pick_q[g][8*p+l] <= pair_hot_q[p] && 32'(chunk_q[2:0]) == l;
      end
    end
  end

  // STAGE 1: CHUNK WITHIN EACH GROUP
  logic [Groups-1:0][31:0] group_sum_q, group_carry_q;
  logic [Groups-1:0] s1_group_q;

  always_ff @(posedge clk_i) begin
    for (int g = 0; g < Groups; g++) begin
      logic [31:0] sum_word, carry_word;
      sum_word   = '0;
      carry_word = '0;
      for (int p = 0; p < Pairs; p++) begin
        for (int l = 0; l < 8; l++) begin
          sum_word |= {32{pick_q[g][8*p+l]}} & pad_sum[p][256*g+32*l+:32];
          carry_word |= {32{pick_q[g][8*p+l]}} & pad_carry[p][256*g+32*l+:32];
        end
      end
      group_sum_q[g]   <= sum_word;
      group_carry_q[g] <= carry_word;
    end
    s1_group_q <= group_hot_q;
  end

  // STAGE 2: GROUP
  logic [31:0] word_sum_q, word_carry_q;

  always_ff @(posedge clk_i) begin
    logic [31:0] sum_word, carry_word;
    sum_word   = '0;
    carry_word = '0;
    for (int g = 0; g < Groups; g++) begin
      sum_word |= {32{s1_group_q[g]}} & group_sum_q[g];
      carry_word |= {32{s1_group_q[g]}} & group_carry_q[g];
    end
    word_sum_q   <= sum_word;
    word_carry_q <= carry_word;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_first_q <= 1'b0;
      s1_last_q  <= 1'b0;
      s2_valid_q <= 1'b0;
      s2_first_q <= 1'b0;
      s2_last_q  <= 1'b0;
    end else begin
      s1_valid_q <= s0_valid_q && !flush;
      s1_first_q <= s0_first_q;
      s1_last_q  <= s0_last_q;
      s2_valid_q <= s1_valid_q && !flush;
      s2_first_q <= s1_first_q;
      s2_last_q  <= s1_last_q;
    end
  end

  // STAGE 3: WORD-SERIAL ADD
  // A held pair is renormalized by a half adder every cycle, so its vectors
  // change while its value stays. Chunk j + 1 is sampled one cycle after
  // chunk j, and by then a carry out of bit 31 of chunk j, where both vectors
  // had a one, has moved into chunk j + 1. That carry is dropped here so it
  // is counted once.
  logic [32:0] chunk_total;
  logic carry_q;
  logic [31:0] small_word, data_q;

  assign chunk_total = 33'(word_sum_q) + 33'(word_carry_q) + 33'(carry_q && !s2_first_q);

  always_comb begin
    small_word = '0;
    unique case (register_q)
      4'd6: small_word = (word_q == '0) ? 32'($signed(delta_i)) : {32{delta_i[D-1]}};
      4'd7: small_word = (word_q == '0) ? count_i : '0;
      4'd8: small_word = (word_q == '0) ? 32'(job_i) : '0;
      default: ;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carry_q <= 1'b0;
      done_q  <= 1'b0;
    end else if (flush) begin
      done_q <= 1'b0;
    end else if (s2_valid_q) begin
      carry_q <= chunk_total[32] && !(word_sum_q[31] && word_carry_q[31]);
      if (s2_last_q) done_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q && s2_last_q) begin
      data_q <= (register_q >= 4'(Pairs)) ? small_word :
                (32'(word_q) > TopChunk) ? {32{chunk_total[31]}} : chunk_total[31:0];
    end
  end

  assign ready_o = done_q && halted_i;
  assign data_o  = data_q;

  // ASSERTIONS
  `SLX_ASSERT(PicksOneHot, !s0_valid_q || $onehot(pick_q[0]) || register_q >= 4'(Pairs), clk_i,
              rst_ni)
  `SLX_ASSERT(GroupOneHot, !s0_valid_q || $onehot(group_hot_q), clk_i, rst_ni)
  `SLX_ASSERT(ReadyOnlyHalted, !ready_o || halted_i, clk_i, rst_ni)
  `SLX_ASSERT(ChunkInRange, !active_q || 32'(chunk_q) <= TopChunk, clk_i, rst_ni)

endmodule
