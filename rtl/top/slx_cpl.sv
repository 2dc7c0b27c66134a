// Result slots, result and record writes, completion notices and interrupt events.
`include "slx_assert.svh"

module slx_cpl #(
    parameter int unsigned W = 1024,
    parameter int unsigned NUM_CORES = 2,
    parameter int unsigned NUM_CTX = 8,
    parameter int unsigned CreditJobs = 4 * NUM_CORES,
    localparam int unsigned FW = 2 * ((W + 2 + 127) / 128),  // words per result field
    localparam int unsigned RA = $clog2(3 * FW)
) (
    input logic clk_i,
    input logic rst_ni,

    output logic                                clear_done_o,
    input  slx_pkg::slx_ctx_cfg_t [NUM_CTX-1:0] cfg_i,

    // per core result slots
    output logic                 [NUM_CORES-1:0]         res_slot_ready_o,
    input  logic                 [NUM_CORES-1:0]         res_wr_valid_i,
    input  logic                 [NUM_CORES-1:0][RA-1:0] res_wr_addr_i,
    input  logic                 [NUM_CORES-1:0][  63:0] res_wr_data_i,
    input  logic                 [NUM_CORES-1:0]         res_done_valid_i,
    input  slx_pkg::slx_result_t [NUM_CORES-1:0]         res_done_i,
    output logic                 [NUM_CORES-1:0]         res_done_ready_o,

    // secret results for the key port
    output logic                                          key_valid_o,
    input  logic                                          key_ready_i,
    output logic                                          key_id_valid_o,
    output logic                 [slx_pkg::KeyIdBits-1:0] key_id_o,
    output logic                 [                  63:0] key_data_o,
    output logic                                          key_last_o,
    output slx_pkg::slx_status_e                          key_status_o,

    // error path from slx_ring
    input  logic              err_valid_i,
    input  slx_pkg::slx_job_t err_job_i,
    output logic              err_ready_o,

    // DMA write client
    output logic                                                  wr_req_valid_o,
    output slx_axi_pkg::dma_wr_req_t                              wr_req_o,
    input  logic                                                  wr_req_ready_i,
    output logic                                                  wr_data_valid_o,
    output logic                      [slx_axi_pkg::DataBits-1:0] wr_data_o,
    input  logic                                                  wr_data_ready_i,
    input  logic                                                  wr_done_valid_i,
    input  slx_axi_pkg::dma_wr_done_t                             wr_done_i,

    // notices and events
    output logic                        notice_valid_o,
    output logic [slx_pkg::CtxBits-1:0] notice_ctx_o,
    output logic                        record_error_valid_o,
    output logic [slx_pkg::CtxBits-1:0] record_error_ctx_o,
    output logic [         NUM_CTX-1:0] irq_done_o,
    output logic [         NUM_CTX-1:0] irq_error_o,
    output logic                        count_done_o,
    output logic                        count_error_o,
    output logic                        count_fault_o,
    output logic                        count_rerun_o,
    input  logic [                 7:0] coal_count_i,
    input  logic [                15:0] coal_timeout_i
);

  import slx_pkg::*;
  import slx_axi_pkg::*;
  import slx_cpl_pkg::*;

  // Status outputs of the FIFOs that are not needed stay open.
  /* verilator lint_off PINCONNECTEMPTY */

  localparam int unsigned SlotBeatBits = RA - 1;  // beats of one slot, two words each
  localparam int unsigned SlotDepth = 1 << SlotBeatBits;
  localparam int unsigned BankDepth = 2 * SlotDepth;  // sweep length
  localparam int unsigned ZeroRows = 3 * FW / 2;  // rows a result can occupy
  localparam int unsigned ZeroBits = $clog2(ZeroRows + 1);
  localparam int unsigned KeyDepth = 4;
  localparam int unsigned PacketBits = 7;  // words of one key packet, up to 3*FW
  localparam int unsigned FieldStride = FW / 2;  // beats from one field to the next
  localparam int unsigned CoreIdxBits = (NUM_CORES > 1) ? $clog2(NUM_CORES) : 1;
  localparam int unsigned CtxIdxBits = (NUM_CTX > 1) ? $clog2(NUM_CTX) : 1;
  localparam int unsigned FieldBeatBits = 6;
  localparam int unsigned InflightDepth = 8;
  localparam int unsigned JobDepth = 4;
  localparam int unsigned DataDepth = 4;

  typedef enum logic [2:0] {
    SLOT_FREE,
    SLOT_FULL,
    SLOT_ISSUED,  // write accepted, data still to be read out
    SLOT_KEY,     // words going to the key port
    SLOT_ZERO     // secret result being cleared
  } slot_state_e;

  typedef struct packed {
    cpl_entry_t entry;
    logic write;  // result goes to memory
    logic [AddrBits-1:0] res_addr;
    logic [FieldBeatBits-1:0] field_beats;
    logic three;  // three fields (XGCD), else one (INV)
    logic key_id_valid;
    logic [KeyIdBits-1:0] key_id;
    slx_status_e key_status;  // full status, operand-derived ones included
    logic key_data;  // the slot holds result fields
    logic [PacketBits-1:0] key_words;
  } slot_info_t;

  typedef struct packed {
    logic id_valid;
    logic [KeyIdBits-1:0] id;
    logic [63:0] data;
    logic last;
    slx_status_e status;
  } key_word_t;

  // write routing fields
  typedef struct packed {
    logic is_record;
    logic [CoreIdxBits-1:0] core;
    logic slot;
    logic [FieldBeatBits-1:0] field_beats;
    logic three;
  } route_t;

  typedef struct packed {
    route_t route;
    cpl_entry_t entry;
  } issue_t;

  typedef struct packed {
    logic is_record;
    logic [ClientTagBits-1:0] tag;
    cpl_entry_t entry;
  } inflight_t;

  typedef struct packed {
    route_t route;
    slx_record_t record;
  } data_job_t;

  // Context numbers above the build's are never issued, so their top bits are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [CtxIdxBits-1:0] ctx_index(input logic [CtxBits-1:0] ctx);
    return (NUM_CTX > 1) ? CtxIdxBits'(ctx) : '0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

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

  // CONTEXT RESTART
  logic [NUM_CTX-1:0] enable_q;
  logic [NUM_CTX-1:0] restart;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NUM_CTX; c++) enable_q[c] <= cfg_i[c].enable;
    end
  end

  for (genvar c = 0; c < NUM_CTX; c++) begin : gen_restart
    assign restart[c] = cfg_i[c].enable && !enable_q[c];
  end

  // SLOT STATE
  slot_state_e [NUM_CORES-1:0][1:0] state_q;
  slot_info_t [NUM_CORES-1:0][1:0] info_q;
  logic [NUM_CORES-1:0] fill_q;  // slot the core fills next
  logic [NUM_CORES-1:0] drain_q;  // slot that drains next
  logic [NUM_CORES-1:0] done_take;
  slot_info_t [NUM_CORES-1:0] done_info;
  logic [NUM_CORES-1:0] head_write;
  logic [NUM_CORES-1:0] head_nowrite;
  logic [NUM_CORES-1:0] head_key;
  logic [NUM_CORES-1:0][1:0] key_pending_q;  // secret result not yet sent and cleared
  slot_info_t [NUM_CORES-1:0] head_info;

  for (genvar c = 0; c < NUM_CORES; c++) begin : gen_slot
    slx_result_t result;
    slx_record_t record;

    assign result = res_done_i[c];
    assign res_slot_ready_o[c] = clear_done_q && (state_q[c][fill_q[c]] == SLOT_FREE);
    assign res_done_ready_o[c] = res_slot_ready_o[c];
    assign done_take[c] = res_done_valid_i[c] && res_done_ready_o[c];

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

    assign head_info[c] = info_q[c][drain_q[c]];
    assign head_write[c] = (state_q[c][drain_q[c]] == SLOT_FULL) && head_info[c].write;
    assign head_key[c] = (state_q[c][drain_q[c]] == SLOT_FULL) && key_pending_q[c][drain_q[c]];
    assign head_nowrite[c] = (state_q[c][drain_q[c]] == SLOT_FULL) && !head_info[c].write &&
                             !key_pending_q[c][drain_q[c]];

    always_ff @(posedge clk_i) begin
      if (done_take[c]) info_q[c][fill_q[c]] <= done_info[c];
    end
  end

  // IN-FLIGHT WRITES
  inflight_t inflight_head;
  inflight_t inflight_in;
  logic inflight_valid;
  logic inflight_ready;
  logic inflight_push;
  logic [$clog2(InflightDepth + 1)-1:0] inflight_count;
  logic done_result;
  logic done_record;

  slx_fifo #(
      .Depth(InflightDepth),
      .T    (inflight_t)
  ) u_inflight (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(inflight_push),
      .push_ready_o(inflight_ready),
      .push_data_i (inflight_in),
      .pop_valid_o (inflight_valid),
      .pop_ready_i (wr_done_valid_i),
      .pop_data_o  (inflight_head),
      .count_o     (inflight_count),
      .full_o      (),
      .empty_o     ()
  );

  assign done_result = wr_done_valid_i && !inflight_head.is_record;
  assign done_record = wr_done_valid_i && inflight_head.is_record;

  // MERGE INTO REORDER
  // A written result has no ready, so it wins. Error-path jobs and slots
  // without a write take turns behind it.
  logic [CoreIdxBits-1:0] nowrite_last_q;
  logic [CoreIdxBits-1:0] nowrite_core;
  logic nowrite_found;
  logic nowrite_take;
  logic err_take;
  logic prefer_err_q;
  logic in_valid_q;
  cpl_entry_t in_entry_q;
  cpl_entry_t result_entry;
  cpl_entry_t err_entry;

  slx_rr_pick #(
      .N(NUM_CORES)
  ) u_nowrite_pick (
      .request_i(head_nowrite),
      .last_i   (nowrite_last_q),
      .found_o  (nowrite_found),
      .index_o  (nowrite_core)
  );

  assign err_ready_o = clear_done_q && !done_result && (prefer_err_q || !nowrite_found);
  assign err_take = err_valid_i && err_ready_o;
  assign nowrite_take = nowrite_found && !done_result && !err_take;

  always_comb begin
    result_entry = inflight_head.entry;
    if (wr_done_i.error) result_entry.record.status = ST_WRITE_ERROR;
  end

  always_comb begin
    err_entry = '0;
    err_entry.ctx = err_job_i.ctx;
    err_entry.seq = err_job_i.seq;
    err_entry.irq = err_job_i.irq;
    err_entry.record.tag = err_job_i.tag;
    err_entry.record.sq_index = err_job_i.sq_index;
    err_entry.record.status = cpl_record_status(err_job_i.status, err_job_i.secret);
    err_entry.record.flag_secret = err_job_i.secret;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nowrite_last_q <= CoreIdxBits'(NUM_CORES - 1);
      prefer_err_q <= 1'b0;
      in_valid_q <= 1'b0;
    end else begin
      if (nowrite_take) nowrite_last_q <= nowrite_core;
      if (err_take) prefer_err_q <= 1'b0;
      else if (nowrite_take) prefer_err_q <= 1'b1;
      in_valid_q <= done_result || err_take || nowrite_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (done_result) in_entry_q <= result_entry;
    else if (err_take) in_entry_q <= err_entry;
    else if (nowrite_take) in_entry_q <= head_info[nowrite_core].entry;
  end

  // REORDER
  logic rec_valid;
  logic rec_ready;
  cpl_entry_t rec_entry;

  slx_cpl_reorder #(
      .NUM_CTX   (NUM_CTX),
      .CreditJobs(CreditJobs)
  ) u_reorder (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .cfg_i      (cfg_i),
      .restart_i  (restart),
      .in_valid_i (in_valid_q),
      .in_entry_i (in_entry_q),
      .out_valid_o(rec_valid),
      .out_entry_o(rec_entry),
      .out_ready_i(rec_ready)
  );

  // RECORD ADDRESS
  // The ring offset is below 64 KiB, so the upper half of the base is chosen
  // between itself and its increment by the carry of the lower half.
  // Only the completion ring fields of the configuration are needed here.
  /* verilator lint_off UNUSEDSIGNAL */
  slx_ctx_cfg_t rec_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [IndexBits-1:0] rec_slot;
  logic [32:0] rec_addr_low;
  logic [31:0] rec_base_high_inc;
  logic [AddrBits-1:0] rec_addr;
  cpl_entry_t rec_posted;

  assign rec_cfg = cfg_i[ctx_index(rec_entry.ctx)];
  assign rec_slot = rec_entry.seq & IndexBits'((32'd1 << rec_cfg.cq_log2) - 1);
  assign rec_addr_low = {1'b0, rec_cfg.cq_base[31:0]} + {13'd0, rec_slot, 4'b0000};
  assign rec_base_high_inc = rec_cfg.cq_base[63:32] + 1'b1;
  assign rec_addr = {
    rec_addr_low[32] ? rec_base_high_inc : rec_cfg.cq_base[63:32], rec_addr_low[31:0]
  };

  always_comb begin
    rec_posted = rec_entry;
    rec_posted.record.phase = rec_entry.seq[rec_cfg.cq_log2];
  end

  // WRITE ISSUE
  // The in-flight and data-job FIFOs take the request at its handshake, so a
  // request is loaded only while both have room for it and the one waiting.
  logic [CoreIdxBits-1:0] write_last_q;
  logic [CoreIdxBits-1:0] write_core;
  logic write_found;
  logic prefer_record_q;
  logic can_load;
  logic load_record;
  logic load_result;
  logic wr_req_valid_q;
  dma_wr_req_t wr_req_q;
  issue_t issue_q;
  logic [ClientTagBits-1:0] tag_q;
  logic wr_take;
  logic [$clog2(JobDepth + 1)-1:0] job_count;
  logic job_ready;
  // Only the memory fields of the head slot are read here.
  /* verilator lint_off UNUSEDSIGNAL */
  slot_info_t write_info;
  /* verilator lint_on UNUSEDSIGNAL */

  slx_rr_pick #(
      .N(NUM_CORES)
  ) u_write_pick (
      .request_i(head_write),
      .last_i   (write_last_q),
      .found_o  (write_found),
      .index_o  (write_core)
  );

  assign write_info = head_info[write_core];
  assign wr_take = wr_req_valid_q && wr_req_ready_i;
  assign can_load = (!wr_req_valid_q || wr_req_ready_i) &&
                    (32'(inflight_count) + 32'(wr_req_valid_q) < InflightDepth) &&
                    (32'(job_count) + 32'(wr_req_valid_q) < JobDepth);
  assign load_record = can_load && rec_valid && (prefer_record_q || !write_found);
  assign load_result = can_load && write_found && !load_record;
  assign rec_ready = load_record;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_last_q <= CoreIdxBits'(NUM_CORES - 1);
      prefer_record_q <= 1'b0;
      wr_req_valid_q <= 1'b0;
      tag_q <= '0;
    end else begin
      if (load_result) write_last_q <= write_core;
      if (load_record) prefer_record_q <= 1'b0;
      else if (load_result) prefer_record_q <= 1'b1;
      if (!wr_req_valid_q || wr_req_ready_i) wr_req_valid_q <= load_record || load_result;
      if (load_record || load_result) tag_q <= tag_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_record) begin
      wr_req_q <= '{tag: tag_q, addr: rec_addr, beats: XferBeatsBits'(1)};
      issue_q <= '{
          route: '{is_record: 1'b1, core: '0, slot: 1'b0, field_beats: '0, three: 1'b0},
          entry: rec_posted
      };
    end else if (load_result) begin
      wr_req_q <= '{
          tag: tag_q,
          addr: write_info.res_addr,
          beats:
          write_info.three
          ?
          XferBeatsBits'(3 * write_info.field_beats)
          :
          XferBeatsBits
          '(
          write_info.field_beats
          )
      };
      issue_q <= '{
          route: '{
              is_record: 1'b0,
              core: write_core,
              slot: drain_q[write_core],
              field_beats: write_info.field_beats,
              three: write_info.three
          },
          entry: write_info.entry
      };
    end
  end

  assign wr_req_valid_o = wr_req_valid_q;
  assign wr_req_o = wr_req_q;

  assign inflight_push = wr_take;
  assign inflight_in = '{
          is_record: issue_q.route.is_record,
          tag: wr_req_q.tag,
          entry: issue_q.entry
      };

  // DATA JOBS
  data_job_t job_in;
  data_job_t job_head;
  logic job_valid;
  logic job_pop;

  assign job_in = '{route: issue_q.route, record: issue_q.entry.record};

  slx_fifo #(
      .Depth(JobDepth),
      .T    (data_job_t)
  ) u_jobs (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(wr_take),
      .push_ready_o(job_ready),
      .push_data_i (job_in),
      .pop_valid_o (job_valid),
      .pop_ready_i (job_pop),
      .pop_data_o  (job_head),
      .count_o     (job_count),
      .full_o      (),
      .empty_o     ()
  );

  // DATA STREAM
  // A beat is issued one cycle before it enters the data FIFO, which matches
  // the RAM read latency, and only when the FIFO is sure to have room then.
  logic [1:0] field_q;
  logic [FieldBeatBits-1:0] beat_q;
  logic [SlotBeatBits-1:0] field_base_q;
  logic [$clog2(DataDepth + 1)-1:0] data_count;
  logic pending_q;
  logic pending_record_q;
  logic [CoreIdxBits-1:0] pending_core_q;
  logic pending_slot_q;
  slx_record_t pending_data_q;
  logic beat_issue;
  logic ram_read;
  logic field_end;
  logic job_end;
  logic [SlotBeatBits-1:0] read_beat;
  logic [NUM_CORES-1:0][1:0][DataBits-1:0] ram_beat;
  logic [DataBits-1:0] data_in;
  logic data_ready;

  assign beat_issue = job_valid && (32'(data_count) + 32'(pending_q) < DataDepth);
  assign ram_read = beat_issue && !job_head.route.is_record;
  assign field_end = (beat_q == job_head.route.field_beats - 1'b1);
  assign job_end = job_head.route.is_record || (field_end && (job_head.route.three ? field_q == 2'd2 :
                                                                          field_q == 2'd0));
  assign job_pop = beat_issue && job_end;
  assign read_beat = field_base_q + SlotBeatBits'(beat_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      field_q <= '0;
      beat_q <= '0;
      field_base_q <= '0;
      pending_q <= 1'b0;
    end else begin
      pending_q <= beat_issue;
      if (job_pop) begin
        field_q <= '0;
        beat_q <= '0;
        field_base_q <= '0;
      end else if (beat_issue && field_end) begin
        field_q <= field_q + 1'b1;
        beat_q <= '0;
        field_base_q <= field_base_q + SlotBeatBits'(FieldStride);
      end else if (beat_issue) begin
        beat_q <= beat_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_issue) begin
      pending_record_q <= job_head.route.is_record;
      pending_core_q   <= job_head.route.core;
      pending_slot_q   <= job_head.route.slot;
      pending_data_q   <= job_head.record;
    end
  end

  assign data_in = pending_record_q ? DataBits'(pending_data_q) :
                                      ram_beat[pending_core_q][pending_slot_q];

  slx_fifo #(
      .Depth(DataDepth),
      .T    (logic [DataBits-1:0])
  ) u_data (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(pending_q),
      .push_ready_o(data_ready),
      .push_data_i (data_in),
      .pop_valid_o (wr_data_valid_o),
      .pop_ready_i (wr_data_ready_i),
      .pop_data_o  (wr_data_o),
      .count_o     (data_count),
      .full_o      (),
      .empty_o     ()
  );

  // KEY PACKETS
  // One packet at a time. The slot is cleared once its last word has left
  // the word FIFO, which clears its own entries as they go.
  logic [CoreIdxBits-1:0] key_last_q;
  logic [CoreIdxBits-1:0] key_pick;
  logic key_found;
  logic key_start;
  logic key_active_q;
  logic [CoreIdxBits-1:0] key_core_q;
  logic key_slot_q;
  // Only the key fields of the slot are read here.
  /* verilator lint_off UNUSEDSIGNAL */
  slot_info_t key_info_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [1:0] key_field_q;
  logic [FieldBeatBits:0] key_word_q;  // word within the field
  logic [PacketBits-1:0] key_left_q;
  logic key_issue;
  logic key_end;
  logic key_pend_q;
  logic key_pend_last_q;
  logic key_pend_bank_q;
  logic [$clog2(KeyDepth + 1)-1:0] key_count;
  logic key_fifo_ready;
  logic key_fifo_empty;
  key_word_t key_in;
  key_word_t key_out;
  logic [SlotBeatBits-1:0] key_row;
  logic [63:0] key_ram_word;

  slx_rr_pick #(
      .N(NUM_CORES)
  ) u_key_pick (
      .request_i(head_key),
      .last_i   (key_last_q),
      .found_o  (key_found),
      .index_o  (key_pick)
  );

  assign key_start = !key_active_q && key_found;
  assign key_issue = key_active_q && (key_left_q != '0) &&
                     (32'(key_count) + 32'(key_pend_q) < KeyDepth);
  assign key_end = key_active_q && (key_left_q == '0) && !key_pend_q && key_fifo_empty;
  assign key_row = SlotBeatBits'(key_field_q) * SlotBeatBits'(FieldStride) +
                   SlotBeatBits'(key_word_q >> 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_last_q   <= CoreIdxBits'(NUM_CORES - 1);
      key_active_q <= 1'b0;
      key_left_q   <= '0;
      key_pend_q   <= 1'b0;
    end else begin
      key_pend_q <= key_issue;
      if (key_start) begin
        key_last_q   <= key_pick;
        key_active_q <= 1'b1;
        key_left_q   <= head_info[key_pick].key_words;
      end else if (key_end) begin
        key_active_q <= 1'b0;
      end else if (key_issue) begin
        key_left_q <= key_left_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (key_start) begin
      key_core_q  <= key_pick;
      key_slot_q  <= drain_q[key_pick];
      key_info_q  <= head_info[key_pick];
      key_field_q <= '0;
      key_word_q  <= '0;
    end else if (key_issue) begin
      if (key_word_q == {key_info_q.field_beats, 1'b0} - 1'b1) begin
        key_field_q <= key_field_q + 1'b1;
        key_word_q  <= '0;
      end else begin
        key_word_q <= key_word_q + 1'b1;
      end
    end
    key_pend_last_q <= key_left_q == PacketBits'(1);
    key_pend_bank_q <= key_word_q[0];
  end

  assign key_ram_word = ram_beat[key_core_q][key_slot_q][64*key_pend_bank_q+:64];

  assign key_in = '{
          id_valid: key_info_q.key_id_valid,
          id: key_info_q.key_id,
          data: key_info_q.key_data ? key_ram_word : 64'd0,
          last: key_pend_last_q,
          status: key_info_q.key_status
      };

  /* verilator lint_off PINCONNECTEMPTY */
  slx_fifo #(
      .Depth    (KeyDepth),
      .T        (key_word_t),
      .ZeroOnPop(1'b1)
  ) u_key_words (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(key_pend_q),
      .push_ready_o(key_fifo_ready),
      .push_data_i (key_in),
      .pop_valid_o (key_valid_o),
      .pop_ready_i (key_ready_i),
      .pop_data_o  (key_out),
      .count_o     (key_count),
      .full_o      (),
      .empty_o     (key_fifo_empty)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign key_id_valid_o = key_out.id_valid;
  assign key_id_o = key_out.id;
  assign key_data_o = key_out.data;
  assign key_last_o = key_out.last;
  assign key_status_o = key_out.status;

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
    end else begin
      for (int unsigned c = 0; c < NUM_CORES; c++) begin
        for (int unsigned k = 0; k < 2; k++) begin
          zero_count_q[c][k] <= (state_q[c][k] == SLOT_ZERO) ? zero_count_q[c][k] + 1'b1 : '0;
          if (done_take[c] && fill_q[c] == 1'(k)) key_pending_q[c][k] <= res_done_i[c].job.secret;
          if (zero_end[c][k]) key_pending_q[c][k] <= 1'b0;
        end
      end
    end
  end

  // SLOT UPDATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '{default: '{default: SLOT_FREE}};
      fill_q  <= '0;
      drain_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NUM_CORES; c++) begin
        if (done_take[c]) begin
          state_q[c][fill_q[c]] <= SLOT_FULL;
          fill_q[c] <= !fill_q[c];
        end
        if (key_start && 32'(key_pick) == c) begin
          state_q[c][drain_q[c]] <= SLOT_KEY;
        end
        if (key_end && 32'(key_core_q) == c) begin
          state_q[c][key_slot_q] <= SLOT_ZERO;
        end
        for (int unsigned k = 0; k < 2; k++) begin
          if (zero_end[c][k]) state_q[c][k] <= SLOT_FULL;
        end
        if (load_result && 32'(write_core) == c) begin
          state_q[c][drain_q[c]] <= SLOT_ISSUED;
          drain_q[c] <= !drain_q[c];
        end
        if (nowrite_take && 32'(nowrite_core) == c) begin
          state_q[c][drain_q[c]] <= SLOT_FREE;
          drain_q[c] <= !drain_q[c];
        end
        if (job_pop && !job_head.route.is_record && 32'(job_head.route.core) == c) begin
          state_q[c][job_head.route.slot] <= SLOT_FREE;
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
          read_addr = read_beat;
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
            if (key_issue && key_info_q.key_data && 32'(key_core_q) == c && key_slot_q == 1'(k)) begin
              read = (key_word_q[0] == 1'(b));
              read_addr = key_row;
            end else begin
              read = ram_read && (32'(job_head.route.core) == c) && (job_head.route.slot == 1'(k));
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
            .read_data_o (ram_beat[c][k][64*b+:64])
        );
      end
    end
  end

  // NOTICES AND COUNTERS
  logic notice_valid_q;
  logic [CtxBits-1:0] notice_ctx_q;
  logic record_error_valid_q;
  logic [CtxBits-1:0] record_error_ctx_q;
  logic [NUM_CTX-1:0] irq_error_q;
  logic count_done_q;
  logic count_error_q;
  logic count_fault_q;
  logic count_rerun_q;
  logic posted;
  logic failed;
  slx_status_e done_status;
  logic done_rerun;

  assign done_status = inflight_head.entry.record.status;
  assign done_rerun = inflight_head.entry.record.flag_rerun;
  assign posted = done_record && !wr_done_i.error;
  assign failed = done_record && wr_done_i.error;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      notice_valid_q <= 1'b0;
      record_error_valid_q <= 1'b0;
      irq_error_q <= '0;
      count_done_q <= 1'b0;
      count_error_q <= 1'b0;
      count_fault_q <= 1'b0;
      count_rerun_q <= 1'b0;
    end else begin
      notice_valid_q <= posted;
      record_error_valid_q <= failed;
      for (int unsigned c = 0; c < NUM_CTX; c++) begin
        irq_error_q[c] <= failed && (32'(inflight_head.entry.ctx) == c);
      end
      count_done_q  <= posted;
      count_error_q <= posted && (done_status != ST_DONE);
      count_fault_q <= posted && (done_status == ST_FAULT);
      count_rerun_q <= posted && done_rerun;
    end
  end

  always_ff @(posedge clk_i) begin
    if (done_record) begin
      notice_ctx_q <= inflight_head.entry.ctx;
      record_error_ctx_q <= inflight_head.entry.ctx;
    end
  end

  assign notice_valid_o = notice_valid_q;
  assign notice_ctx_o = notice_ctx_q;
  assign record_error_valid_o = record_error_valid_q;
  assign record_error_ctx_o = record_error_ctx_q;
  assign irq_error_o = irq_error_q;
  assign count_done_o = count_done_q;
  assign count_error_o = count_error_q;
  assign count_fault_o = count_fault_q;
  assign count_rerun_o = count_rerun_q;

  // COALESCING
  slx_cpl_irq #(
      .NUM_CTX(NUM_CTX)
  ) u_irq (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .restart_i     (restart),
      .notice_valid_i(posted),
      .notice_ctx_i  (inflight_head.entry.ctx),
      .notice_irq_i  (inflight_head.entry.irq),
      .coal_count_i  (coal_count_i),
      .coal_timeout_i(coal_timeout_i),
      .irq_done_o    (irq_done_o)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  // Each completion slot of a context moves through accepted, ready to post,
  // posted and back to idle exactly once per job.
  typedef enum logic [1:0] {
    TRACK_IDLE,
    TRACK_ACCEPTED,
    TRACK_READY,
    TRACK_POSTED
  } track_e;

  localparam int unsigned TrackIdxBits = $clog2(CreditJobs);
  localparam int unsigned TrackShare = 1 << TrackIdxBits;

  track_e track_q[NUM_CTX][TrackShare];
  logic [NUM_CTX-1:0][IndexBits-1:0] posted_next_q;
  logic track_error_q;
  logic [CtxBits-1:0] nowrite_ctx;
  logic [IndexBits-1:0] nowrite_seq;

  assign nowrite_ctx = head_info[nowrite_core].entry.ctx;
  assign nowrite_seq = head_info[nowrite_core].entry.seq;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [TrackIdxBits-1:0] track_index(input logic [IndexBits-1:0] seq);
    return TrackIdxBits'(seq);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < NUM_CTX; c++) begin
        for (int unsigned j = 0; j < TrackShare; j++) track_q[c][j] <= TRACK_IDLE;
      end
      posted_next_q <= '0;
      track_error_q <= 1'b0;
    end else begin
      for (int unsigned k = 0; k < NUM_CORES; k++) begin
        if (done_take[k]) begin
          if (track_q[ctx_index(
                  done_info[k].entry.ctx
              )][track_index(
                  done_info[k].entry.seq
              )] != TRACK_IDLE) begin
            track_error_q <= 1'b1;
          end
          track_q[ctx_index(
              done_info[k].entry.ctx
          )][track_index(
              done_info[k].entry.seq
          )] <= TRACK_ACCEPTED;
        end
      end
      if (err_take) begin
        if (track_q[ctx_index(err_entry.ctx)][track_index(err_entry.seq)] != TRACK_IDLE) begin
          track_error_q <= 1'b1;
        end
        track_q[ctx_index(err_entry.ctx)][track_index(err_entry.seq)] <= TRACK_READY;
      end
      if (done_result) begin
        if (track_q[ctx_index(
                result_entry.ctx
            )][track_index(
                result_entry.seq
            )] != TRACK_ACCEPTED) begin
          track_error_q <= 1'b1;
        end
        track_q[ctx_index(result_entry.ctx)][track_index(result_entry.seq)] <= TRACK_READY;
      end
      if (nowrite_take) begin
        if (track_q[ctx_index(nowrite_ctx)][track_index(nowrite_seq)] != TRACK_ACCEPTED) begin
          track_error_q <= 1'b1;
        end
        track_q[ctx_index(nowrite_ctx)][track_index(nowrite_seq)] <= TRACK_READY;
      end
      if (wr_take && issue_q.route.is_record) begin
        if (track_q[ctx_index(
                issue_q.entry.ctx
            )][track_index(
                issue_q.entry.seq
            )] != TRACK_READY) begin
          track_error_q <= 1'b1;
        end
        if (issue_q.entry.seq != posted_next_q[ctx_index(issue_q.entry.ctx)]) begin
          track_error_q <= 1'b1;
        end
        track_q[ctx_index(issue_q.entry.ctx)][track_index(issue_q.entry.seq)] <= TRACK_POSTED;
        posted_next_q[ctx_index(
            issue_q.entry.ctx
        )] <= (issue_q.entry.seq + 1'b1) & IndexBits'((32'd2 << cfg_i[ctx_index(
            issue_q.entry.ctx
        )].cq_log2) - 1);
      end
      if (done_record) begin
        track_q[ctx_index(inflight_head.entry.ctx)][track_index(inflight_head.entry.seq)] <=
            TRACK_IDLE;
      end
      for (int unsigned c = 0; c < NUM_CTX; c++) begin
        if (restart[c]) posted_next_q[c] <= '0;
      end
    end
  end

  logic [NUM_CORES-1:0] word_ok;
  for (genvar c = 0; c < NUM_CORES; c++) begin : gen_core_asserts
    assign word_ok[c] = !res_wr_valid_i[c] ||
                        (res_slot_ready_o[c] && 32'(res_wr_addr_i[c]) < 3 * FW);
    `SLX_ASSERT_HANDSHAKE(ResultDoneStable, res_done_valid_i[c], res_done_ready_o[c], res_done_i[c],
                          clk_i, rst_ni)
  end

  `SLX_ASSERT(ResultHasWrite, !load_result || write_info.write, clk_i, rst_ni)
  `SLX_ASSERT(WordIntoOpenSlot, &word_ok, clk_i, rst_ni)
  `SLX_ASSERT_IMM(SlotLifecycle, !track_error_q, clk_i, rst_ni)
  `SLX_ASSERT(DoneHasRequest, !wr_done_valid_i || inflight_valid, clk_i, rst_ni)
  `SLX_ASSERT(DoneInOrder, !wr_done_valid_i || wr_done_i.tag == inflight_head.tag, clk_i, rst_ni)
  `SLX_ASSERT(InflightFits, !inflight_push || inflight_ready, clk_i, rst_ni)
  `SLX_ASSERT(JobFits, !wr_take || job_ready, clk_i, rst_ni)
  `SLX_ASSERT(DataFits, !pending_q || data_ready, clk_i, rst_ni)
  `SLX_ASSERT(IssuedSlotReadOut,
              !ram_read || state_q[job_head.route.core][job_head.route.slot] == SLOT_ISSUED, clk_i,
              rst_ni)
  `SLX_ASSERT(
      SecretRecordClean,
      !(wr_take && issue_q.route.is_record && issue_q.entry.record.flag_secret) || (issue_q.entry.record.iterations == '0 && cpl_record_status(
      issue_q.entry.record.status, 1'b1) == issue_q.entry.record.status), clk_i, rst_ni)
  `SLX_ASSERT(ErrorContextInRange, !err_valid_i || 32'(err_job_i.ctx) < NUM_CTX, clk_i, rst_ni)
  `SLX_ASSERT_HANDSHAKE(ErrorJobStable, err_valid_i, err_ready_o, err_job_i, clk_i, rst_ni)
  `SLX_ASSERT_HANDSHAKE(RequestStable, wr_req_valid_o, wr_req_ready_i, wr_req_o, clk_i, rst_ni)
  `SLX_ASSERT_HANDSHAKE(DataStable, wr_data_valid_o, wr_data_ready_i, wr_data_o, clk_i, rst_ni)
  `SLX_ASSERT(KeyWordFits, !key_pend_q || key_fifo_ready, clk_i, rst_ni)
  `SLX_ASSERT(KeyReadsSecret, !key_start || head_info[key_pick].write == 1'b0, clk_i, rst_ni)
  `SLX_ASSERT(NoReadOfKeySlot,
              !(ram_read && state_q[job_head.route.core][job_head.route.slot] != SLOT_ISSUED),
              clk_i, rst_ni)
  `SLX_ASSERT_HANDSHAKE(KeyWordStable, key_valid_o, key_ready_i, key_out, clk_i, rst_ni)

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

  `SLX_ASSERT(QuietUntilSwept, clear_done_q || (res_slot_ready_o == '0 && !err_ready_o), clk_i,
              1'b1)
`endif

  /* verilator lint_on PINCONNECTEMPTY */

endmodule
