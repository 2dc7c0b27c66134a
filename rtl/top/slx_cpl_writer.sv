// Result and record writes to the DMA, with their data stream and response order.
`include "slx_assert.svh"

module slx_cpl_writer #(
    parameter int unsigned W = 1024,
    parameter int unsigned NUM_CORES = 2,
    parameter int unsigned NUM_CTX = 8,
    localparam int unsigned FW = 2 * ((W + 2 + 127) / 128),  // words per result field
    localparam int unsigned RA = $clog2(3 * FW),
    localparam int unsigned SlotBeatBits = RA - 1,
    localparam int unsigned CoreIdxBits = (NUM_CORES > 1) ? $clog2(NUM_CORES) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input slx_pkg::slx_ctx_cfg_t [NUM_CTX-1:0] cfg_i,

    // records in order from the reorder storage
    input  logic                    rec_valid_i,
    input  slx_cpl_pkg::cpl_entry_t rec_entry_i,
    output logic                    rec_ready_o,

    // results to write, one slot offered per core
    input logic                    [NUM_CORES-1:0] write_valid_i,
    input logic                    [NUM_CORES-1:0] write_slot_i,
    input slx_cpl_pkg::slot_info_t [NUM_CORES-1:0] write_info_i,

    // slot moves and RAM reads
    output logic                                                    load_result_o,
    output logic [ CoreIdxBits-1:0]                                 write_core_o,
    output logic                                                    release_o,
    output logic [ CoreIdxBits-1:0]                                 release_core_o,
    output logic                                                    release_slot_o,
    output logic                                                    data_read_o,
    output logic [ CoreIdxBits-1:0]                                 data_core_o,
    output logic                                                    data_slot_o,
    output logic [SlotBeatBits-1:0]                                 data_beat_o,
    input  logic [   NUM_CORES-1:0][1:0][slx_axi_pkg::DataBits-1:0] ram_beat_i,

    // DMA write client
    output logic                                                      wr_req_valid_o,
    output slx_axi_pkg::dma_wr_req_t                                  wr_req_o,
    input  logic                                                      wr_req_ready_i,
    output logic                                                      wr_data_valid_o,
    output logic                     [     slx_axi_pkg::DataBits-1:0] wr_data_o,
    input  logic                                                      wr_data_ready_i,
    input  logic                                                      wr_done_valid_i,
    input  logic                     [slx_axi_pkg::ClientTagBits-1:0] wr_done_tag_i,

    // write whose response comes next
    output logic                    inflight_is_record_o,
    output slx_cpl_pkg::cpl_entry_t inflight_entry_o
);

  import slx_pkg::*;
  import slx_axi_pkg::*;
  import slx_cpl_pkg::*;

  // Status outputs of the FIFOs that are not needed stay open.
  /* verilator lint_off PINCONNECTEMPTY */

  localparam int unsigned FieldStride = FW / 2;  // beats from one field to the next
  localparam int unsigned CtxIdxBits = (NUM_CTX > 1) ? $clog2(NUM_CTX) : 1;
  localparam int unsigned InflightDepth = 8;
  localparam int unsigned JobDepth = 4;
  localparam int unsigned DataDepth = 4;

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
    route_t route;
    slx_record_t record;
  } data_job_t;

  typedef struct packed {
    logic is_record;
    logic [ClientTagBits-1:0] tag;
    cpl_entry_t entry;
  } inflight_t;

  // Context numbers above the build's are never issued, so their top bits are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [CtxIdxBits-1:0] ctx_index(input logic [CtxBits-1:0] ctx);
    return (NUM_CTX > 1) ? CtxIdxBits'(ctx) : '0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // IN-FLIGHT WRITES
  inflight_t inflight_head;
  inflight_t inflight_in;
  logic inflight_valid;
  logic inflight_ready;
  logic inflight_push;
  logic [$clog2(InflightDepth + 1)-1:0] inflight_count;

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

  assign inflight_is_record_o = inflight_head.is_record;
  assign inflight_entry_o = inflight_head.entry;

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

  assign rec_cfg = cfg_i[ctx_index(rec_entry_i.ctx)];
  assign rec_slot = rec_entry_i.seq & IndexBits'((32'd1 << rec_cfg.cq_log2) - 1);
  assign rec_addr_low = {1'b0, rec_cfg.cq_base[31:0]} + {13'd0, rec_slot, 4'b0000};
  assign rec_base_high_inc = rec_cfg.cq_base[63:32] + 1'b1;
  assign rec_addr = {
    rec_addr_low[32] ? rec_base_high_inc : rec_cfg.cq_base[63:32], rec_addr_low[31:0]
  };

  always_comb begin
    rec_posted = rec_entry_i;
    rec_posted.record.phase = rec_entry_i.seq[rec_cfg.cq_log2];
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
  // Only the memory fields of the slot are read here.
  /* verilator lint_off UNUSEDSIGNAL */
  slot_info_t write_info;
  /* verilator lint_on UNUSEDSIGNAL */

  slx_rr_pick #(
      .N(NUM_CORES)
  ) u_write_pick (
      .request_i(write_valid_i),
      .last_i   (write_last_q),
      .found_o  (write_found),
      .index_o  (write_core)
  );

  assign write_info = write_info_i[write_core];
  assign wr_take = wr_req_valid_q && wr_req_ready_i;
  assign can_load = (!wr_req_valid_q || wr_req_ready_i) &&
                    (32'(inflight_count) + 32'(wr_req_valid_q) < InflightDepth) &&
                    (32'(job_count) + 32'(wr_req_valid_q) < JobDepth);
  assign load_record = can_load && rec_valid_i && (prefer_record_q || !write_found);
  assign load_result = can_load && write_found && !load_record;
  assign rec_ready_o = load_record;
  assign load_result_o = load_result;
  assign write_core_o = write_core;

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
              slot: write_slot_i[write_core],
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
  logic [DataBits-1:0] data_in;
  logic data_ready;

  assign beat_issue = job_valid && (32'(data_count) + 32'(pending_q) < DataDepth);
  assign ram_read = beat_issue && !job_head.route.is_record;
  assign field_end = (beat_q == job_head.route.field_beats - 1'b1);
  assign job_end = job_head.route.is_record || (field_end && (job_head.route.three ? field_q == 2'd2 :
                                                                          field_q == 2'd0));
  assign job_pop = beat_issue && job_end;
  assign read_beat = field_base_q + SlotBeatBits'(beat_q);

  assign release_o = job_pop && !job_head.route.is_record;
  assign release_core_o = job_head.route.core;
  assign release_slot_o = job_head.route.slot;
  assign data_read_o = ram_read;
  assign data_core_o = job_head.route.core;
  assign data_slot_o = job_head.route.slot;
  assign data_beat_o = read_beat;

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
                                      ram_beat_i[pending_core_q][pending_slot_q];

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

  // ASSERTIONS
  `SLX_ASSERT(ResultHasWrite, !load_result || write_info.write, clk_i, rst_ni)
  `SLX_ASSERT(DoneHasRequest, !wr_done_valid_i || inflight_valid, clk_i, rst_ni)
  `SLX_ASSERT(DoneInOrder, !wr_done_valid_i || wr_done_tag_i == inflight_head.tag, clk_i, rst_ni)
  `SLX_ASSERT(InflightFits, !inflight_push || inflight_ready, clk_i, rst_ni)
  `SLX_ASSERT(JobFits, !wr_take || job_ready, clk_i, rst_ni)
  `SLX_ASSERT(DataFits, !pending_q || data_ready, clk_i, rst_ni)
  `SLX_ASSERT(
      SecretRecordClean,
      !(wr_take && issue_q.route.is_record && issue_q.entry.record.flag_secret) || (issue_q.entry.record.iterations == '0 && cpl_record_status(
      issue_q.entry.record.status, 1'b1) == issue_q.entry.record.status), clk_i, rst_ni)
  `SLX_ASSERT_HANDSHAKE(RequestStable, wr_req_valid_o, wr_req_ready_i, wr_req_o, clk_i, rst_ni)
  `SLX_ASSERT_HANDSHAKE(DataStable, wr_data_valid_o, wr_data_ready_i, wr_data_o, clk_i, rst_ni)

  /* verilator lint_on PINCONNECTEMPTY */

endmodule
