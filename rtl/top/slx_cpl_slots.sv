// Result slots of every core: slot state, result RAM, reset sweep and secret slot clearing.
`include "slx_assert.svh"

module slx_cpl_slots #(
    parameter int unsigned W = 1024,
    parameter int unsigned NUM_CORES = 2,
    parameter int unsigned NUM_CTX = 8,
    localparam int unsigned FW = 2 * ((W + 2 + 127) / 128),  // words per result field
    localparam int unsigned RA = $clog2(3 * FW),
    localparam int unsigned SlotBeatBits = RA - 1,  // beats of one slot, two words each
    localparam int unsigned CoreIdxBits = (NUM_CORES > 1) ? $clog2(NUM_CORES) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    output logic               clear_done_o,
    input  logic [NUM_CTX-1:0] abort_i,

    // from the cores
    output logic                 [NUM_CORES-1:0]         res_slot_ready_o,
    input  logic                 [NUM_CORES-1:0]         res_wr_valid_i,
    input  logic                 [NUM_CORES-1:0][RA-1:0] res_wr_addr_i,
    input  logic                 [NUM_CORES-1:0][  63:0] res_wr_data_i,
    input  logic                 [NUM_CORES-1:0]         res_done_valid_i,
    input  slx_pkg::slx_result_t [NUM_CORES-1:0]         res_done_i,
    output logic                 [NUM_CORES-1:0]         res_done_ready_o,

    // offers of each core: a result to write, a record to post, a packet to send
    output logic                    [NUM_CORES-1:0] write_valid_o,
    output logic                    [NUM_CORES-1:0] write_slot_o,
    output slx_cpl_pkg::slot_info_t [NUM_CORES-1:0] write_info_o,
    output logic                    [NUM_CORES-1:0] post_valid_o,
    output slx_cpl_pkg::cpl_entry_t [NUM_CORES-1:0] post_entry_o,
    output logic                    [NUM_CORES-1:0] key_valid_o,
    output logic                    [NUM_CORES-1:0] key_slot_o,
    output slx_cpl_pkg::slot_info_t [NUM_CORES-1:0] key_info_o,
    output logic                    [NUM_CORES-1:0] packet_valid_o,  // status-only, no slot
    output slx_cpl_pkg::slot_info_t [NUM_CORES-1:0] packet_info_o,
    input  logic                    [NUM_CORES-1:0] packet_take_i,

    // slot moves
    input logic                   key_start_i,
    input logic [CoreIdxBits-1:0] key_pick_i,
    input logic                   key_end_i,
    input logic                   key_end_expired_i,  // packet cut at its deadline
    input logic                   key_cut_i,          // the packet being sent was cut
    input logic [CoreIdxBits-1:0] key_core_i,
    input logic                   key_slot_i,
    input logic                   load_result_i,
    input logic [CoreIdxBits-1:0] write_core_i,
    input logic                   post_take_i,
    input logic [CoreIdxBits-1:0] post_core_i,
    input logic                   release_i,          // last beat of a result read out
    input logic [CoreIdxBits-1:0] release_core_i,
    input logic                   release_slot_i,

    // RAM reads
    input  logic                                                    data_read_i,
    input  logic [ CoreIdxBits-1:0]                                 data_core_i,
    input  logic                                                    data_slot_i,
    input  logic [SlotBeatBits-1:0]                                 data_beat_i,
    input  logic                                                    key_read_i,
    input  logic                                                    key_bank_i,
    input  logic [SlotBeatBits-1:0]                                 key_row_i,
    output logic [   NUM_CORES-1:0][1:0][slx_axi_pkg::DataBits-1:0] ram_beat_o
);

  import slx_pkg::*;
  import slx_cpl_pkg::*;

  localparam int unsigned SlotDepth = 1 << SlotBeatBits;
  localparam int unsigned BankDepth = 2 * SlotDepth;  // sweep length
  localparam int unsigned ZeroRows = 3 * FW / 2;  // rows a result can occupy
  localparam int unsigned ZeroBits = $clog2(ZeroRows + 1);
  localparam int unsigned CtxIdxBits = (NUM_CTX > 1) ? $clog2(NUM_CTX) : 1;

  typedef enum logic [2:0] {
    SLOT_FREE,
    SLOT_FULL,
    SLOT_ISSUED,  // write accepted, data still to be read out
    SLOT_KEY,     // words going to the key port
    SLOT_ZERO     // secret result being cleared
  } slot_state_e;

  // SWEEP
  // The result RAM keeps its contents through reset and may hold a secret, so
  // it is zeroed before any slot is offered.
  logic [RA-1:0] sweep_addr_q;
  logic clear_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_addr_q <= '0;
      clear_done_q <= 1'b0;
    end else if (!clear_done_q) begin
      sweep_addr_q <= sweep_addr_q + 1'b1;
      if (32'(sweep_addr_q) == BankDepth - 1) clear_done_q <= 1'b1;
    end
  end

  assign clear_done_o = clear_done_q;

  // Context numbers above the build's are never issued, so their top bits are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [CtxIdxBits-1:0] ctx_index(input logic [CtxBits-1:0] ctx);
    return (NUM_CTX > 1) ? CtxIdxBits'(ctx) : '0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // older slot first
  function automatic logic choose(input logic [1:0] ok, input logic older);
    return ok[older] ? older : !older;
  endfunction

  // A token that failed its parity ends its job as FAULT with no write. The
  // record takes the context, slot and flags of the route, and a secret job
  // sends a one-word status packet.
  function automatic slot_info_t token_fault(input slot_info_t info, input slx_route_t route);
    slot_info_t fault;
    fault = info;
    fault.entry.ctx = route.ctx;
    fault.entry.seq = route.seq;
    fault.entry.irq = route.irq;
    fault.entry.record.status = ST_FAULT;
    fault.entry.record.flag_secret = route.secret;
    fault.entry.record.iterations = '0;
    fault.write = 1'b0;
    fault.key_id_valid = route.key_valid;
    fault.key_id = route.key_id;
    fault.key_status = ST_FAULT;
    fault.key_data = 1'b0;
    fault.key_words = PacketBits'(1);
    return fault;
  endfunction

  // SLOT STATE
  // The two slots of a core drain in any order, the older one first, so a
  // slot waiting for the key port never holds up the other. An ABORTED
  // result takes no slot. Its record and its status-only packet wait in the
  // core's bypass register, and neither waits for the key port.
  slot_state_e [NUM_CORES-1:0][1:0] state_q;
  slot_info_t [NUM_CORES-1:0][1:0] info_q;
  logic [NUM_CORES-1:0] fill_q;  // slot the core fills next
  logic [NUM_CORES-1:0] older_q;  // slot filled first, when both are taken
  logic [NUM_CORES-1:0] accept;
  logic [NUM_CORES-1:0] done_take;
  logic [NUM_CORES-1:0] bypass_take;
  slot_info_t [NUM_CORES-1:0] done_info;
  logic [NUM_CORES-1:0][1:0] key_pending_q;  // secret result not yet sent and cleared
  logic [NUM_CORES-1:0][1:0] posted_q;  // record posted ahead of the packet
  logic [NUM_CORES-1:0] bypass_record_q;
  logic [NUM_CORES-1:0] bypass_packet_q;
  slot_info_t [NUM_CORES-1:0] bypass_info_q;
  logic [NUM_CORES-1:0][1:0] write_ok;
  logic [NUM_CORES-1:0][1:0] key_ok;
  logic [NUM_CORES-1:0][1:0] free_ok;  // record posted as the slot is freed
  logic [NUM_CORES-1:0][1:0] early_ok;  // record of an aborting context, packet still due
  logic [NUM_CORES-1:0][1:0] aborting_q;  // context of the slot aborting a cycle ago
  logic [NUM_CORES-1:0] offered_q;  // result refused last cycle, still offered
  logic [NUM_CORES-1:0] offered_aborted_q;
  logic [NUM_CORES-1:0] post_slot;
  logic [NUM_CORES-1:0] post_bypass;
  logic [NUM_CORES-1:0] post_early;

  // TOKEN CHECK
  // The entry taken in the last cycle is held back while the check of its
  // token is read, and only when that check failed.
  logic [NUM_CORES-1:0] token_error;
  slx_route_t [NUM_CORES-1:0] token_route;
  logic [NUM_CORES-1:0] taken_bypass_q;  // the last take went to the bypass
  logic [NUM_CORES-1:0] taken_slot_q;  // else into this slot
  logic [NUM_CORES-1:0][1:0] hold_slot;
  logic [NUM_CORES-1:0] hold_bypass;

  for (genvar c = 0; c < NUM_CORES; c++) begin : gen_slot
    slx_result_t result;
    slx_record_t record;
    logic aborted;
    logic bypass_open;

    // A held result keeps the route of its registered status, so the ready
    // and the route agree on a result that was refused in its first cycle.
    assign result = res_done_i[c];
    assign aborted = offered_q[c] ? offered_aborted_q[c] : (result.status == ST_ABORTED);
    assign bypass_open = clear_done_q && !bypass_record_q[c] && !bypass_packet_q[c];
    assign res_slot_ready_o[c] = clear_done_q && (state_q[c][fill_q[c]] == SLOT_FREE);

    // The ready is built from registers alone. In its first cycle a result is
    // taken only if it fits both as ABORTED and as any other status. From the
    // second cycle on, the status registered from the held result picks the
    // bypass or the slot.
    always_comb begin
      if (!offered_q[c]) res_done_ready_o[c] = res_slot_ready_o[c] && bypass_open;
      else if (offered_aborted_q[c]) res_done_ready_o[c] = bypass_open;
      else res_done_ready_o[c] = res_slot_ready_o[c];
    end

    assign accept[c] = res_done_valid_i[c] && res_done_ready_o[c];
    assign done_take[c] = accept[c] && !aborted;
    assign bypass_take[c] = accept[c] && aborted;

    slx_cpl_token u_token (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .take_i      (accept[c]),
        .job_i       (result.job),
        .job_parity_i(result.job_parity),
        .route_i     (result.route),
        .error_o     (token_error[c]),
        .route_o     (token_route[c])
    );

    assign hold_bypass[c]  = token_error[c] && taken_bypass_q[c];
    assign hold_slot[c][0] = token_error[c] && !taken_bypass_q[c] && !taken_slot_q[c];
    assign hold_slot[c][1] = token_error[c] && !taken_bypass_q[c] && taken_slot_q[c];

    always_comb begin
      record = '0;
      record.tag = result.job.tag;
      record.sq_index = result.job.sq_index;
      record.status = cpl_record_status(result.status, result.job.secret);
      record.flag_secret = result.job.secret;
      record.flag_rerun = result.rerun;
      record.iterations = result.job.secret ? '0 : result.iterations;
    end

    logic [FieldBeatBits-1:0] field_beats;
    logic [PacketBits-1:0] full_words;

    assign field_beats = FieldBeatBits'((13'(result.job.width) + 13'd129) >> 7);
    assign full_words = (result.job.opcode != OP_INV) ? PacketBits'(6 * field_beats) :
                                                         PacketBits'(2 * field_beats);

    // A secret result goes to the key port and never to memory.
    assign done_info[c] = '{
            entry: '{
                ctx: result.job.ctx,
                seq: result.job.seq,
                irq: result.job.irq,
                record: record
            },
            write: result.write_data && !result.job.secret,
            res_addr: result.job.res_addr,
            field_beats: field_beats,
            three: (result.job.opcode != OP_INV),
            key_id_valid: result.job.key_valid,
            key_id: result.job.key_id,
            key_status: result.status,
            key_data: result.write_data,
            key_words: (result.write_data || result.job.ct) ? full_words : PacketBits'(1)
        };

    for (genvar k = 0; k < 2; k++) begin : gen_offer
      logic full;

      assign full = state_q[c][k] == SLOT_FULL && !hold_slot[c][k];
      assign write_ok[c][k] = full && info_q[c][k].write;
      assign key_ok[c][k] = full && key_pending_q[c][k];
      assign free_ok[c][k] = full && !info_q[c][k].write && !key_pending_q[c][k];
      // A slot being cleared is left to post normally, so a record is never
      // posted both early and again at the end of the clearing. Once its
      // packet is cut, the slot also posts only after the clearing, so that
      // the record carries KEY_ERROR.
      assign early_ok[c][k] = key_pending_q[c][k] && !posted_q[c][k] &&
                              state_q[c][k] != SLOT_ZERO && aborting_q[c][k] && !hold_slot[c][k] &&
                              !(state_q[c][k] == SLOT_KEY && key_cut_i);
    end

    assign write_valid_o[c] = |write_ok[c];
    assign write_slot_o[c] = choose(write_ok[c], older_q[c]);
    assign write_info_o[c] = info_q[c][write_slot_o[c]];
    assign key_valid_o[c] = |key_ok[c];
    assign key_slot_o[c] = choose(key_ok[c], older_q[c]);
    assign key_info_o[c] = info_q[c][key_slot_o[c]];

    assign post_bypass[c] = bypass_record_q[c] && !hold_bypass[c];
    assign post_slot[c] = choose(free_ok[c] | early_ok[c], older_q[c]);
    assign post_early[c] = !post_bypass[c] && early_ok[c][post_slot[c]];
    assign post_valid_o[c] = post_bypass[c] || (|free_ok[c]) || (|early_ok[c]);
    assign post_entry_o[c] = post_bypass[c] ? bypass_info_q[c].entry :
                                              info_q[c][post_slot[c]].entry;

    assign packet_valid_o[c] = bypass_packet_q[c] && !hold_bypass[c];
    assign packet_info_o[c] = bypass_info_q[c];

    // A held entry is never taken into in the same cycle, because the fill
    // pointer has moved on and the bypass is still full.
    always_ff @(posedge clk_i) begin
      if (done_take[c]) info_q[c][fill_q[c]] <= done_info[c];
      if (bypass_take[c]) bypass_info_q[c] <= done_info[c];
      for (int unsigned k = 0; k < 2; k++) begin
        if (hold_slot[c][k]) info_q[c][k] <= token_fault(info_q[c][k], token_route[c]);
      end
      if (hold_bypass[c]) bypass_info_q[c] <= token_fault(bypass_info_q[c], token_route[c]);
      // A cut packet turns DONE into KEY_ERROR, and FAULT is kept.
      if (key_end_i && key_end_expired_i && 32'(key_core_i) == c &&
          info_q[c][key_slot_i].entry.record.status == ST_DONE) begin
        info_q[c][key_slot_i].entry.record.status <= ST_KEY_ERROR;
      end
    end
  end

  // ABORTING SLOTS
  // The flag is registered to keep abort_i out of the ready of the error
  // path. It follows the entry that the slot holds in the next cycle, so a
  // slot filled now never posts early on the context of the entry it replaces.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aborting_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NUM_CORES; c++) begin
        for (int unsigned k = 0; k < 2; k++) begin
          if (done_take[c] && fill_q[c] == 1'(k)) begin
            aborting_q[c][k] <= abort_i[ctx_index(res_done_i[c].job.ctx)];
          end else if (hold_slot[c][k]) begin
            aborting_q[c][k] <= abort_i[ctx_index(token_route[c].ctx)];
          end else begin
            aborting_q[c][k] <= abort_i[ctx_index(info_q[c][k].entry.ctx)];
          end
        end
      end
    end
  end

  // OFFERED RESULTS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offered_q <= '0;
      offered_aborted_q <= '0;
      taken_bypass_q <= '0;
      taken_slot_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NUM_CORES; c++) begin
        offered_q[c] <= res_done_valid_i[c] && !res_done_ready_o[c];
        offered_aborted_q[c] <= res_done_i[c].status == ST_ABORTED;
        taken_bypass_q[c] <= bypass_take[c];
        taken_slot_q[c] <= fill_q[c];
      end
    end
  end

  // BYPASS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bypass_record_q <= '0;
      bypass_packet_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NUM_CORES; c++) begin
        if (bypass_take[c]) begin
          bypass_record_q[c] <= 1'b1;
          bypass_packet_q[c] <= res_done_i[c].job.secret && res_done_i[c].job.key_valid;
        end else begin
          if (post_take_i && 32'(post_core_i) == c && post_bypass[c]) bypass_record_q[c] <= 1'b0;
          if (packet_take_i[c]) bypass_packet_q[c] <= 1'b0;
          if (hold_bypass[c]) begin
            bypass_packet_q[c] <= token_route[c].secret && token_route[c].key_valid;
          end
        end
      end
    end
  end

  // SLOT CLEARING
  logic [NUM_CORES-1:0][1:0][ZeroBits-1:0] zero_count_q;
  logic [NUM_CORES-1:0][1:0] zero_end;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      for (int unsigned k = 0; k < 2; k++) begin
        zero_end[c][k] = (state_q[c][k] == SLOT_ZERO) && (zero_count_q[c][k] == ZeroBits'(ZeroRows));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      zero_count_q  <= '0;
      key_pending_q <= '0;
      posted_q      <= '0;
    end else begin
      for (int unsigned c = 0; c < NUM_CORES; c++) begin
        for (int unsigned k = 0; k < 2; k++) begin
          zero_count_q[c][k] <= (state_q[c][k] == SLOT_ZERO) ? zero_count_q[c][k] + 1'b1 : '0;
          if (done_take[c] && fill_q[c] == 1'(k)) key_pending_q[c][k] <= res_done_i[c].job.secret;
          if (hold_slot[c][k]) key_pending_q[c][k] <= token_route[c].secret;
          if (zero_end[c][k]) key_pending_q[c][k] <= 1'b0;
          if (done_take[c] && fill_q[c] == 1'(k)) begin
            posted_q[c][k] <= 1'b0;
          end else if (post_take_i && 32'(post_core_i) == c && post_early[c] && post_slot[c] == 1'(k)) begin
            posted_q[c][k] <= 1'b1;
          end
        end
      end
    end
  end

  // SLOT UPDATE
  // The fill pointer moves to a free slot only while its own slot is taken,
  // which the core never writes into, so it never moves under a result.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '{default: '{default: SLOT_FREE}};
      fill_q  <= '0;
      older_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NUM_CORES; c++) begin
        if (done_take[c]) begin
          state_q[c][fill_q[c]] <= SLOT_FULL;
          fill_q[c] <= !fill_q[c];
          older_q[c] <= (state_q[c][!fill_q[c]] == SLOT_FREE) ? fill_q[c] : !fill_q[c];
        end else if (state_q[c][fill_q[c]] != SLOT_FREE && state_q[c][!fill_q[c]] == SLOT_FREE) begin
          fill_q[c] <= !fill_q[c];
        end
        if (key_start_i && 32'(key_pick_i) == c) begin
          state_q[c][key_slot_o[c]] <= SLOT_KEY;
        end
        if (key_end_i && 32'(key_core_i) == c) begin
          state_q[c][key_slot_i] <= SLOT_ZERO;
        end
        for (int unsigned k = 0; k < 2; k++) begin
          if (zero_end[c][k]) state_q[c][k] <= posted_q[c][k] ? SLOT_FREE : SLOT_FULL;
        end
        if (load_result_i && 32'(write_core_i) == c) begin
          state_q[c][write_slot_o[c]] <= SLOT_ISSUED;
        end
        if (post_take_i && 32'(post_core_i) == c && !post_bypass[c] && !post_early[c]) begin
          state_q[c][post_slot[c]] <= SLOT_FREE;
        end
        if (release_i && 32'(release_core_i) == c) begin
          state_q[c][release_slot_i] <= SLOT_FREE;
        end
      end
    end
  end

  // RESULT RAM
  // Two 64-bit banks per slot hold the even and odd words, so a beat is read
  // in one access while the core writes single words. Each slot has its own
  // banks, so one slot is cleared while the core fills the other.
  for (genvar c = 0; c < NUM_CORES; c++) begin : gen_ram
    for (genvar k = 0; k < 2; k++) begin : gen_slot
      for (genvar b = 0; b < 2; b++) begin : gen_bank
        logic write;
        logic [SlotBeatBits-1:0] write_addr;
        logic [63:0] write_data;
        logic read;
        logic [SlotBeatBits-1:0] read_addr;

        always_comb begin
          write = 1'b0;
          write_addr = res_wr_addr_i[c][RA-1:1];
          write_data = res_wr_data_i[c];
          read = 1'b0;
          read_addr = data_beat_i;
          if (!clear_done_q) begin
            write = 1'b1;
            write_addr = SlotBeatBits'(sweep_addr_q);
            write_data = '0;
            read = (32'(sweep_addr_q) >= SlotDepth);
            read_addr = '0;
          end else if (state_q[c][k] == SLOT_ZERO) begin
            write = (zero_count_q[c][k] < ZeroBits'(ZeroRows));
            write_addr = SlotBeatBits'(zero_count_q[c][k]);
            write_data = '0;
            read = zero_end[c][k];
            read_addr = '0;
          end else begin
            write = res_wr_valid_i[c] && (fill_q[c] == 1'(k)) && (res_wr_addr_i[c][0] == 1'(b));
            if (key_read_i && 32'(key_core_i) == c && key_slot_i == 1'(k)) begin
              read = (key_bank_i == 1'(b));
              read_addr = key_row_i;
            end else begin
              read = data_read_i && (32'(data_core_i) == c) && (data_slot_i == 1'(k));
            end
          end
        end

        slx_ram_1r1w #(
            .Width(64),
            .Depth(SlotDepth)
        ) u_bank (
            .clk_i       (clk_i),
            .rst_ni      (rst_ni),
            .write_i     (write),
            .write_addr_i(write_addr),
            .write_data_i(write_data),
            .read_i      (read),
            .read_addr_i (read_addr),
            .read_data_o (ram_beat_o[c][k][64*b+:64])
        );
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [NUM_CORES-1:0] word_ok;
  for (genvar c = 0; c < NUM_CORES; c++) begin : gen_core_asserts
    logic offered_aborted;

    assign word_ok[c] = !res_wr_valid_i[c] ||
                        (res_slot_ready_o[c] && 32'(res_wr_addr_i[c]) < 3 * FW);
    assign offered_aborted = res_done_i[c].status == ST_ABORTED;
    `SLX_ASSERT(AbortedHasNoData, !bypass_take[c] || !res_done_i[c].write_data, clk_i, rst_ni)
    `SLX_ASSERT(OfferedStatusHeld,
                !offered_q[c] || (res_done_valid_i[c] && offered_aborted == offered_aborted_q[c]),
                clk_i, rst_ni)
    `SLX_ASSERT_HANDSHAKE(ResultDoneStable, res_done_valid_i[c], res_done_ready_o[c], res_done_i[c],
                          clk_i, rst_ni)
    `SLX_ASSERT(HeldSlotNotRefilled, !(done_take[c] && hold_slot[c][fill_q[c]]), clk_i, rst_ni)
    `SLX_ASSERT(HeldBypassNotRefilled, !(bypass_take[c] && hold_bypass[c]), clk_i, rst_ni)
    `SLX_ASSERT(HeldSlotFull, !(|hold_slot[c]) || state_q[c][taken_slot_q[c]] == SLOT_FULL, clk_i,
                rst_ni)
    `SLX_ASSERT(TokenFaultNoWrite, |hold_slot[c] |=> !info_q[c][$past(taken_slot_q[c])].write,
                clk_i, rst_ni)
  end

  // An early record needs its context to have been aborting in the cycle
  // before, which is the lag of the registered flag.
  logic [NUM_CTX-1:0] abort_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) abort_seen_q <= '0;
    else abort_seen_q <= abort_i;
  end

  for (genvar c = 0; c < NUM_CORES; c++) begin : gen_early_asserts
    for (genvar k = 0; k < 2; k++) begin : gen_slot
      logic was_aborting;

      assign was_aborting = abort_seen_q[ctx_index(info_q[c][k].entry.ctx)];
      `SLX_ASSERT(EarlyOnlyWhenAborting, !early_ok[c][k] || was_aborting, clk_i, rst_ni)
    end
  end

  `SLX_ASSERT(WordIntoOpenSlot, &word_ok, clk_i, rst_ni)
  `SLX_ASSERT(IssuedSlotReadOut, !data_read_i || state_q[data_core_i][data_slot_i] == SLOT_ISSUED,
              clk_i, rst_ni)
  `SLX_ASSERT(KeyReadsSecret, !key_start_i || key_info_o[key_pick_i].write == 1'b0, clk_i, rst_ni)
  `SLX_ASSERT(QuietUntilSwept, clear_done_q || res_slot_ready_o == '0, clk_i, 1'b1)

`ifndef SLX_RAM_MACRO
  // Every row and output register of a secret slot is zero once its clearing ends.
  for (genvar c = 0; c < NUM_CORES; c++) begin : gen_clear_check
    for (genvar k = 0; k < 2; k++) begin : gen_slot
      logic [1:0] bank_clear;

      for (genvar b = 0; b < 2; b++) begin : gen_bank
        always_comb begin
          bank_clear[b] = (gen_ram[c].gen_slot[k].gen_bank[b].u_bank.read_data_o == '0);
          for (int row = 0; row < SlotDepth; row++) begin
            if (gen_ram[c].gen_slot[k].gen_bank[b].u_bank.storage_q[row] != '0) begin
              bank_clear[b] = 1'b0;
            end
          end
        end
      end

      `SLX_ASSERT(SlotCleared, zero_end[c][k] |=> &bank_clear, clk_i, rst_ni)
    end
  end
`endif
`endif

endmodule
