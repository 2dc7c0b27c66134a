// Staging banks of both slots and the shifted operand word stream.
`include "slx_assert.svh"

module slx_stage_store
  import slx_pkg::*;
#(
    parameter int unsigned W = 1024,
    localparam int unsigned Slots = 2,
    localparam int unsigned BeatsMax = (W + BeatBits - 1) / BeatBits,
    localparam int unsigned BeatIndexBits = (BeatsMax > 1) ? $clog2(BeatsMax) : 1,
    localparam int unsigned ZeroBits = $clog2(BeatsMax + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    output logic clear_done_o,

    input logic                     beat_valid_i,
    input logic                     beat_slot_i,
    input logic                     beat_operand_i,
    input logic [BeatIndexBits-1:0] beat_index_i,
    input logic [     BeatBits-1:0] beat_data_i,
    input logic                     beat_error_i,
    input logic [              1:0] beat_halves_i,
    input logic [        Slots-1:0] accepting_i,     // slot takes operand beats

    input logic [   Slots-1:0] zero_i,              // slot is being cleared
    input logic [ZeroBits-1:0] zero_count_i[Slots],

    input  logic                 word_start_i,
    input  logic                 stream_slot_i,
    input  logic [PowerBits-1:0] stream_power_i,
    input  logic                 stream_swap_i,
    input  logic                 stream_substitute_i,  // stream a0 = b0 = 1
    input  logic [WidthBits-1:0] stream_width_i,
    output logic                 stream_active_o,

    output logic                word_valid_o,
    output logic [WordBits-1:0] word_a_o,
    output logic [WordBits-1:0] word_b_o,
    output logic                word_last_o
);

  // SIZES
  localparam int unsigned Operands = 2;
  localparam int unsigned WordsMax = (W + WordBits - 1) / WordBits;
  localparam int unsigned BankAddrBits = (BeatsMax > 1) ? $clog2(BeatsMax) : 1;
  localparam int unsigned LaneBits = $clog2(BeatBits);
  localparam int unsigned ShiftBits = $clog2(WordBits);
  localparam int unsigned PositionBits = $clog2(2 * WordsMax + 1);
  localparam int unsigned CountBits = $clog2(WordsMax + 1);

  function automatic logic [WidthBits-1:0] beats_of(input logic [WidthBits-1:0] width);
    return WidthBits'(((WidthBits + 1)'(width) + (WidthBits + 1)'(BeatBits - 1)) >> LaneBits);
  endfunction

  function automatic logic [WidthBits-1:0] words_of(input logic [WidthBits-1:0] width);
    return WidthBits'(((WidthBits + 1)'(width) + (WidthBits + 1)'(WordBits - 1)) >> ShiftBits);
  endfunction

  // POST-RESET SWEEP
  // Same pattern as the clearing of a slot: one row a cycle, then a read-back.
  logic [ZeroBits-1:0] sweep_addr_q;
  logic clear_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_addr_q <= '0;
      clear_done_q <= 1'b0;
    end else if (!clear_done_q) begin
      sweep_addr_q <= sweep_addr_q + 1'b1;
      clear_done_q <= (sweep_addr_q == ZeroBits'(BeatsMax));
    end
  end

  assign clear_done_o = clear_done_q;

  // STAGING BANKS
  // Each operand is split into an even-word and an odd-word bank, so any two
  // adjacent words of the funnel shift are read in one cycle.
  // Each slot has its own banks, so a slot is cleared while the other fills.
  logic [Slots-1:0][Operands-1:0][1:0] bank_write;
  logic [Slots-1:0][BankAddrBits-1:0] bank_write_addr;
  logic [Slots-1:0][BeatBits-1:0] bank_write_data;
  logic [Slots-1:0][1:0] bank_read;  // 0 even, 1 odd
  logic [BankAddrBits-1:0] bank_read_addr[Slots][2];
  logic [WordBits-1:0] bank_read_data[Slots][Operands][2];
  logic beat_write;

  assign beat_write = beat_valid_i && accepting_i[beat_slot_i] && !beat_error_i;

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      bank_write[s] = '0;
      bank_write_addr[s] = BankAddrBits'(beat_index_i);
      bank_write_data[s] = beat_data_i;
      if (!clear_done_q) begin
        bank_write[s] = {Operands * 2{sweep_addr_q < ZeroBits'(BeatsMax)}};
        bank_write_addr[s] = BankAddrBits'(sweep_addr_q);
        bank_write_data[s] = '0;
      end else if (zero_i[s]) begin
        bank_write[s] = {Operands * 2{zero_count_i[s] < ZeroBits'(BeatsMax)}};
        bank_write_addr[s] = BankAddrBits'(zero_count_i[s]);
        bank_write_data[s] = '0;
      end else if (beat_slot_i == 1'(s)) begin
        bank_write[s][beat_operand_i] = beat_halves_i & {2{beat_write}};
      end
    end
  end

  for (genvar slot = 0; slot < Slots; slot++) begin : gen_slot
    for (genvar operand = 0; operand < Operands; operand++) begin : gen_operand
      for (genvar half = 0; half < 2; half++) begin : gen_half
        slx_ram_1r1w #(
            .Width(WordBits),
            .Depth(BeatsMax)
        ) u_bank (
            .clk_i(clk_i),
            .rst_ni(rst_ni),
            .write_i(bank_write[slot][operand][half]),
            .write_addr_i(bank_write_addr[slot]),
            .write_data_i(bank_write_data[slot][half*WordBits+:WordBits]),
            .read_i(bank_read[slot][half]),
            .read_addr_i(bank_read_addr[slot][half]),
            .read_data_o(bank_read_data[slot][operand][half])
        );
      end
    end
  end

  // WORD STREAM
  // Word i of a core operand is bits 64*(i + off) + shift of the stored one,
  // so each cycle reads stored words j = i + off and j + 1 from both banks.
  logic stream_active_q;
  logic [CountBits-1:0] stream_count_q;
  logic stream_slot_q;
  logic [PositionBits-1:0] stream_offset_q;
  logic [ShiftBits-1:0] stream_shift_q;
  logic stream_swap_q;
  logic stream_substitute_q;
  logic [CountBits-1:0] stream_words_q;
  logic [PositionBits-1:0] stream_beats_q;
  logic stream_last;
  logic [PositionBits-1:0] position;
  logic [PositionBits-1:0] even_index;
  logic [PositionBits-1:0] odd_index;
  logic even_ok;
  logic odd_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_active_q <= 1'b0;
      stream_count_q  <= '0;
    end else if (word_start_i) begin
      stream_active_q <= 1'b1;
      stream_count_q  <= '0;
    end else if (stream_active_q) begin
      stream_active_q <= !stream_last;
      stream_count_q  <= stream_count_q + 1'b1;
    end
  end

  // The power, swap and substitution of the operands return to zero after the last word.
  always_ff @(posedge clk_i) begin
    if (word_start_i) begin
      stream_slot_q <= stream_slot_i;
      stream_offset_q <= PositionBits'(stream_power_i >> ShiftBits);
      stream_shift_q <= ShiftBits'(stream_power_i);
      stream_swap_q <= stream_swap_i;
      stream_substitute_q <= stream_substitute_i;
      stream_words_q <= CountBits'(words_of(stream_width_i));
      stream_beats_q <= PositionBits'(beats_of(stream_width_i));
    end else if (stream_active_q && stream_last) begin
      stream_offset_q <= '0;
      stream_shift_q <= '0;
      stream_swap_q <= 1'b0;
      stream_substitute_q <= 1'b0;
    end
  end

  assign stream_active_o = stream_active_q;

  assign stream_last = (stream_count_q == stream_words_q - 1'b1);
  assign position = stream_offset_q + PositionBits'(stream_count_q);
  assign even_index = (position + 1'b1) >> 1;
  assign odd_index = position >> 1;
  assign even_ok = (even_index < stream_beats_q);
  assign odd_ok = (odd_index < stream_beats_q);

  // The sweep and the clearing of a slot end by reading back a cleared word,
  // so no RAM output register keeps old data.
  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      bank_read_addr[s][0] = BankAddrBits'(even_index);
      bank_read_addr[s][1] = BankAddrBits'(odd_index);
      if (!clear_done_q) begin
        bank_read[s] = {2{sweep_addr_q == ZeroBits'(BeatsMax)}};
        bank_read_addr[s][0] = '0;
        bank_read_addr[s][1] = '0;
      end else if (zero_i[s]) begin
        bank_read[s] = {2{zero_count_i[s] == ZeroBits'(BeatsMax)}};
        bank_read_addr[s][0] = '0;
        bank_read_addr[s][1] = '0;
      end else begin
        bank_read[s][0] = stream_active_q && stream_slot_q == 1'(s) && !stream_substitute_q &&
                          even_ok;
        bank_read[s][1] = stream_active_q && stream_slot_q == 1'(s) && !stream_substitute_q &&
                          odd_ok;
      end
    end
  end

  // fetch stage, in step with the RAM read
  logic fetch_valid_q;
  logic fetch_slot_q;
  logic fetch_last_q;
  logic fetch_first_q;
  logic fetch_odd_q;
  logic fetch_even_ok_q;
  logic fetch_odd_ok_q;
  logic [ShiftBits-1:0] fetch_shift_q;
  logic fetch_swap_q;
  logic fetch_substitute_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_valid_q <= 1'b0;
    end else begin
      fetch_valid_q <= stream_active_q && !word_start_i;
    end
  end

  always_ff @(posedge clk_i) begin
    fetch_slot_q <= stream_slot_q;
    fetch_last_q <= stream_last;
    fetch_first_q <= (stream_count_q == '0);
    fetch_odd_q <= position[0];
    fetch_even_ok_q <= even_ok && !stream_substitute_q;
    fetch_odd_ok_q <= odd_ok && !stream_substitute_q;
    fetch_shift_q <= stream_shift_q;
    fetch_swap_q <= stream_swap_q;
    fetch_substitute_q <= stream_substitute_q;
  end

  // funnel shift
  logic [WordBits-1:0] lower_word  [Operands];
  logic [WordBits-1:0] upper_word  [Operands];
  logic [WordBits-1:0] shifted_word[Operands];
  logic [WordBits-1:0] word_a_d;
  logic [WordBits-1:0] word_b_d;

  always_comb begin
    for (int op = 0; op < Operands; op++) begin
      logic [WordBits-1:0] even_word;
      logic [WordBits-1:0] odd_word;
      even_word = fetch_even_ok_q ? bank_read_data[fetch_slot_q][op][0] : '0;
      odd_word = fetch_odd_ok_q ? bank_read_data[fetch_slot_q][op][1] : '0;
      lower_word[op] = fetch_odd_q ? odd_word : even_word;
      upper_word[op] = fetch_odd_q ? even_word : odd_word;
      shifted_word[op] = WordBits'({upper_word[op], lower_word[op]} >> fetch_shift_q);
    end

    if (!clear_done_q) begin
      word_a_d = '0;
      word_b_d = '0;
    end else if (fetch_substitute_q) begin
      word_a_d = WordBits'(fetch_first_q);
      word_b_d = WordBits'(fetch_first_q);
    end else if (fetch_swap_q) begin
      word_a_d = shifted_word[1];
      word_b_d = shifted_word[0];
    end else begin
      word_a_d = shifted_word[0];
      word_b_d = shifted_word[1];
    end
  end

  logic word_valid_q;
  logic word_last_q;
  logic [WordBits-1:0] word_a_q;
  logic [WordBits-1:0] word_b_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_valid_q <= 1'b0;
      word_last_q  <= 1'b0;
    end else begin
      word_valid_q <= fetch_valid_q && !word_start_i;
      word_last_q  <= fetch_valid_q && !word_start_i && fetch_last_q;
    end
  end

  // The word registers return to zero between words, so no operand word stays behind.
  always_ff @(posedge clk_i) begin
    word_a_q <= fetch_valid_q ? word_a_d : '0;
    word_b_q <= fetch_valid_q ? word_b_d : '0;
  end

  assign word_valid_o = word_valid_q;
  assign word_last_o = word_last_q;
  assign word_a_o = word_a_q;
  assign word_b_o = word_b_q;

  // ASSERTIONS
  `SLX_ASSERT_KNOWN(StartKnown, word_start_i, clk_i, rst_ni)
  `SLX_ASSERT_KNOWN(WordValidKnown, word_valid_o, clk_i, rst_ni)
  `SLX_ASSERT_IMM(NoWriteWhileSweep, clear_done_q || !beat_write, clk_i, rst_ni)

`ifndef SYNTHESIS
`ifndef SLX_RAM_MACRO
  // Every bank row and output register of a slot is zero once its clearing ends.
  logic [Slots-1:0][Operands-1:0][1:0] bank_clear;

  for (genvar slot = 0; slot < Slots; slot++) begin : gen_clear_check
    for (genvar operand = 0; operand < Operands; operand++) begin : gen_operand
      for (genvar half = 0; half < 2; half++) begin : gen_half
        always_comb begin
          bank_clear[slot][operand][half] =
              (gen_slot[slot].gen_operand[operand].gen_half[half].u_bank.read_data_o == '0);
          for (int row = 0; row < BeatsMax; row++) begin
            if (gen_slot[slot].gen_operand[operand].gen_half[half].u_bank.storage_q[row] != '0) begin
              bank_clear[slot][operand][half] = 1'b0;
            end
          end
        end
      end
    end

    `SLX_ASSERT(SlotCleared,
                clear_done_q && zero_i[slot] && zero_count_i[slot] == ZeroBits'(BeatsMax)
                |=> &bank_clear[slot],
                clk_i, rst_ni)
  end

  `SLX_ASSERT(SweepCleared, !clear_done_q && sweep_addr_q == ZeroBits'(BeatsMax) |=> &bank_clear,
              clk_i, rst_ni)
`endif
`endif

endmodule
