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
    input  logic                  [NUM_CTX-1:0] abort_i,       // context is aborting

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
    input  logic                                          key_drop_i,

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

  localparam int unsigned CoreIdxBits = (NUM_CORES > 1) ? $clog2(NUM_CORES) : 1;
  localparam int unsigned CtxIdxBits = (NUM_CTX > 1) ? $clog2(NUM_CTX) : 1;
  localparam int unsigned SlotBeatBits = RA - 1;

  // Context numbers above the build's are never issued, so their top bits are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [CtxIdxBits-1:0] ctx_index(input logic [CtxBits-1:0] ctx);
    return (NUM_CTX > 1) ? CtxIdxBits'(ctx) : '0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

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

  // RESULT SLOTS
  logic clear_done;
  logic [NUM_CORES-1:0] write_valid;
  logic [NUM_CORES-1:0] write_slot;
  slot_info_t [NUM_CORES-1:0] write_info;
  logic [NUM_CORES-1:0] post_valid;
  cpl_entry_t [NUM_CORES-1:0] post_entry;
  logic [NUM_CORES-1:0] slot_key_valid;
  logic [NUM_CORES-1:0] slot_key_slot;
  slot_info_t [NUM_CORES-1:0] slot_key_info;
  logic [NUM_CORES-1:0] packet_valid;
  slot_info_t [NUM_CORES-1:0] packet_info;
  logic [NUM_CORES-1:0] packet_take;
  logic [NUM_CORES-1:0][1:0][DataBits-1:0] ram_beat;
  logic key_start;
  logic [CoreIdxBits-1:0] key_pick;
  logic key_end;
  logic key_end_expired;
  logic key_cut;
  logic [CoreIdxBits-1:0] key_core;
  logic key_slot;
  logic key_read;
  logic key_bank;
  logic [SlotBeatBits-1:0] key_row;
  logic load_result;
  logic [CoreIdxBits-1:0] write_core;
  logic nowrite_take;
  logic [CoreIdxBits-1:0] nowrite_core;
  logic release_valid;
  logic [CoreIdxBits-1:0] release_core;
  logic release_slot;
  logic data_read;
  logic [CoreIdxBits-1:0] data_core;
  logic data_slot;
  logic [SlotBeatBits-1:0] data_beat;

  slx_cpl_slots #(
      .W        (W),
      .NUM_CORES(NUM_CORES),
      .NUM_CTX  (NUM_CTX)
  ) u_slots (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clear_done_o     (clear_done),
      .abort_i          (abort_i),
      .res_slot_ready_o (res_slot_ready_o),
      .res_wr_valid_i   (res_wr_valid_i),
      .res_wr_addr_i    (res_wr_addr_i),
      .res_wr_data_i    (res_wr_data_i),
      .res_done_valid_i (res_done_valid_i),
      .res_done_i       (res_done_i),
      .res_done_ready_o (res_done_ready_o),
      .write_valid_o    (write_valid),
      .write_slot_o     (write_slot),
      .write_info_o     (write_info),
      .post_valid_o     (post_valid),
      .post_entry_o     (post_entry),
      .key_valid_o      (slot_key_valid),
      .key_slot_o       (slot_key_slot),
      .key_info_o       (slot_key_info),
      .packet_valid_o   (packet_valid),
      .packet_info_o    (packet_info),
      .packet_take_i    (packet_take),
      .key_start_i      (key_start),
      .key_pick_i       (key_pick),
      .key_end_i        (key_end),
      .key_end_expired_i(key_end_expired),
      .key_cut_i        (key_cut),
      .key_core_i       (key_core),
      .key_slot_i       (key_slot),
      .load_result_i    (load_result),
      .write_core_i     (write_core),
      .post_take_i      (nowrite_take),
      .post_core_i      (nowrite_core),
      .release_i        (release_valid),
      .release_core_i   (release_core),
      .release_slot_i   (release_slot),
      .data_read_i      (data_read),
      .data_core_i      (data_core),
      .data_slot_i      (data_slot),
      .data_beat_i      (data_beat),
      .key_read_i       (key_read),
      .key_bank_i       (key_bank),
      .key_row_i        (key_row),
      .ram_beat_o       (ram_beat)
  );

  assign clear_done_o = clear_done;

  // CANCELLED KEY REQUESTS
  // A secret job cancelled from staging after its key request was granted
  // still owes the key manager a status-only packet. It waits here for the
  // status queue, and the error path takes no other job until it has left.
  // The ready ignores the waiting job's own fields to keep err_job_i off
  // err_ready_o, at the cost of a few cycles after each cancelled job.
  logic cancel_packet;
  logic cancel_packet_q;
  logic cancel_take;
  slot_info_t cancel_info;
  slot_info_t cancel_info_q;
  logic [FieldBeatBits-1:0] cancel_beats;

  assign cancel_packet = err_job_i.secret && err_job_i.key_valid;
  assign cancel_beats  = FieldBeatBits'((13'(err_job_i.width) + 13'd129) >> 7);

  always_comb begin
    cancel_info = '0;
    cancel_info.key_id_valid = 1'b1;
    cancel_info.key_id = err_job_i.key_id;
    cancel_info.key_status = err_job_i.status;
    cancel_info.key_words = PacketBits'(1);
    if (err_job_i.ct) begin
      cancel_info.key_words = (err_job_i.opcode != OP_INV) ? PacketBits'(6 * cancel_beats) :
                                                             PacketBits'(2 * cancel_beats);
    end
  end

  // KEY DRAIN
  slx_cpl_key #(
      .W        (W),
      .NUM_CORES(NUM_CORES)
  ) u_key (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .slot_valid_i  (slot_key_valid),
      .slot_slot_i   (slot_key_slot),
      .slot_info_i   (slot_key_info),
      .packet_valid_i(packet_valid),
      .packet_info_i (packet_info),
      .packet_take_o (packet_take),
      .cancel_valid_i(cancel_packet_q),
      .cancel_info_i (cancel_info_q),
      .cancel_take_o (cancel_take),
      .start_o       (key_start),
      .pick_o        (key_pick),
      .end_o         (key_end),
      .core_o        (key_core),
      .slot_o        (key_slot),
      .read_o        (key_read),
      .bank_o        (key_bank),
      .row_o         (key_row),
      .ram_beat_i    (ram_beat),
      .key_valid_o   (key_valid_o),
      .key_ready_i   (key_ready_i),
      .key_id_valid_o(key_id_valid_o),
      .key_id_o      (key_id_o),
      .key_data_o    (key_data_o),
      .key_last_o    (key_last_o),
      .key_status_o  (key_status_o),
      .key_drop_i    (key_drop_i),
      .cut_o         (key_cut),
      .end_expired_o (key_end_expired)
  );

  // MERGE INTO REORDER
  // A written result has no ready, so it wins. Error-path jobs and slots
  // without a write take turns behind it. The write response is registered
  // before the merge to keep wr_done_valid_i off err_ready_o.
  logic inflight_is_record;
  cpl_entry_t inflight_entry;
  logic done_result;
  logic done_record;
  logic [CoreIdxBits-1:0] nowrite_last_q;
  logic nowrite_found;
  logic err_take;
  logic prefer_err_q;
  logic done_valid_q;
  cpl_entry_t done_entry_q;
  logic in_valid_q;
  cpl_entry_t in_entry_q;
  cpl_entry_t result_entry;
  cpl_entry_t err_entry;

  assign done_result = wr_done_valid_i && !inflight_is_record;
  assign done_record = wr_done_valid_i && inflight_is_record;

  slx_rr_pick #(
      .N(NUM_CORES)
  ) u_nowrite_pick (
      .request_i(post_valid),
      .last_i   (nowrite_last_q),
      .found_o  (nowrite_found),
      .index_o  (nowrite_core)
  );

  assign err_ready_o = clear_done && !done_valid_q && (prefer_err_q || !nowrite_found) &&
                       !cancel_packet_q;
  assign err_take = err_valid_i && err_ready_o;
  assign nowrite_take = nowrite_found && !done_valid_q && !err_take;

  always_comb begin
    result_entry = inflight_entry;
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
      done_valid_q <= 1'b0;
      in_valid_q <= 1'b0;
      cancel_packet_q <= 1'b0;
    end else begin
      if (err_take && cancel_packet) cancel_packet_q <= 1'b1;
      else if (cancel_take) cancel_packet_q <= 1'b0;
      if (nowrite_take) nowrite_last_q <= nowrite_core;
      if (err_take) prefer_err_q <= 1'b0;
      else if (nowrite_take) prefer_err_q <= 1'b1;
      done_valid_q <= done_result;
      in_valid_q   <= done_valid_q || err_take || nowrite_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (err_take && cancel_packet) cancel_info_q <= cancel_info;
  end

  always_ff @(posedge clk_i) begin
    if (done_result) done_entry_q <= result_entry;
  end

  always_ff @(posedge clk_i) begin
    if (done_valid_q) in_entry_q <= done_entry_q;
    else if (err_take) in_entry_q <= err_entry;
    else if (nowrite_take) in_entry_q <= post_entry[nowrite_core];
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

  // RECORD AND RESULT WRITES
  slx_cpl_writer #(
      .W        (W),
      .NUM_CORES(NUM_CORES),
      .NUM_CTX  (NUM_CTX)
  ) u_writer (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .cfg_i               (cfg_i),
      .rec_valid_i         (rec_valid),
      .rec_entry_i         (rec_entry),
      .rec_ready_o         (rec_ready),
      .write_valid_i       (write_valid),
      .write_slot_i        (write_slot),
      .write_info_i        (write_info),
      .load_result_o       (load_result),
      .write_core_o        (write_core),
      .release_o           (release_valid),
      .release_core_o      (release_core),
      .release_slot_o      (release_slot),
      .data_read_o         (data_read),
      .data_core_o         (data_core),
      .data_slot_o         (data_slot),
      .data_beat_o         (data_beat),
      .ram_beat_i          (ram_beat),
      .wr_req_valid_o      (wr_req_valid_o),
      .wr_req_o            (wr_req_o),
      .wr_req_ready_i      (wr_req_ready_i),
      .wr_data_valid_o     (wr_data_valid_o),
      .wr_data_o           (wr_data_o),
      .wr_data_ready_i     (wr_data_ready_i),
      .wr_done_valid_i     (wr_done_valid_i),
      .wr_done_tag_i       (wr_done_i.tag),
      .inflight_is_record_o(inflight_is_record),
      .inflight_entry_o    (inflight_entry)
  );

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

  assign done_status = inflight_entry.record.status;
  assign done_rerun = inflight_entry.record.flag_rerun;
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
        irq_error_q[c] <= failed && (32'(inflight_entry.ctx) == c);
      end
      count_done_q  <= posted;
      count_error_q <= posted && (done_status != ST_DONE);
      count_fault_q <= posted && (done_status == ST_FAULT);
      count_rerun_q <= posted && done_rerun;
    end
  end

  always_ff @(posedge clk_i) begin
    if (done_record) begin
      notice_ctx_q <= inflight_entry.ctx;
      record_error_ctx_q <= inflight_entry.ctx;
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
      .notice_ctx_i  (inflight_entry.ctx),
      .notice_irq_i  (inflight_entry.irq),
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
  logic [NUM_CORES-1:0] done_take;
  slx_route_t [NUM_CORES-1:0] done_route;  // where the record goes, also after a token fault
  logic record_issue;
  // Only the context and sequence number of the posted record are tracked.
  /* verilator lint_off UNUSEDSIGNAL */
  cpl_entry_t issue_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  assign done_take = u_slots.accept;
  for (genvar k = 0; k < NUM_CORES; k++) begin : gen_done_route
    assign done_route[k] = res_done_i[k].route;
  end
  assign record_issue = u_writer.wr_take && u_writer.issue_q.route.is_record;
  assign issue_entry  = u_writer.issue_q.entry;
  logic [IndexBits-1:0] nowrite_seq;

  assign nowrite_ctx = post_entry[nowrite_core].ctx;
  assign nowrite_seq = post_entry[nowrite_core].seq;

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
                  done_route[k].ctx
              )][track_index(
                  done_route[k].seq
              )] != TRACK_IDLE) begin
            track_error_q <= 1'b1;
          end
          track_q[ctx_index(done_route[k].ctx)][track_index(done_route[k].seq)] <= TRACK_ACCEPTED;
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
      if (record_issue) begin
        if (track_q[ctx_index(issue_entry.ctx)][track_index(issue_entry.seq)] != TRACK_READY) begin
          track_error_q <= 1'b1;
        end
        if (issue_entry.seq != posted_next_q[ctx_index(issue_entry.ctx)]) begin
          track_error_q <= 1'b1;
        end
        track_q[ctx_index(issue_entry.ctx)][track_index(issue_entry.seq)] <= TRACK_POSTED;
        posted_next_q[ctx_index(
            issue_entry.ctx
        )] <= (issue_entry.seq + 1'b1) & IndexBits'((32'd2 << cfg_i[ctx_index(
            issue_entry.ctx
        )].cq_log2) - 1);
      end
      if (done_record) begin
        track_q[ctx_index(inflight_entry.ctx)][track_index(inflight_entry.seq)] <= TRACK_IDLE;
      end
      for (int unsigned c = 0; c < NUM_CTX; c++) begin
        if (restart[c]) posted_next_q[c] <= '0;
      end
    end
  end

  `SLX_ASSERT_IMM(SlotLifecycle, !track_error_q, clk_i, rst_ni)
  `SLX_ASSERT(ErrorContextInRange, !err_valid_i || 32'(err_job_i.ctx) < NUM_CTX, clk_i, rst_ni)
  `SLX_ASSERT_HANDSHAKE(ErrorJobStable, err_valid_i, err_ready_o, err_job_i, clk_i, rst_ni)
  `SLX_ASSERT(QuietUntilSwept, clear_done || !err_ready_o, clk_i, 1'b1)
  `SLX_ASSERT(CancelPacketAborted, !(err_take && cancel_packet) || err_job_i.status == ST_ABORTED,
              clk_i, rst_ni)
`endif

endmodule
