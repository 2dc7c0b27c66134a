// Miter of slx_cpl against a copy that holds the mutated slx_cpl_writer.
module slx_fv_cpl_miter
  import slx_pkg::*;
  import slx_axi_pkg::*;
#(
    parameter  int unsigned W         = 64,
    parameter  int unsigned NUM_CORES = 1,
    parameter  int unsigned NUM_CTX   = 2,
    localparam int unsigned FW        = 2 * ((W + 2 + 127) / 128),
    localparam int unsigned RA        = $clog2(3 * FW)
) (
    input logic clk_i,
    input logic rst_ni,

    input slx_ctx_cfg_t [NUM_CTX-1:0] cfg_i,
    input logic         [NUM_CTX-1:0] abort_i,

    input logic        [NUM_CORES-1:0]         res_wr_valid_i,
    input logic        [NUM_CORES-1:0][RA-1:0] res_wr_addr_i,
    input logic        [NUM_CORES-1:0][  63:0] res_wr_data_i,
    input logic        [NUM_CORES-1:0]         res_done_valid_i,
    input slx_result_t [NUM_CORES-1:0]         res_done_i,

    input logic key_ready_i,
    input logic key_drop_i,  // taken only with ready, as slx_key drives it

    input logic     err_valid_i,
    input slx_job_t err_job_i,

    input logic         wr_req_ready_i,
    input logic         wr_data_ready_i,
    input logic         wr_done_valid_i,
    input dma_wr_done_t wr_done_i,

    input logic [ 7:0] coal_count_i,
    input logic [15:0] coal_timeout_i
);

  logic        [1:0]                clear_done;
  logic        [1:0][NUM_CORES-1:0] res_slot_ready;
  logic        [1:0][NUM_CORES-1:0] res_done_ready;
  logic        [1:0]                key_valid;
  logic        [1:0]                key_id_valid;
  logic        [1:0][KeyIdBits-1:0] key_id;
  logic        [1:0][         63:0] key_data;
  logic        [1:0]                key_last;
  slx_status_e [1:0]                key_status;
  logic        [1:0]                err_ready;
  logic        [1:0]                wr_req_valid;
  dma_wr_req_t [1:0]                wr_req;
  logic        [1:0]                wr_data_valid;
  logic        [1:0][ DataBits-1:0] wr_data;
  logic        [1:0]                notice_valid;
  logic        [1:0][  CtxBits-1:0] notice_ctx;
  logic        [1:0]                record_error_valid;
  logic        [1:0][  CtxBits-1:0] record_error_ctx;
  logic        [1:0][  NUM_CTX-1:0] irq_done;
  logic        [1:0][  NUM_CTX-1:0] irq_error;
  logic        [1:0]                count_done;
  logic        [1:0]                count_error;
  logic        [1:0]                count_fault;
  logic        [1:0]                count_rerun;

  // RESET IN THE FIRST CYCLE
  logic                             started_q = 1'b0;
  logic                             reset_n;

  always @(posedge clk_i) started_q <= 1'b1;

  assign reset_n = started_q && rst_ni;

  // ORIGINAL AND MUTANT
  slx_cpl #(
      .W        (W),
      .NUM_CORES(NUM_CORES),
      .NUM_CTX  (NUM_CTX)
  ) u_original (
      .clk_i               (clk_i),
      .rst_ni              (reset_n),
      .clear_done_o        (clear_done[0]),
      .cfg_i               (cfg_i),
      .abort_i             (abort_i),
      .res_slot_ready_o    (res_slot_ready[0]),
      .res_wr_valid_i      (res_wr_valid_i),
      .res_wr_addr_i       (res_wr_addr_i),
      .res_wr_data_i       (res_wr_data_i),
      .res_done_valid_i    (res_done_valid_i),
      .res_done_i          (res_done_i),
      .res_done_ready_o    (res_done_ready[0]),
      .key_valid_o         (key_valid[0]),
      .key_ready_i         (key_ready_i),
      .key_id_valid_o      (key_id_valid[0]),
      .key_id_o            (key_id[0]),
      .key_data_o          (key_data[0]),
      .key_last_o          (key_last[0]),
      .key_status_o        (key_status[0]),
      .key_drop_i          (key_drop_i && key_ready_i),
      .err_valid_i         (err_valid_i),
      .err_job_i           (err_job_i),
      .err_ready_o         (err_ready[0]),
      .wr_req_valid_o      (wr_req_valid[0]),
      .wr_req_o            (wr_req[0]),
      .wr_req_ready_i      (wr_req_ready_i),
      .wr_data_valid_o     (wr_data_valid[0]),
      .wr_data_o           (wr_data[0]),
      .wr_data_ready_i     (wr_data_ready_i),
      .wr_done_valid_i     (wr_done_valid_i),
      .wr_done_i           (wr_done_i),
      .notice_valid_o      (notice_valid[0]),
      .notice_ctx_o        (notice_ctx[0]),
      .record_error_valid_o(record_error_valid[0]),
      .record_error_ctx_o  (record_error_ctx[0]),
      .irq_done_o          (irq_done[0]),
      .irq_error_o         (irq_error[0]),
      .count_done_o        (count_done[0]),
      .count_error_o       (count_error[0]),
      .count_fault_o       (count_fault[0]),
      .count_rerun_o       (count_rerun[0]),
      .coal_count_i        (coal_count_i),
      .coal_timeout_i      (coal_timeout_i)
  );

  slx_cpl_mutant #(
      .W        (W),
      .NUM_CORES(NUM_CORES),
      .NUM_CTX  (NUM_CTX)
  ) u_mutant (
      .clk_i               (clk_i),
      .rst_ni              (reset_n),
      .clear_done_o        (clear_done[1]),
      .cfg_i               (cfg_i),
      .abort_i             (abort_i),
      .res_slot_ready_o    (res_slot_ready[1]),
      .res_wr_valid_i      (res_wr_valid_i),
      .res_wr_addr_i       (res_wr_addr_i),
      .res_wr_data_i       (res_wr_data_i),
      .res_done_valid_i    (res_done_valid_i),
      .res_done_i          (res_done_i),
      .res_done_ready_o    (res_done_ready[1]),
      .key_valid_o         (key_valid[1]),
      .key_ready_i         (key_ready_i),
      .key_id_valid_o      (key_id_valid[1]),
      .key_id_o            (key_id[1]),
      .key_data_o          (key_data[1]),
      .key_last_o          (key_last[1]),
      .key_status_o        (key_status[1]),
      .key_drop_i          (key_drop_i && key_ready_i),
      .err_valid_i         (err_valid_i),
      .err_job_i           (err_job_i),
      .err_ready_o         (err_ready[1]),
      .wr_req_valid_o      (wr_req_valid[1]),
      .wr_req_o            (wr_req[1]),
      .wr_req_ready_i      (wr_req_ready_i),
      .wr_data_valid_o     (wr_data_valid[1]),
      .wr_data_o           (wr_data[1]),
      .wr_data_ready_i     (wr_data_ready_i),
      .wr_done_valid_i     (wr_done_valid_i),
      .wr_done_i           (wr_done_i),
      .notice_valid_o      (notice_valid[1]),
      .notice_ctx_o        (notice_ctx[1]),
      .record_error_valid_o(record_error_valid[1]),
      .record_error_ctx_o  (record_error_ctx[1]),
      .irq_done_o          (irq_done[1]),
      .irq_error_o         (irq_error[1]),
      .count_done_o        (count_done[1]),
      .count_error_o       (count_error[1]),
      .count_fault_o       (count_fault[1]),
      .count_rerun_o       (count_rerun[1]),
      .coal_count_i        (coal_count_i),
      .coal_timeout_i      (coal_timeout_i)
  );

  // OUTPUTS AGREE, reset included
  always @(*) begin
    assert (clear_done[0] == clear_done[1]);
    assert (res_slot_ready[0] == res_slot_ready[1]);
    assert (res_done_ready[0] == res_done_ready[1]);
    assert (key_valid[0] == key_valid[1]);
    assert (key_id_valid[0] == key_id_valid[1]);
    assert (key_id[0] == key_id[1]);
    assert (key_data[0] == key_data[1]);
    assert (key_last[0] == key_last[1]);
    assert (key_status[0] == key_status[1]);
    assert (err_ready[0] == err_ready[1]);
    assert (wr_req_valid[0] == wr_req_valid[1]);
    assert (wr_req[0] == wr_req[1]);
    assert (wr_data_valid[0] == wr_data_valid[1]);
    assert (wr_data[0] == wr_data[1]);
    assert (notice_valid[0] == notice_valid[1]);
    assert (notice_ctx[0] == notice_ctx[1]);
    assert (record_error_valid[0] == record_error_valid[1]);
    assert (record_error_ctx[0] == record_error_ctx[1]);
    assert (irq_done[0] == irq_done[1]);
    assert (irq_error[0] == irq_error[1]);
    assert (count_done[0] == count_done[1]);
    assert (count_error[0] == count_error[1]);
    assert (count_fault[0] == count_fault[1]);
    assert (count_rerun[0] == count_rerun[1]);
  end

  // INDUCTION INVARIANTS
  // Every register of the two copies agrees, except the slot field of a
  // record in the writer. Registers that feed only assertions are left out.
  // The FIFO and RAM depths are those of the W = 64 build with one core and
  // two contexts.
`define SAME(name) (u_original.name == u_mutant.name)
`define SAME_FIFO(name) \
  (`SAME(name.write_ptr_q) && `SAME(name.read_ptr_q) && `SAME(name.active_q))
  logic same_top, same_slots, same_key, same_reorder, same_irq, same_writer;
  logic same_ram, same_store, same_fifo_data, same_job_slots;

  assign same_top = `SAME(enable_q) && `SAME(cancel_packet_q) && `SAME(cancel_info_q) &&
      `SAME(nowrite_last_q) && `SAME(prefer_err_q) && `SAME(done_valid_q) &&
      `SAME(done_entry_q) && `SAME(in_valid_q) && `SAME(in_entry_q) && `SAME(notice_valid_q) &&
      `SAME(notice_ctx_q) && `SAME(record_error_valid_q) && `SAME(record_error_ctx_q) &&
      `SAME(irq_error_q) && `SAME(count_done_q) && `SAME(count_error_q) &&
      `SAME(count_fault_q) && `SAME(count_rerun_q);

  assign same_slots = `SAME(u_slots.sweep_addr_q) && `SAME(u_slots.clear_done_q) &&
      `SAME(u_slots.state_q) && `SAME(u_slots.info_q) && `SAME(u_slots.fill_q) &&
      `SAME(u_slots.older_q) && `SAME(u_slots.key_pending_q) && `SAME(u_slots.posted_q) &&
      `SAME(u_slots.bypass_record_q) && `SAME(u_slots.bypass_packet_q) &&
      `SAME(u_slots.bypass_info_q) && `SAME(u_slots.aborting_q) && `SAME(u_slots.offered_q) &&
      `SAME(u_slots.offered_aborted_q) && `SAME(u_slots.taken_bypass_q) &&
      `SAME(u_slots.taken_slot_q) && `SAME(u_slots.zero_count_q) &&
      `SAME(u_slots.gen_slot[0].u_token.error_q) && `SAME(u_slots.gen_slot[0].u_token.route_q);

  assign same_key = `SAME(u_key.packet_last_q) && `SAME(u_key.key_last_q) &&
      `SAME(u_key.prefer_queue_q) && `SAME(u_key.from_queue_q) && `SAME(u_key.key_active_q) &&
      `SAME(u_key.key_core_q) && `SAME(u_key.key_slot_q) && `SAME(u_key.key_info_q) &&
      `SAME(u_key.key_field_q) && `SAME(u_key.key_word_q) && `SAME(u_key.key_left_q) &&
      `SAME(u_key.key_pend_q) && `SAME(u_key.key_pend_last_q) && `SAME(u_key.key_pend_bank_q) &&
      `SAME(u_key.key_expired_q) &&
      `SAME_FIFO(u_key.u_status_queue) && `SAME_FIFO(u_key.u_key_words);

  assign same_reorder = `SAME(u_reorder.expected_q) && `SAME(u_reorder.present_q) &&
      `SAME(u_reorder.last_read_q) && `SAME(u_reorder.rd_pending_q) &&
      `SAME(u_reorder.rd_ctx_q) && `SAME(u_reorder.rd_seq_q) &&
      `SAME(u_reorder.u_store.read_data_q) && `SAME_FIFO(u_reorder.u_post);

  assign same_irq = `SAME(u_irq.pending_q) && `SAME(u_irq.timer_q) && `SAME(u_irq.event_q);

  assign same_writer = `SAME(u_writer.write_last_q) && `SAME(u_writer.prefer_record_q) &&
      `SAME(u_writer.wr_req_valid_q) && `SAME(u_writer.wr_req_q) && `SAME(u_writer.tag_q) &&
      `SAME(u_writer.field_q) && `SAME(u_writer.beat_q) && `SAME(u_writer.field_base_q) &&
      `SAME(u_writer.pending_q) && `SAME(u_writer.pending_record_q) &&
      `SAME(u_writer.pending_core_q) && `SAME(u_writer.pending_data_q) &&
      `SAME(u_writer.issue_q.entry) && `SAME(u_writer.issue_q.route.is_record) &&
      `SAME(u_writer.issue_q.route.core) && `SAME(u_writer.issue_q.route.field_beats) &&
      `SAME(u_writer.issue_q.route.three) &&
      (u_original.u_writer.issue_q.route.is_record || `SAME(u_writer.issue_q.route.slot)) &&
      (u_original.u_writer.pending_record_q || `SAME(u_writer.pending_slot_q)) &&
      `SAME_FIFO(u_writer.u_inflight) && `SAME_FIFO(u_writer.u_jobs) &&
      `SAME_FIFO(u_writer.u_data);

  logic [1:0][1:0] same_bank;

  for (genvar k = 0; k < 2; k++) begin : gen_slot
    for (genvar b = 0; b < 2; b++) begin : gen_bank
      always @(*) begin
        same_bank[k][b] = `SAME(u_slots.gen_ram[0].gen_slot[k].gen_bank[b].u_bank.read_data_q);
        for (int i = 0; i < 4; i++) begin
          same_bank[k][b] &= `SAME(u_slots.gen_ram[0].gen_slot[k].gen_bank[b].u_bank.storage_q[i]);
        end
      end
    end
  end

  assign same_ram = &same_bank;

  always @(*) begin
    same_store = 1'b1;
    for (int i = 0; i < 8; i++) same_store &= `SAME(u_reorder.u_store.storage_q[i]);
    for (int i = 0; i < 4; i++) same_store &= `SAME(u_reorder.u_post.storage_q[i]);
  end

  always @(*) begin
    same_fifo_data = 1'b1;
    for (int i = 0; i < 16; i++) same_fifo_data &= `SAME(u_key.u_status_queue.storage_q[i]);
    for (int i = 0; i < 4; i++) same_fifo_data &= `SAME(u_key.u_key_words.storage_q[i]);
    for (int i = 0; i < 8; i++) same_fifo_data &= `SAME(u_writer.u_inflight.storage_q[i]);
    for (int i = 0; i < 4; i++) same_fifo_data &= `SAME(u_writer.u_data.storage_q[i]);
  end

  always @(*) begin
    same_job_slots = 1'b1;
    for (int i = 0; i < 4; i++) begin
      same_job_slots &= `SAME(u_writer.u_jobs.storage_q[i].record) &&
          `SAME(u_writer.u_jobs.storage_q[i].route.is_record) &&
          `SAME(u_writer.u_jobs.storage_q[i].route.core) &&
          `SAME(u_writer.u_jobs.storage_q[i].route.field_beats) &&
          `SAME(u_writer.u_jobs.storage_q[i].route.three) &&
          (u_original.u_writer.u_jobs.storage_q[i].route.is_record ||
           `SAME(u_writer.u_jobs.storage_q[i].route.slot));
    end
  end

  // Core numbers past the build's read undefined bits, which the prover
  // would choose apart in the two copies.
`define CORE_OK(name) (32'(u_original.name) < NUM_CORES)
  logic core_in_range;

  always @(*) begin
    core_in_range = `CORE_OK(nowrite_last_q) && `CORE_OK(u_key.key_last_q) &&
        `CORE_OK(u_key.key_core_q) && `CORE_OK(u_writer.write_last_q) &&
        `CORE_OK(u_writer.pending_core_q) && `CORE_OK(u_writer.issue_q.route.core);
    for (int i = 0; i < 4; i++) begin
      core_in_range &= `CORE_OK(u_writer.u_jobs.storage_q[i].route.core);
    end
  end
`undef CORE_OK

  always @(*) begin
    assert (core_in_range);
    assert (same_top);
    assert (same_slots);
    assert (same_key);
    assert (same_reorder);
    assert (same_irq);
    assert (same_writer);
    assert (same_ram);
    assert (same_store);
    assert (same_fifo_data);
    assert (same_job_slots);
  end
`undef SAME_FIFO
`undef SAME

endmodule
