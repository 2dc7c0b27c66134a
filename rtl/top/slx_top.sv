// Engine top level: register port, ring, DMA, staging, cores and completion.
module slx_top
  import slx_pkg::*;
  import slx_axi_pkg::*;
  import slx_core_pkg::*;
#(
    parameter int unsigned W = 1024,
    parameter int unsigned NUM_CORES = 2,
    parameter int unsigned NUM_CTX = 8,
    parameter int unsigned CreditJobs = 4 * NUM_CORES
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic debug_en_i,
    output logic irq_o,

    // REGISTER PORT
    input  logic                                 s_axil_awvalid_i,
    output logic                                 s_axil_awready_o,
    input  logic [slx_axi_pkg::LiteAddrBits-1:0] s_axil_awaddr_i,
    input  logic                                 s_axil_wvalid_i,
    output logic                                 s_axil_wready_o,
    input  logic [slx_axi_pkg::LiteDataBits-1:0] s_axil_wdata_i,
    input  logic [                          3:0] s_axil_wstrb_i,
    output logic                                 s_axil_bvalid_o,
    input  logic                                 s_axil_bready_i,
    output logic [                          1:0] s_axil_bresp_o,
    input  logic                                 s_axil_arvalid_i,
    output logic                                 s_axil_arready_o,
    input  logic [slx_axi_pkg::LiteAddrBits-1:0] s_axil_araddr_i,
    output logic                                 s_axil_rvalid_o,
    input  logic                                 s_axil_rready_i,
    output logic [slx_axi_pkg::LiteDataBits-1:0] s_axil_rdata_o,
    output logic [                          1:0] s_axil_rresp_o,

    // MEMORY PORT
    output logic                             m_axi_awvalid_o,
    input  logic                             m_axi_awready_i,
    output logic [  slx_axi_pkg::IdBits-1:0] m_axi_awid_o,
    output logic [slx_axi_pkg::AddrBits-1:0] m_axi_awaddr_o,
    output logic [                      7:0] m_axi_awlen_o,
    output logic [                      2:0] m_axi_awsize_o,
    output logic [                      1:0] m_axi_awburst_o,
    output logic [                      3:0] m_axi_awcache_o,
    output logic [                      2:0] m_axi_awprot_o,
    output logic                             m_axi_wvalid_o,
    input  logic                             m_axi_wready_i,
    output logic [slx_axi_pkg::DataBits-1:0] m_axi_wdata_o,
    output logic [slx_axi_pkg::StrbBits-1:0] m_axi_wstrb_o,
    output logic                             m_axi_wlast_o,
    input  logic                             m_axi_bvalid_i,
    output logic                             m_axi_bready_o,
    input  logic [  slx_axi_pkg::IdBits-1:0] m_axi_bid_i,
    input  logic [                      1:0] m_axi_bresp_i,
    output logic                             m_axi_arvalid_o,
    input  logic                             m_axi_arready_i,
    output logic [  slx_axi_pkg::IdBits-1:0] m_axi_arid_o,
    output logic [slx_axi_pkg::AddrBits-1:0] m_axi_araddr_o,
    output logic [                      7:0] m_axi_arlen_o,
    output logic [                      2:0] m_axi_arsize_o,
    output logic [                      1:0] m_axi_arburst_o,
    output logic [                      3:0] m_axi_arcache_o,
    output logic [                      2:0] m_axi_arprot_o,
    input  logic                             m_axi_rvalid_i,
    output logic                             m_axi_rready_o,
    input  logic [  slx_axi_pkg::IdBits-1:0] m_axi_rid_i,
    input  logic [slx_axi_pkg::DataBits-1:0] m_axi_rdata_i,
    input  logic [                      1:0] m_axi_rresp_i,
    input  logic                             m_axi_rlast_i,

    // KEY PORT
    output logic        key_req_valid_o,
    input  logic        key_req_ready_i,
    output logic [ 3:0] key_req_id_o,
    output logic [31:0] key_req_handle_o,
    output logic [ 5:0] key_req_words_o,
    input  logic        key_in_valid_i,
    output logic        key_in_ready_o,
    input  logic [ 3:0] key_in_id_i,
    input  logic [63:0] key_in_data_i,
    input  logic        key_in_last_i,
    input  logic        key_in_error_i,
    output logic        key_out_valid_o,
    input  logic        key_out_ready_i,
    output logic [ 3:0] key_out_id_o,
    output logic [63:0] key_out_data_o,
    output logic        key_out_last_o,
    output logic [ 7:0] key_out_status_o
);

  `include "slx_assert.svh"

  localparam int unsigned NumReaders = 1 + NUM_CORES;
  localparam int unsigned FieldWords = 2 * ((W + 2 + 127) / 128);
  localparam int unsigned ResAddrBits = $clog2(3 * FieldWords);

  // RESET AND STRAP
  logic rst_n;
  logic debug_strap;

  slx_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  slx_sync #(
      .Width(1),
      .ResetValue(1'b0)
  ) u_strap_sync (
      .clk_i (clk_i),
      .rst_ni(rst_n),
      .data_i(debug_en_i),
      .data_o(debug_strap)
  );

  // REGISTER PORT
  axil_req_t axil_req;
  axil_rsp_t axil_rsp;

  assign axil_req.aw_valid = s_axil_awvalid_i;
  assign axil_req.aw_addr  = s_axil_awaddr_i;
  assign axil_req.w_valid  = s_axil_wvalid_i;
  assign axil_req.w_data   = s_axil_wdata_i;
  assign axil_req.w_strb   = s_axil_wstrb_i;
  assign axil_req.b_ready  = s_axil_bready_i;
  assign axil_req.ar_valid = s_axil_arvalid_i;
  assign axil_req.ar_addr  = s_axil_araddr_i;
  assign axil_req.r_ready  = s_axil_rready_i;

  assign s_axil_awready_o  = axil_rsp.aw_ready;
  assign s_axil_wready_o   = axil_rsp.w_ready;
  assign s_axil_bvalid_o   = axil_rsp.b_valid;
  assign s_axil_bresp_o    = axil_rsp.b_resp;
  assign s_axil_arready_o  = axil_rsp.ar_ready;
  assign s_axil_rvalid_o   = axil_rsp.r_valid;
  assign s_axil_rdata_o    = axil_rsp.r_data;
  assign s_axil_rresp_o    = axil_rsp.r_resp;

  // MEMORY PORT
  axi_req_t axi_req;
  axi_rsp_t axi_rsp;

  assign m_axi_awvalid_o  = axi_req.aw_valid;
  assign m_axi_awid_o     = axi_req.aw.id;
  assign m_axi_awaddr_o   = axi_req.aw.addr;
  assign m_axi_awlen_o    = axi_req.aw.len;
  assign m_axi_awsize_o   = axi_req.aw.size;
  assign m_axi_awburst_o  = axi_req.aw.burst;
  assign m_axi_awcache_o  = axi_req.aw.cache;
  assign m_axi_awprot_o   = axi_req.aw.prot;
  assign m_axi_wvalid_o   = axi_req.w_valid;
  assign m_axi_wdata_o    = axi_req.w.data;
  assign m_axi_wstrb_o    = axi_req.w.strb;
  assign m_axi_wlast_o    = axi_req.w.last;
  assign m_axi_bready_o   = axi_req.b_ready;
  assign m_axi_arvalid_o  = axi_req.ar_valid;
  assign m_axi_arid_o     = axi_req.ar.id;
  assign m_axi_araddr_o   = axi_req.ar.addr;
  assign m_axi_arlen_o    = axi_req.ar.len;
  assign m_axi_arsize_o   = axi_req.ar.size;
  assign m_axi_arburst_o  = axi_req.ar.burst;
  assign m_axi_arcache_o  = axi_req.ar.cache;
  assign m_axi_arprot_o   = axi_req.ar.prot;
  assign m_axi_rready_o   = axi_req.r_ready;

  assign axi_rsp.aw_ready = m_axi_awready_i;
  assign axi_rsp.w_ready  = m_axi_wready_i;
  assign axi_rsp.b_valid  = m_axi_bvalid_i;
  assign axi_rsp.b.id     = m_axi_bid_i;
  assign axi_rsp.b.resp   = axi_resp_e'(m_axi_bresp_i);
  assign axi_rsp.ar_ready = m_axi_arready_i;
  assign axi_rsp.r_valid  = m_axi_rvalid_i;
  assign axi_rsp.r.id     = m_axi_rid_i;
  assign axi_rsp.r.data   = m_axi_rdata_i;
  assign axi_rsp.r.resp   = axi_resp_e'(m_axi_rresp_i);
  assign axi_rsp.r.last   = m_axi_rlast_i;

  // SHARED WIRES
  slx_ctx_cfg_t    [     NUM_CTX-1:0]                   ctx_cfg;
  slx_ctx_status_t [     NUM_CTX-1:0]                   ctx_status;
  logic            [     NUM_CTX-1:0]                   abort_req;
  logic            [     NUM_CTX-1:0]                   bad_pointer;
  logic            [     NUM_CTX-1:0]                   abort;
  logic            [     NUM_CTX-1:0]                   irq_done;
  logic            [     NUM_CTX-1:0]                   irq_error;
  logic                                                 count_done;
  logic                                                 count_error;
  logic                                                 count_fault;
  logic                                                 count_rerun;
  logic            [             7:0]                   coal_count;
  logic            [            15:0]                   coal_timeout;
  logic            [            31:0]                   key_timeout;
  logic                                                 lock;
  logic                                                 sweep_done;
  logic                                                 ring_clear_done;
  logic                                                 cpl_clear_done;
  logic            [   NUM_CORES-1:0]                   stage_clear_done;
  logic            [   NUM_CORES-1:0]                   core_clear_done;
  logic            [   NUM_CORES-1:0]                   core_busy;
  logic            [   NUM_CORES-1:0]                   core_halted;
  logic            [   NUM_CORES-1:0]                   stage_secret;
  logic            [   NUM_CORES-1:0]                   core_secret;
  logic            [   NUM_CORES-1:0]                   secret_busy;
  logic            [   NUM_CORES-1:0]                   secret_offer;
  logic                                                 key_dropped;
  logic                                                 key_abandoned;
  logic                                                 key_res_drop;
  slx_dbg_req_t    [   NUM_CORES-1:0]                   dbg_req;
  slx_dbg_rsp_t    [   NUM_CORES-1:0]                   dbg_rsp;

  logic            [   NUM_CORES-1:0]                   stage_key_valid;
  logic            [   NUM_CORES-1:0]                   stage_key_slot;
  logic            [   NUM_CORES-1:0][     CtxBits-1:0] stage_key_ctx;
  logic            [   NUM_CORES-1:0][            31:0] stage_key_handle;
  logic            [   NUM_CORES-1:0][KeyWordsBits-1:0] stage_key_words;
  logic            [   NUM_CORES-1:0]                   key_grant;
  logic            [   KeyIdBits-1:0]                   key_grant_id;
  logic            [   NUM_CORES-1:0]                   key_word_valid;
  logic            [   NUM_CORES-1:0]                   key_word_ready;
  logic                                                 key_word_slot;
  logic                                                 key_word_operand;
  logic            [KeyWordsBits-1:0]                   key_word_index;
  logic            [            63:0]                   key_word_data;
  logic                                                 key_word_last;
  logic            [   NUM_CORES-1:0][             1:0] key_fail;

  logic                                                 key_res_valid;
  logic                                                 key_res_ready;
  logic                                                 key_res_id_valid;
  logic            [   KeyIdBits-1:0]                   key_res_id;
  logic            [            63:0]                   key_res_data;
  logic                                                 key_res_last;
  slx_status_e                                          key_res_status;

  logic                                                 notice_valid;
  logic            [             3:0]                   notice_ctx;
  logic                                                 record_error_valid;
  logic            [             3:0]                   record_error_ctx;

  logic                                                 err_valid;
  slx_job_t                                             err_job;
  logic                                                 err_ready;
  logic            [   NUM_CORES-1:0]                   cancel_valid;
  slx_job_t        [   NUM_CORES-1:0]                   cancel_job;
  logic            [   NUM_CORES-1:0]                   cancel_ready;

  logic            [   NUM_CORES-1:0]                   disp_valid;
  slx_job_t                                             disp_job;
  logic            [   NUM_CORES-1:0]                   disp_ready;

  logic            [  NumReaders-1:0]                   rd_req_valid;
  dma_rd_req_t     [  NumReaders-1:0]                   rd_req;
  logic            [  NumReaders-1:0]                   rd_req_ready;
  logic                                                 rd_beat_valid;
  dma_rd_beat_t                                         rd_beat;

  logic                                                 wr_req_valid;
  dma_wr_req_t                                          wr_req;
  logic                                                 wr_req_ready;
  logic                                                 wr_data_valid;
  logic            [           127:0]                   wr_data;
  logic                                                 wr_data_ready;
  logic                                                 wr_done_valid;
  dma_wr_done_t                                         wr_done;

  logic            [   NUM_CORES-1:0]                   res_slot_ready;
  logic            [   NUM_CORES-1:0]                   res_wr_valid;
  logic            [   NUM_CORES-1:0][ ResAddrBits-1:0] res_wr_addr;
  logic            [   NUM_CORES-1:0][            63:0] res_wr_data;
  logic            [   NUM_CORES-1:0]                   res_done_valid;
  slx_result_t     [   NUM_CORES-1:0]                   res_done;
  logic            [   NUM_CORES-1:0]                   res_done_ready;

  assign ring_clear_done = 1'b1;
  assign secret_busy = stage_secret | core_secret;
  assign secret_offer = disp_job.secret ? disp_valid : '0;
  assign sweep_done = ring_clear_done & cpl_clear_done & (&stage_clear_done) & (&core_clear_done);

  // REGISTERS
  slx_regs #(
      .W(W),
      .NUM_CORES(NUM_CORES),
      .NUM_CTX(NUM_CTX),
      .CreditJobs(CreditJobs)
  ) u_regs (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .axil_req_i     (axil_req),
      .axil_rsp_o     (axil_rsp),
      .cfg_o          (ctx_cfg),
      .status_i       (ctx_status),
      .abort_o        (abort_req),
      .bad_pointer_o  (bad_pointer),
      .irq_done_i     (irq_done),
      .irq_error_i    (irq_error),
      .count_done_i   (count_done),
      .count_error_i  (count_error),
      .count_fault_i  (count_fault),
      .count_rerun_i  (count_rerun),
      .core_busy_i    (core_busy),
      .sweep_done_i   (sweep_done),
      .debug_en_i     (debug_strap),
      .key_dropped_i  (key_dropped),
      .key_abandoned_i(key_abandoned),
      .core_secret_i  (secret_busy),
      .secret_offer_i (secret_offer),
      .dbg_req_o      (dbg_req),
      .dbg_rsp_i      (dbg_rsp),
      .core_halted_o  (core_halted),
      .coal_count_o   (coal_count),
      .coal_timeout_o (coal_timeout),
      .key_timeout_o  (key_timeout),
      .lock_o         (lock),
      .irq_o          (irq_o)
  );

  // RING
  slx_ring #(
      .W(W),
      .NUM_CORES(NUM_CORES),
      .NUM_CTX(NUM_CTX),
      .CreditJobs(CreditJobs)
  ) u_ring (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .cfg_i               (ctx_cfg),
      .status_o            (ctx_status),
      .abort_req_i         (abort_req),
      .bad_pointer_i       (bad_pointer),
      .sweep_done_i        (sweep_done),
      .abort_o             (abort),
      .rd_req_valid_o      (rd_req_valid[0]),
      .rd_req_o            (rd_req[0]),
      .rd_req_ready_i      (rd_req_ready[0]),
      .rd_beat_valid_i     (rd_beat_valid),
      .rd_beat_i           (rd_beat),
      .disp_valid_o        (disp_valid),
      .disp_job_o          (disp_job),
      .disp_ready_i        (disp_ready),
      .core_halted_i       (core_halted),
      .cancel_valid_i      (cancel_valid),
      .cancel_job_i        (cancel_job),
      .cancel_ready_o      (cancel_ready),
      .err_valid_o         (err_valid),
      .err_job_o           (err_job),
      .err_ready_i         (err_ready),
      .notice_valid_i      (notice_valid),
      .notice_ctx_i        (notice_ctx),
      .record_error_valid_i(record_error_valid),
      .record_error_ctx_i  (record_error_ctx)
  );

  // DMA
  slx_dma #(
      .NUM_CORES(NUM_CORES)
  ) u_dma (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .axi_req_o      (axi_req),
      .axi_rsp_i      (axi_rsp),
      .rd_req_valid_i (rd_req_valid),
      .rd_req_i       (rd_req),
      .rd_req_ready_o (rd_req_ready),
      .rd_beat_valid_o(rd_beat_valid),
      .rd_beat_o      (rd_beat),
      .wr_req_valid_i (wr_req_valid),
      .wr_req_i       (wr_req),
      .wr_req_ready_o (wr_req_ready),
      .wr_data_valid_i(wr_data_valid),
      .wr_data_i      (wr_data),
      .wr_data_ready_o(wr_data_ready),
      .wr_done_valid_o(wr_done_valid),
      .wr_done_o      (wr_done)
  );

  // CORES AND STAGING
  for (genvar core = 0; core < NUM_CORES; core++) begin : g_core
    logic job_valid;
    slx_staged_t job;
    logic job_take;
    logic word_start;
    logic word_valid;
    logic [63:0] word_a;
    logic [63:0] word_b;
    logic word_last;
    logic release_slot;

    slx_stage #(
        .W(W),
        .NUM_CTX(NUM_CTX),
        .ClientId(1 + core)
    ) u_stage (
        .clk_i             (clk_i),
        .rst_ni            (rst_n),
        .clear_done_o      (stage_clear_done[core]),
        .secret_o          (stage_secret[core]),
        .disp_valid_i      (disp_valid[core]),
        .disp_job_i        (disp_job),
        .disp_ready_o      (disp_ready[core]),
        .abort_i           (abort),
        .cancel_valid_o    (cancel_valid[core]),
        .cancel_job_o      (cancel_job[core]),
        .cancel_ready_i    (cancel_ready[core]),
        .key_req_valid_o   (stage_key_valid[core]),
        .key_req_slot_o    (stage_key_slot[core]),
        .key_req_ctx_o     (stage_key_ctx[core]),
        .key_req_handle_o  (stage_key_handle[core]),
        .key_req_words_o   (stage_key_words[core]),
        .key_grant_i       (key_grant[core]),
        .key_grant_id_i    (key_grant_id),
        .key_word_valid_i  (key_word_valid[core]),
        .key_word_ready_o  (key_word_ready[core]),
        .key_word_slot_i   (key_word_slot),
        .key_word_operand_i(key_word_operand),
        .key_word_index_i  (key_word_index),
        .key_word_data_i   (key_word_data),
        .key_word_last_i   (key_word_last),
        .key_fail_i        (key_fail[core]),
        .rd_req_valid_o    (rd_req_valid[1+core]),
        .rd_req_o          (rd_req[1+core]),
        .rd_req_ready_i    (rd_req_ready[1+core]),
        .rd_beat_valid_i   (rd_beat_valid),
        .rd_beat_i         (rd_beat),
        .job_valid_o       (job_valid),
        .job_o             (job),
        .job_take_i        (job_take),
        .word_start_i      (word_start),
        .word_valid_o      (word_valid),
        .word_a_o          (word_a),
        .word_b_o          (word_b),
        .word_last_o       (word_last),
        .release_i         (release_slot)
    );

    slx_core #(
        .W(W),
        .NUM_CTX(NUM_CTX)
    ) u_core (
        .clk_i           (clk_i),
        .rst_ni          (rst_n),
        .clear_done_o    (core_clear_done[core]),
        .busy_o          (core_busy[core]),
        .secret_o        (core_secret[core]),
        .abort_i         (abort),
        .job_valid_i     (job_valid),
        .job_i           (job),
        .job_take_o      (job_take),
        .word_start_o    (word_start),
        .word_valid_i    (word_valid),
        .word_a_i        (word_a),
        .word_b_i        (word_b),
        .word_last_i     (word_last),
        .release_o       (release_slot),
        .res_slot_ready_i(res_slot_ready[core]),
        .res_wr_valid_o  (res_wr_valid[core]),
        .res_wr_addr_o   (res_wr_addr[core]),
        .res_wr_data_o   (res_wr_data[core]),
        .res_done_valid_o(res_done_valid[core]),
        .res_done_o      (res_done[core]),
        .res_done_ready_i(res_done_ready[core]),
        .dbg_req_i       (dbg_req[core]),
        .dbg_rsp_o       (dbg_rsp[core])
    );
  end

  // COMPLETION
  slx_cpl #(
      .W(W),
      .NUM_CORES(NUM_CORES),
      .NUM_CTX(NUM_CTX),
      .CreditJobs(CreditJobs)
  ) u_cpl (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .clear_done_o        (cpl_clear_done),
      .cfg_i               (ctx_cfg),
      .abort_i             (abort),
      .res_slot_ready_o    (res_slot_ready),
      .res_wr_valid_i      (res_wr_valid),
      .res_wr_addr_i       (res_wr_addr),
      .res_wr_data_i       (res_wr_data),
      .res_done_valid_i    (res_done_valid),
      .res_done_i          (res_done),
      .res_done_ready_o    (res_done_ready),
      .key_valid_o         (key_res_valid),
      .key_ready_i         (key_res_ready),
      .key_id_valid_o      (key_res_id_valid),
      .key_id_o            (key_res_id),
      .key_data_o          (key_res_data),
      .key_last_o          (key_res_last),
      .key_status_o        (key_res_status),
      .key_drop_i          (key_res_drop),
      .err_valid_i         (err_valid),
      .err_job_i           (err_job),
      .err_ready_o         (err_ready),
      .wr_req_valid_o      (wr_req_valid),
      .wr_req_o            (wr_req),
      .wr_req_ready_i      (wr_req_ready),
      .wr_data_valid_o     (wr_data_valid),
      .wr_data_o           (wr_data),
      .wr_data_ready_i     (wr_data_ready),
      .wr_done_valid_i     (wr_done_valid),
      .wr_done_i           (wr_done),
      .notice_valid_o      (notice_valid),
      .notice_ctx_o        (notice_ctx),
      .record_error_valid_o(record_error_valid),
      .record_error_ctx_o  (record_error_ctx),
      .irq_done_o          (irq_done),
      .irq_error_o         (irq_error),
      .count_done_o        (count_done),
      .count_error_o       (count_error),
      .count_fault_o       (count_fault),
      .count_rerun_o       (count_rerun),
      .coal_count_i        (coal_count),
      .coal_timeout_i      (coal_timeout)
  );

  // KEY UNIT
  slx_key #(
      .NUM_CORES(NUM_CORES),
      .NUM_CTX  (NUM_CTX)
  ) u_key (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .abort_i           (abort),
      .key_timeout_i     (key_timeout),
      .dropped_o         (key_dropped),
      .abandoned_o       (key_abandoned),
      .stage_req_valid_i (stage_key_valid),
      .stage_req_slot_i  (stage_key_slot),
      .stage_req_ctx_i   (stage_key_ctx),
      .stage_req_handle_i(stage_key_handle),
      .stage_req_words_i (stage_key_words),
      .stage_grant_o     (key_grant),
      .stage_grant_id_o  (key_grant_id),
      .word_valid_o      (key_word_valid),
      .word_ready_i      (key_word_ready),
      .word_slot_o       (key_word_slot),
      .word_operand_o    (key_word_operand),
      .word_index_o      (key_word_index),
      .word_data_o       (key_word_data),
      .word_last_o       (key_word_last),
      .fail_o            (key_fail),
      .res_valid_i       (key_res_valid),
      .res_ready_o       (key_res_ready),
      .res_key_valid_i   (key_res_id_valid),
      .res_id_i          (key_res_id),
      .res_data_i        (key_res_data),
      .res_last_i        (key_res_last),
      .res_status_i      (key_res_status),
      .res_drop_o        (key_res_drop),
      .key_req_valid_o   (key_req_valid_o),
      .key_req_ready_i   (key_req_ready_i),
      .key_req_id_o      (key_req_id_o),
      .key_req_handle_o  (key_req_handle_o),
      .key_req_words_o   (key_req_words_o),
      .key_in_valid_i    (key_in_valid_i),
      .key_in_ready_o    (key_in_ready_o),
      .key_in_id_i       (key_in_id_i),
      .key_in_data_i     (key_in_data_i),
      .key_in_last_i     (key_in_last_i),
      .key_in_error_i    (key_in_error_i),
      .key_out_valid_o   (key_out_valid_o),
      .key_out_ready_i   (key_out_ready_i),
      .key_out_id_o      (key_out_id_o),
      .key_out_data_o    (key_out_data_o),
      .key_out_last_o    (key_out_last_o),
      .key_out_status_o  (key_out_status_o)
  );

  // UNUSED
  // The lock is read inside slx_regs only.
  logic unused_lock;
  assign unused_lock = lock;

  // PARAMETER CHECKS
  if (W < 64 || W > WidthMax || (W % 64) != 0) begin : g_bad_width
    $error("W must be a multiple of 64 from 64 to 2048");
  end
  if (NUM_CORES < 1 || NUM_CORES > CoresMax) begin : g_bad_cores
    $error("NUM_CORES must be 1 to 4");
  end
  if (NUM_CTX < 1 || NUM_CTX > CtxMax) begin : g_bad_ctx
    $error("NUM_CTX must be 1 to 16");
  end

  `SLX_ASSERT_KNOWN(KeyReqValidKnown, key_req_valid_o, clk_i, rst_n)
  `SLX_ASSERT_KNOWN(KeyOutValidKnown, key_out_valid_o, clk_i, rst_n)

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_halt_checks
    `SLX_ASSERT(SecretNotStagedHalted,
                disp_valid[core] && disp_ready[core] && disp_job.secret |-> !dbg_req[core].halt,
                clk_i, rst_n)
  end

endmodule
