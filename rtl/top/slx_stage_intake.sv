// Intake register and bit scan of operand beats and key words.
`include "slx_assert.svh"

module slx_stage_intake
  import slx_pkg::*;
  import slx_axi_pkg::*;
#(
    parameter int unsigned W = 1024,
    parameter int unsigned ClientId = 1,
    localparam int unsigned Slots = 2,
    localparam int unsigned BeatsMax = (W + BeatBits - 1) / BeatBits,
    localparam int unsigned BeatIndexBits = (BeatsMax > 1) ? $clog2(BeatsMax) : 1,
    localparam int unsigned LaneBits = $clog2(BeatBits)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic         rd_beat_valid_i,
    input dma_rd_beat_t rd_beat_i,

    input  logic                    key_word_valid_i,
    output logic                    key_word_ready_o,
    input  logic                    key_word_slot_i,
    input  logic                    key_word_operand_i,
    input  logic [KeyWordsBits-1:0] key_word_index_i,
    input  logic [    WordBits-1:0] key_word_data_i,
    input  logic                    key_word_last_i,

    input logic [WidthBits-1:0] width_i[Slots],  // declared width of each slot

    output logic                     beat_valid_o,
    output logic                     beat_slot_o,
    output logic                     beat_operand_o,
    output logic [BeatIndexBits-1:0] beat_index_o,
    output logic [     BeatBits-1:0] beat_data_o,
    output logic                     beat_error_o,
    output logic                     beat_last_o,
    output logic                     beat_key_o,
    output logic [              1:0] beat_halves_o,   // written halves, odd and even

    output logic                 stat_valid_o,
    output logic                 stat_slot_o,
    output logic                 stat_operand_o,
    output logic                 stat_nonzero_o,
    output logic [PowerBits-1:0] stat_low_o,      // lowest set bit of this beat
    output logic [PowerBits-1:0] stat_high_o,     // highest set bit of this beat
    output logic                 stat_range_o,
    output logic                 stat_error_o,
    output logic                 stat_last_o
);

  // one operand beat on its way into a slot
  typedef struct packed {
    logic slot;
    logic operand;
    logic [BeatIndexBits-1:0] index;
    logic [BeatBits-1:0] data;
    logic error;
    logic last;
    logic key;
    logic [1:0] halves;
  } fill_beat_t;

  // INTAKE REGISTER
  // Read beats cannot wait, so a key word yields to them.
  logic beat_mine;
  logic key_take;
  logic beat_valid_q;
  fill_beat_t beat_d;
  fill_beat_t beat_q;

  assign beat_mine = rd_beat_valid_i && (rd_beat_i.client == ClientBits'(ClientId));
  assign key_word_ready_o = !beat_mine;
  assign key_take = key_word_valid_i && !beat_mine;

  // A key word is placed in its half of a beat. The final word of an operand
  // with an odd word count also clears the upper half, which the funnel shift reads.
  always_comb begin
    beat_d = '0;
    if (beat_mine) begin
      beat_d.slot = rd_beat_i.tag[1];
      beat_d.operand = rd_beat_i.tag[0];
      beat_d.index = BeatIndexBits'(rd_beat_i.beat);
      beat_d.data = rd_beat_i.data;
      beat_d.error = rd_beat_i.error;
      beat_d.last = rd_beat_i.last;
      beat_d.halves = 2'b11;
    end else if (key_take) begin
      beat_d.slot = key_word_slot_i;
      beat_d.operand = key_word_operand_i;
      beat_d.index = BeatIndexBits'(key_word_index_i >> 1);
      beat_d.data = key_word_index_i[0] ? {key_word_data_i, WordBits'(0)} :
                                          {WordBits'(0), key_word_data_i};
      beat_d.last = key_word_last_i;
      beat_d.key = 1'b1;
      beat_d.halves = key_word_index_i[0] ? 2'b10 : {key_word_last_i, 1'b1};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= beat_mine || key_take;
    end
  end

  always_ff @(posedge clk_i) begin
    beat_q <= beat_d;
  end

  assign beat_valid_o = beat_valid_q;
  assign beat_slot_o = beat_q.slot;
  assign beat_operand_o = beat_q.operand;
  assign beat_index_o = beat_q.index;
  assign beat_data_o = beat_q.data;
  assign beat_error_o = beat_q.error;
  assign beat_last_o = beat_q.last;
  assign beat_key_o = beat_q.key;
  assign beat_halves_o = beat_q.halves;

  // BEAT SCAN
  logic beat_nonzero;
  logic [LaneBits-1:0] beat_low;
  logic [LaneBits-1:0] beat_high;
  logic [LaneBits-1:0] beat_edge;
  logic [BeatBits-1:0] above_width;
  logic beat_range;

  slx_stage_scan #(
      .Width(BeatBits)
  ) u_scan (
      .data_i(beat_q.data),
      .nonzero_o(beat_nonzero),
      .low_o(beat_low),
      .high_o(beat_high)
  );

  // Only the last beat can reach past w, from bit w mod 128 upward.
  assign beat_edge = LaneBits'(width_i[beat_q.slot]);

  always_comb begin
    for (int p = 0; p < BeatBits; p++) begin
      above_width[p] = (beat_edge != '0) && (LaneBits'(p) >= beat_edge);
    end
  end

  assign beat_range = beat_q.last && (|(beat_q.data & above_width));

  // SCAN RESULTS
  logic stat_valid_q;
  logic stat_slot_q;
  logic stat_operand_q;
  logic [BeatIndexBits-1:0] stat_index_q;
  logic stat_nonzero_q;
  logic [LaneBits-1:0] stat_low_q;
  logic [LaneBits-1:0] stat_high_q;
  logic stat_range_q;
  logic stat_error_q;
  logic stat_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_valid_q <= 1'b0;
    end else begin
      stat_valid_q <= beat_valid_q;
    end
  end

  // Every field returns to zero between beats, so no flag of a secret word stays behind.
  always_ff @(posedge clk_i) begin
    if (!beat_valid_q) begin
      stat_slot_q <= 1'b0;
      stat_operand_q <= 1'b0;
      stat_index_q <= '0;
      stat_nonzero_q <= 1'b0;
      stat_low_q <= '0;
      stat_high_q <= '0;
      stat_range_q <= 1'b0;
      stat_error_q <= 1'b0;
      stat_last_q <= 1'b0;
    end else begin
      stat_slot_q <= beat_q.slot;
      stat_operand_q <= beat_q.operand;
      stat_index_q <= beat_q.index;
      stat_nonzero_q <= beat_nonzero;
      stat_low_q <= beat_low;
      stat_high_q <= beat_high;
      stat_range_q <= beat_range;
      stat_error_q <= beat_q.error;
      stat_last_q <= beat_q.last;
    end
  end

  assign stat_valid_o = stat_valid_q;
  assign stat_slot_o = stat_slot_q;
  assign stat_operand_o = stat_operand_q;
  assign stat_nonzero_o = stat_nonzero_q;
  assign stat_low_o = PowerBits'({stat_index_q, stat_low_q});
  assign stat_high_o = PowerBits'({stat_index_q, stat_high_q});
  assign stat_range_o = stat_range_q;
  assign stat_error_o = stat_error_q;
  assign stat_last_o = stat_last_q;

  // UNUSED
  logic unused_beat_fields;
  assign unused_beat_fields = ^{rd_beat_i.tag[ClientTagBits-1:2], rd_beat_i.beat};

  // ASSERTIONS
  logic beat_fields_ok;

  assign beat_fields_ok = (rd_beat_i.tag[ClientTagBits-1:2] == '0) &&
                          (32'(rd_beat_i.beat) < BeatsMax);

  `SLX_ASSERT_KNOWN(BeatValidKnown, rd_beat_valid_i, clk_i, rst_ni)
  `SLX_ASSERT_KNOWN(KeyValidKnown, key_word_valid_i, clk_i, rst_ni)
  `SLX_ASSERT_IMM(BeatFields, !beat_mine || beat_fields_ok, clk_i, rst_ni)

endmodule
