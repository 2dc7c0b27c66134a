// Stand-in cores and ring around slx_cpl, with slx_dma and the AXI memory model.
module tb_slx_cpl;

  import slx_pkg::*;
  import slx_axi_pkg::*;
  import tb_util_pkg::*;

  parameter int unsigned W = 256;
  parameter int unsigned NUM_CORES = 3;
  parameter int unsigned NUM_CTX = 4;
  localparam int unsigned CreditJobs = 4 * NUM_CORES;
  localparam int unsigned FW = 2 * ((W + 2 + 127) / 128);
  localparam int unsigned RA = $clog2(3 * FW);
  localparam longint unsigned ResultBase = 64'h0000_0010_0000_0000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  // The reset falls after time zero, so the asynchronous resets see an edge.
  initial #1 rst_n = 1'b0;

  always #5 clk = !clk;

  // DUT AND PARTNERS
  slx_ctx_cfg_t [NUM_CTX-1:0] cfg;
  logic clear_done;
  logic [NUM_CORES-1:0] res_slot_ready;
  logic [NUM_CORES-1:0] res_wr_valid;
  logic [NUM_CORES-1:0][RA-1:0] res_wr_addr;
  logic [NUM_CORES-1:0][63:0] res_wr_data;
  logic [NUM_CORES-1:0] res_done_valid;
  slx_result_t [NUM_CORES-1:0] res_done;
  logic [NUM_CORES-1:0] res_done_ready;
  logic err_valid;
  slx_job_t err_job;
  logic err_ready;
  logic wr_req_valid;
  dma_wr_req_t wr_req;
  logic wr_req_ready;
  logic wr_data_valid;
  logic [DataBits-1:0] wr_data;
  logic wr_data_ready;
  logic wr_done_valid;
  dma_wr_done_t wr_done;
  logic notice_valid;
  logic [CtxBits-1:0] notice_ctx;
  logic record_error_valid;
  logic [CtxBits-1:0] record_error_ctx;
  logic [NUM_CTX-1:0] irq_done;
  logic [NUM_CTX-1:0] irq_error;
  logic count_done;
  logic count_error;
  logic count_fault;
  logic count_rerun;
  logic key_valid;
  logic key_ready;
  logic key_take;  // the key manager takes the word
  logic key_cut;  // the word is discarded after its deadline
  logic key_drop;
  logic key_id_valid;
  logic [KeyIdBits-1:0] key_id;
  logic [63:0] key_data;
  logic key_last;
  slx_status_e key_status;
  logic [7:0] coal_count;
  logic [15:0] coal_timeout;
  axi_req_t axi_req;
  axi_rsp_t axi_rsp;
  logic [NUM_CTX-1:0] abort;

  slx_cpl #(
      .W        (W),
      .NUM_CORES(NUM_CORES),
      .NUM_CTX  (NUM_CTX)
  ) u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .clear_done_o        (clear_done),
      .cfg_i               (cfg),
      .abort_i             (abort),
      .res_slot_ready_o    (res_slot_ready),
      .res_wr_valid_i      (res_wr_valid),
      .res_wr_addr_i       (res_wr_addr),
      .res_wr_data_i       (res_wr_data),
      .res_done_valid_i    (res_done_valid),
      .res_done_i          (res_done),
      .res_done_ready_o    (res_done_ready),
      .key_valid_o         (key_valid),
      .key_ready_i         (key_ready),
      .key_id_valid_o      (key_id_valid),
      .key_id_o            (key_id),
      .key_data_o          (key_data),
      .key_last_o          (key_last),
      .key_status_o        (key_status),
      .key_drop_i          (key_drop),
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

  slx_dma #(
      .NUM_CORES(NUM_CORES)
  ) u_dma (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .axi_req_o      (axi_req),
      .axi_rsp_i      (axi_rsp),
      .rd_req_valid_i ('0),
      .rd_req_i       ('0),
      .rd_req_ready_o (),
      .rd_beat_valid_o(),
      .rd_beat_o      (),
      .wr_req_valid_i (wr_req_valid),
      .wr_req_i       (wr_req),
      .wr_req_ready_o (wr_req_ready),
      .wr_data_valid_i(wr_data_valid),
      .wr_data_i      (wr_data),
      .wr_data_ready_o(wr_data_ready),
      .wr_done_valid_o(wr_done_valid),
      .wr_done_o      (wr_done)
  );

  tb_axi_mem u_mem (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_i (axi_req),
      .rsp_o (axi_rsp)
  );

  // JOBS
  typedef struct {
    slx_job_t job;
    bit error_path;
    slx_status_e status;  // final status from the core
    bit write_data;
    bit rerun;
    logic [IterBits-1:0] iterations;
    logic [63:0] words[3][$];
    bit write_fails;  // an error response is injected in the result area
    bit upset;  // the token reaches slx_cpl with one bit flipped
    int unsigned upset_field;  // 0 ctx, 1 seq, 2 secret, 3 key ID, else any bit
    int unsigned upset_bit;
    bit early;  // ended at dispatch, offered without waiting for a slot
    bit key_cut;  // a word of its key packet was discarded
    bit done;
  } job_info_t;

  job_info_t jobs[$];
  int unsigned job_of[NUM_CTX][longint unsigned];  // by sequence number

  // RING MODEL
  logic [IndexBits-1:0] reserved[NUM_CTX];
  logic [IndexBits-1:0] expect_seq[NUM_CTX];
  int unsigned open_jobs[NUM_CTX];
  int unsigned sq_counter[NUM_CTX];
  longint unsigned result_cursor = ResultBase;
  int unsigned jobs_left = 0;
  int unsigned jobs_done = 0;
  bit gen_on = 0;
  bit stall_phase = 0;  // key port stalled, every context aborting
  bit directed = 0;  // no aborts, cores start at once
  bit key_hold = 0;  // key port stalled
  bit back_to_back = 0;  // an early result follows the last one without a gap
  bit cut_phase = 0;  // no aborts, short and changing key deadlines
  logic [NUM_CTX-1:0] forced_abort = '0;  // aborts of the directed cases

  function automatic int unsigned ring_size(input int unsigned c);
    return 1 << cfg[c].cq_log2;
  endfunction

  function automatic int unsigned credit(input int unsigned c);
    return (ring_size(c) < CreditJobs) ? ring_size(c) : CreditJobs;
  endfunction

  function automatic int unsigned field_bytes(input int unsigned w);
    return 16 * ((w + 2 + 127) / 128);
  endfunction

  function automatic int unsigned result_bytes(input job_info_t j);
    return (j.job.opcode == OP_INV ? 1 : 3) * field_bytes(32'(j.job.width));
  endfunction

  function automatic bit result_written(input job_info_t j);
    return j.write_data && !j.job.secret && !j.error_path && !j.upset;
  endfunction

  // The token as the stand-in core offers it. The parity and the route on
  // the port stay those of the job, as the core took them from staging.
  function automatic slx_job_t sent_token(input job_info_t j);
    slx_job_t token;
    logic [$bits(slx_job_t)-1:0] bits;
    token = j.job;
    if (j.upset) begin
      case (j.upset_field)
        0: token.ctx[j.upset_bit%CtxBits] = !token.ctx[j.upset_bit%CtxBits];
        1: token.seq[j.upset_bit%IndexBits] = !token.seq[j.upset_bit%IndexBits];
        2: token.secret = !token.secret;
        3: token.key_id[j.upset_bit%KeyIdBits] = !token.key_id[j.upset_bit%KeyIdBits];
        default: begin
          bits = token;
          bits[j.upset_bit%$bits(slx_job_t)] = !bits[j.upset_bit%$bits(slx_job_t)];
          token = slx_job_t'(bits);
        end
      endcase
    end
    return token;
  endfunction

  int unsigned core_queue[NUM_CORES][$];
  bit key_busy[KeyIds];
  int unsigned key_job[KeyIds];
  int unsigned key_count[KeyIds];
  int unsigned key_packets = 0;
  int unsigned cancel_keys = 0;  // cancelled staged jobs with a key ID
  int unsigned cancel_packets = 0;
  int unsigned err_queue[$];

  function automatic void new_job(input int unsigned c);
    job_info_t   j;
    int unsigned pick;
    int unsigned bytes;
    j.job = '0;
    j.job.ctx = CtxBits'(c);
    j.job.seq = reserved[c];
    j.job.sq_index = IndexBits'(sq_counter[c]);
    j.job.opcode = chance(50) ? OP_XGCD : OP_INV;
    j.job.ct = chance(30);
    j.job.secret = chance(12);
    j.job.irq = chance(8);
    j.job.width = WidthBits'(range(64, W));
    j.job.tag = rand64();
    j.job.status = ST_DONE;
    j.error_path = chance(25);
    j.rerun = 1'b0;
    j.iterations = '0;
    j.write_fails = 0;
    j.upset = 0;
    j.upset_field = 0;
    j.upset_bit = 0;
    j.early = 0;
    j.key_cut = 0;
    j.done = 0;
    if (j.error_path) begin
      pick = range(0, 5);
      j.job.status = (pick == 0) ? ST_BAD_OPCODE : (pick == 1) ? ST_BAD_WIDTH :
                     (pick == 2) ? ST_BAD_BUFFER : (pick == 3) ? ST_RESERVED_SET :
                     (pick == 4) ? ST_DESC_ERROR : ST_ABORTED;
      j.status = j.job.status;
      j.write_data = 0;
      if (j.status == ST_ABORTED && chance(40)) j.job.secret = 1'b1;
    end else begin
      pick = range(0, 19);
      j.status = (pick < 12) ? ST_DONE : (pick < 14) ? ST_NOT_INVERTIBLE :
                 (pick < 15) ? ST_ZERO_OPERAND : (pick < 16) ? ST_RANGE_ERROR :
                 (pick < 17) ? ST_FAULT : (pick < 18) ? ST_ABORTED : ST_KEY_ERROR;
      j.write_data = (j.status == ST_DONE || j.status == ST_NOT_INVERTIBLE ||
                      (j.job.ct && (j.status == ST_ZERO_OPERAND || j.status == ST_RANGE_ERROR)));
      j.rerun = chance(10);
      j.iterations = IterBits'(rand64());
      j.upset = chance(4) && !cut_phase;
      j.upset_field = range(0, 7);
      j.upset_bit = range(0, $bits(slx_job_t) - 1);
      for (int unsigned f = 0; f < 3; f++) begin
        for (int unsigned i = 0; i < field_bytes(32'(j.job.width)) / 8; i++) begin
          j.words[f].push_back(rand64());
        end
      end
    end

    // a fresh result area, sometimes just before a page end
    bytes = result_bytes(j);
    result_cursor += 16 * longint'(range(0, 4));
    if (chance(30)) result_cursor = ((result_cursor >> 12) + 2) * 4096 - 16 * longint'(range(1, 8));
    j.job.res_addr = result_cursor;
    result_cursor += longint'(bytes);
    if (result_written(j) && chance(6)) begin
      j.write_fails = 1;
      u_mem.error_map[(j.job.res_addr>>4)+longint'(range(0, bytes/16-1))] = chance(50) ?
          RESP_SLVERR : RESP_DECERR;
    end

    // A secret job on the core path takes a free key ID, or runs as an open
    // one. An ABORTED secret job on the error path was cancelled from staging,
    // with or without a granted key request.
    if (j.job.secret && (!j.error_path || (j.status == ST_ABORTED && chance(70)))) begin
      if (!take_key(j)) begin
        j.job.secret = j.error_path;
      end else if (stall_phase) begin
        j.status = ST_ABORTED;
        j.write_data = 0;
      end
    end

    if (j.error_path) file_job(j, 0);
    else file_job(j, range(0, NUM_CORES - 1));
  endfunction

  // lowest free key ID, for the job filed next
  function automatic bit take_key(ref job_info_t j);
    for (int i = 0; i < KeyIds; i++) begin
      if (!key_busy[i]) begin
        key_busy[i] = 1;
        key_job[i] = jobs.size();
        key_count[i] = 0;
        j.job.key_valid = 1'b1;
        j.job.key_id = KeyIdBits'(i);
        if (j.error_path) cancel_keys++;
        return 1;
      end
    end
    return 0;
  endfunction

  function automatic void file_job(input job_info_t j, input int unsigned core);
    int unsigned c;
    c = 32'(j.job.ctx);
    jobs.push_back(j);
    job_of[c][longint'(reserved[c])] = jobs.size() - 1;
    reserved[c] = (reserved[c] + 1'b1) & IndexBits'(2 * ring_size(c) - 1);
    sq_counter[c]++;
    open_jobs[c]++;
    if (j.error_path) err_queue.push_back(jobs.size() - 1);
    else core_queue[core].push_back(jobs.size() - 1);
  endfunction

  // A directed job of context c with fixed fields. A status other than DONE
  // on the core path ends at dispatch, as a core does with an operand error.
  function automatic job_info_t directed_job(input int unsigned c, input slx_status_e status,
                                             input bit secret, input bit error_path);
    job_info_t j;
    j.job = '0;
    j.job.ctx = CtxBits'(c);
    j.job.seq = reserved[c];
    j.job.sq_index = IndexBits'(sq_counter[c]);
    j.job.opcode = OP_INV;
    j.job.secret = secret;
    j.job.width = WidthBits'(W);
    j.job.tag = rand64();
    j.job.status = error_path ? status : ST_DONE;
    j.job.res_addr = result_cursor;
    j.error_path = error_path;
    j.status = status;
    j.write_data = !error_path && status == ST_DONE;
    j.rerun = 0;
    j.iterations = '0;
    j.write_fails = 0;
    j.upset = 0;
    j.upset_field = 0;
    j.upset_bit = 0;
    j.early = !error_path && status != ST_DONE;
    j.key_cut = 0;
    j.done = 0;
    if (j.write_data) begin
      for (int unsigned i = 0; i < field_bytes(W) / 8; i++) j.words[0].push_back(rand64());
    end
    result_cursor += longint'(result_bytes(j));
    if (secret) check(take_key(j), "no free key ID for a directed job");
    return j;
  endfunction

  // context with credit left, searched from start, or -1
  function automatic int open_context(input int unsigned start);
    for (int unsigned i = 0; i < NUM_CTX; i++) begin
      int unsigned c;
      c = (start + i) % NUM_CTX;
      if (open_jobs[c] < credit(c)) return int'(c);
    end
    return -1;
  endfunction

  always @(posedge clk) begin
    if (rst_n && gen_on && jobs_left > 0 && chance(40)) begin
      int unsigned c;
      c = range(0, NUM_CTX - 1);
      if (cfg[c].enable && open_jobs[c] < credit(c)) begin
        new_job(c);
        jobs_left--;
      end
    end
  end

  // ERROR PATH
  always @(posedge clk) begin
    if (!rst_n) begin
      err_valid <= 1'b0;
    end else begin
      if (err_valid && err_ready) void'(err_queue.pop_front());
      if (err_valid && !err_ready) begin
        // hold
      end else if (err_queue.size() > 0 && chance(70)) begin
        err_valid <= 1'b1;
        err_job   <= jobs[err_queue[0]].job;
      end else begin
        err_valid <= 1'b0;
      end
    end
  end

  // STAND-IN CORES
  typedef enum {
    CORE_IDLE,
    CORE_RUN,
    CORE_SLOT,
    CORE_WRITE,
    CORE_DONE
  } core_state_e;

  core_state_e core_state[NUM_CORES];
  int unsigned core_job  [NUM_CORES];
  int unsigned core_wait [NUM_CORES];
  int unsigned core_field[NUM_CORES];
  int unsigned core_word [NUM_CORES];

  function automatic slx_result_t offered_result(input job_info_t j);
    return '{
        job: sent_token(j),
        job_parity: ^j.job,
        route: slx_route(j.job),
        status: j.status,
        rerun: j.rerun,
        write_data: j.write_data,
        iterations: j.iterations
    };
  endfunction

  function automatic bit starts_early(input int unsigned k);
    return core_queue[k].size() > 0 &&
        (jobs[core_queue[k][0]].status == ST_ABORTED || jobs[core_queue[k][0]].early);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      res_wr_valid   <= '0;
      res_done_valid <= '0;
      for (int unsigned k = 0; k < NUM_CORES; k++) core_state[k] = CORE_IDLE;
    end else begin
      for (int unsigned k = 0; k < NUM_CORES; k++) begin
        res_wr_valid[k] <= 1'b0;
        case (core_state[k])
          CORE_IDLE: begin
            if (core_queue[k].size() > 0) begin
              core_job[k]   = core_queue[k].pop_front();
              core_wait[k]  = directed ? 0 : chance(30) ? range(0, 3) : range(5, 300);
              core_state[k] = CORE_RUN;
            end
          end
          // An aborted job, or one ended at dispatch, hands over its status
          // without waiting for a slot.
          CORE_RUN: begin
            if (core_wait[k] > 0) core_wait[k]--;
            else if (jobs[core_job[k]].status == ST_ABORTED || jobs[core_job[k]].early)
              core_state[k] = CORE_DONE;
            else core_state[k] = CORE_SLOT;
          end
          CORE_SLOT: begin
            if (res_slot_ready[k]) begin
              core_field[k] = 0;
              core_word[k]  = 0;
              core_state[k] = jobs[core_job[k]].write_data ? CORE_WRITE : CORE_DONE;
            end
          end
          CORE_WRITE: begin
            if (!chance(20)) begin
              job_info_t j;
              j = jobs[core_job[k]];
              res_wr_valid[k] <= 1'b1;
              res_wr_addr[k]  <= RA'(core_field[k] * FW + core_word[k]);
              res_wr_data[k]  <= j.words[core_field[k]][core_word[k]];
              core_word[k]++;
              if (core_word[k] == j.words[core_field[k]].size()) begin
                core_word[k] = 0;
                core_field[k]++;
                if (core_field[k] == ((j.job.opcode == OP_INV) ? 1 : 3)) core_state[k] = CORE_DONE;
              end
            end
          end
          default: begin
            if (res_done_valid[k] && res_done_ready[k] && back_to_back && starts_early(k)) begin
              core_job[k] = core_queue[k].pop_front();
              res_done[k] <= offered_result(jobs[core_job[k]]);
            end else if (res_done_valid[k] && res_done_ready[k]) begin
              res_done_valid[k] <= 1'b0;
              core_state[k] = CORE_IDLE;
            end else if (!res_done_valid[k]) begin
              res_done_valid[k] <= 1'b1;
              res_done[k] <= offered_result(jobs[core_job[k]]);
            end
          end
        endcase
      end
    end
  end

  // ABORTING CONTEXTS
  // Only the timing of records changes while a context aborts, so contexts
  // enter and leave it at random. Some aborts last one cycle, which leaves
  // the registered flag of a slot set for a cycle after abort_i fell.
  int unsigned early_posts = 0;
  int unsigned late_posts = 0;  // early, in the cycle after the abort fell
  int unsigned bypassed = 0;
  logic [NUM_CTX-1:0] abort_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      abort <= '0;
      abort_last <= '0;
    end else begin
      abort_last <= abort;
      if (stall_phase) begin
        abort <= '1;
      end else if (directed || cut_phase) begin
        if (late_abort && key_packet_q && key_cycle + 1 == key_deadline_q) begin
          forced_abort[late_abort_ctx] = 1'b1;
          late_abort = 0;
        end
        abort <= forced_abort;
      end else begin
        for (int unsigned c = 0; c < NUM_CTX; c++) begin
          if (abort[c] && !abort_last[c] && chance(25)) abort[c] <= 1'b0;
          else if (chance(1)) abort[c] <= !abort[c];
        end
      end
      if (u_dut.nowrite_take && u_dut.u_slots.post_early[u_dut.nowrite_core]) begin
        early_posts++;
        if (!abort[u_dut.post_entry[u_dut.nowrite_core].ctx]) late_posts++;
      end
      bypassed += $countones(u_dut.u_slots.bypass_take);
    end
  end

  // WATCHED RECORD
  // Takes of one record on the path without a result write, and the first
  // cycle in which its context is aborting.
  bit watch_on = 0;
  int unsigned watch_ctx = 0;
  logic [IndexBits-1:0] watch_seq = '0;
  logic [KeyIdBits-1:0] watch_key = '0;
  int unsigned watch_takes = 0;
  longint unsigned watch_abort_at = 0;
  longint unsigned watch_take_at = 0;
  slx_status_e watch_status = ST_DONE;
  bit watch_held = 0;  // its packet still waited on its first word

  always @(posedge clk) begin
    if (rst_n && watch_on) begin
      if (abort[watch_ctx] && watch_abort_at == 0) watch_abort_at = key_cycle;
      if (u_dut.nowrite_take && 32'(u_dut.post_entry[u_dut.nowrite_core].ctx) == watch_ctx &&
          u_dut.post_entry[u_dut.nowrite_core].seq == watch_seq) begin
        watch_takes++;
        watch_take_at = key_cycle;
        watch_status = u_dut.post_entry[u_dut.nowrite_core].record.status;
        watch_held = key_valid && !key_ready && key_id_valid && key_id == watch_key &&
            key_count[watch_key] == 0;
      end
    end
  end

  // KEY PACKETS
  // One packet per secret job: its fields when it has data, else one zero word
  // (fast) or the full length of zeros (constant-time).
  always @(posedge clk) begin
    if (!rst_n) begin
      key_take <= 1'b0;
    end else begin
      key_take <= !stall_phase && !key_hold && chance(70);
      if (key_valid && key_ready && key_drop && key_id_valid && key_busy[key_id]) begin
        key_drops++;
        last_drop_cycle = key_cycle;
        if (!jobs[key_job[key_id]].key_cut) begin
          key_cuts++;
          if (jobs[key_job[key_id]].done) cut_after_post++;
          jobs[key_job[key_id]].key_cut = 1;
        end
      end
      if (key_valid && key_ready) begin
        int unsigned words_per_field;
        int unsigned fields;
        int unsigned length;
        int unsigned index;
        logic [63:0] expect_data;
        job_info_t j;
        check(key_id_valid && key_busy[key_id], $sformatf("key word for idle ID %0d", key_id));
        if (key_id_valid && key_busy[key_id]) begin
          j = jobs[key_job[key_id]];
          words_per_field = field_bytes(32'(j.job.width)) / 8;
          fields = (j.job.opcode == OP_INV) ? 1 : 3;
          length = ((j.write_data || j.job.ct) && !j.upset) ? fields * words_per_field : 1;
          index = key_count[key_id];
          expect_data = (j.write_data && !j.upset) ?
              j.words[index/words_per_field][index%words_per_field] : '0;
          check(
              (key_drop || key_data == expect_data) &&
                key_status == (j.upset ? ST_FAULT : j.status) &&
                key_last == (index + 1 == length), $sformatf(
                "key word %0d of ID %0d: data %h status %0d last %0d", index, key_id, key_data,
                key_status, key_last));
          key_count[key_id]++;
          if (key_last) begin
            key_busy[key_id] = 0;
            key_packets++;
            if (j.error_path) cancel_packets++;
          end
        end
      end
    end
  end

  // KEY DEADLINE MODEL
  // The drop flag follows the result timeout of the key port. The deadline is
  // max(KEY_TIMEOUT, 1) cycles after the first cycle with key_valid_o high for
  // the packet, with the value of that cycle, and every word from it on is
  // taken and discarded.
  logic [31:0] key_limit = '0;
  bit key_limit_on = 0;
  longint unsigned key_cycle = 0;
  longint unsigned key_deadline_q = 0;
  logic key_packet_q = 1'b0;
  longint unsigned last_drop_cycle = 0;
  int unsigned key_drops = 0;
  int unsigned key_cuts = 0;  // packets with a discarded word
  int unsigned cut_after_post = 0;  // of them, with the record already posted
  int unsigned cut_records = 0;  // records turned into KEY_ERROR
  int unsigned cut_status_records = 0;  // of them, after a status-only packet
  int unsigned cut_fault_records = 0;
  bit late_abort = 0;  // abort a context from cycle d of the next packet
  int unsigned late_abort_ctx = 0;

  assign key_cut   = key_valid && key_limit_on && key_packet_q && key_cycle >= key_deadline_q;
  assign key_ready = key_take || key_cut;
  assign key_drop  = key_cut;

  always @(posedge clk) begin
    key_cycle <= key_cycle + 1;
    if (!rst_n) begin
      key_packet_q <= 1'b0;
    end else begin
      if (key_valid && key_ready && key_last) begin
        key_packet_q <= 1'b0;
      end else if (key_valid && !key_packet_q) begin
        key_packet_q   <= 1'b1;
        key_deadline_q <= key_cycle + longint'(key_limit == 0 ? 1 : key_limit);
      end
      if (cut_phase) key_limit <= chance(20) ? 0 : chance(60) ? range(1, 6) : range(7, 40);
    end
  end

  // EXPECTED RECORD
  function automatic slx_record_t expected_record(input job_info_t j);
    slx_record_t r;
    int unsigned log2;
    r = '0;
    log2 = 32'(cfg[j.job.ctx].cq_log2);
    r.tag = j.job.tag;
    r.sq_index = j.job.sq_index;
    r.status = j.status;
    if (j.job.secret && (j.status == ST_NOT_INVERTIBLE || j.status == ST_ZERO_OPERAND ||
                         j.status == ST_RANGE_ERROR)) begin
      r.status = ST_DONE;
    end
    if (j.write_fails) r.status = ST_WRITE_ERROR;
    // A cut packet turns a DONE record into KEY_ERROR. A record checked before
    // the cut was posted early and keeps its status.
    if (j.key_cut && r.status == ST_DONE) r.status = ST_KEY_ERROR;
    r.flag_secret = j.job.secret;
    r.flag_rerun = j.rerun;
    r.phase = j.job.seq[log2];
    r.iterations = (j.job.secret || j.error_path) ? '0 : j.iterations;
    // A token that fails its parity ends as FAULT in the job's own slot, with
    // the tag and index as offered and no iteration count.
    if (j.upset) begin
      slx_job_t token;
      token = sent_token(j);
      r.tag = token.tag;
      r.sq_index = token.sq_index;
      r.status = ST_FAULT;
      r.iterations = '0;
    end
    return r;
  endfunction

  function automatic longint unsigned record_addr(input job_info_t j);
    int unsigned c;
    c = 32'(j.job.ctx);
    return cfg[c].cq_base + 16 * longint'(32'(j.job.seq) % ring_size(c));
  endfunction

  // COMPLETION CHECKS
  int unsigned notices = 0;
  int unsigned record_errors = 0;
  int unsigned results_checked = 0;
  int unsigned write_errors = 0;
  int unsigned counts_expected[4];  // done, error, fault, rerun
  int unsigned counts_seen[4];
  int unsigned token_faults = 0;
  int unsigned token_faults_routed = 0;  // the upset hit the context or slot
  int unsigned token_faults_secret = 0;

  function automatic int unsigned check_completion(input int unsigned c, input bit as_error);
    job_info_t j;
    int unsigned id;
    longint unsigned raddr;
    longint unsigned record_aw;
    longint unsigned last_result_b;
    bit record_fails;
    slx_record_t expected;
    if (!job_of[c].exists(longint'(expect_seq[c]))) begin
      check(0, $sformatf("completion for context %0d seq %0d with no job", c, expect_seq[c]));
      return 0;
    end
    id = job_of[c][longint'(expect_seq[c])];
    j  = jobs[id];
    job_of[c].delete(longint'(expect_seq[c]));
    raddr = record_addr(j);
    record_fails = u_mem.error_map.exists(raddr >> 4);
    expected = expected_record(j);
    check(as_error == record_fails, $sformatf(
          "context %0d seq %0d record error %0b, expected %0b", c, j.job.seq, as_error, record_fails
          ));

    // record contents
    if (!record_fails) begin
      check(u_mem.memory.exists(raddr >> 4) && u_mem.memory[raddr>>4] == DataBits'(expected),
            $sformatf(
            "context %0d seq %0d record %h, expected %h",
            c,
            j.job.seq,
            u_mem.memory[raddr>>4],
            expected
            ));
      counts_expected[0]++;
      if (j.key_cut && expected.status == ST_KEY_ERROR && j.status != ST_KEY_ERROR) begin
        cut_records++;
        if (!j.write_data) cut_status_records++;
      end
      if (j.key_cut && expected.status == ST_FAULT) cut_fault_records++;
      if (expected.status != ST_DONE) counts_expected[1]++;
      if (expected.status == ST_FAULT) counts_expected[2]++;
      if (expected.flag_rerun) counts_expected[3]++;
    end

    // the record write and the result writes, from the memory log
    record_aw = 0;
    last_result_b = 0;
    for (int i = u_mem.write_log.size() - 1; i >= 0; i--) begin
      if (u_mem.write_log[i].addr == raddr && record_aw == 0)
        record_aw = u_mem.write_log[i].aw_cycle;
      if (u_mem.write_log[i].addr >= j.job.res_addr &&
          u_mem.write_log[i].addr < j.job.res_addr + result_bytes(
              j
          )) begin
        check(u_mem.write_log[i].b_cycle != 0, "result write without response before its record");
        if (u_mem.write_log[i].b_cycle > last_result_b) last_result_b = u_mem.write_log[i].b_cycle;
      end
    end
    check(record_aw != 0, $sformatf("no record write seen for context %0d seq %0d", c, j.job.seq));
    if (result_written(j)) begin
      check(last_result_b != 0 && last_result_b < record_aw, $sformatf(
            "context %0d seq %0d record issued at %0d before result response at %0d",
            c,
            j.job.seq,
            record_aw,
            last_result_b
            ));
    end else begin
      check(last_result_b == 0, $sformatf(
            "context %0d seq %0d wrote a result it should not", c, j.job.seq));
    end

    // result contents
    if (result_written(j) && !j.write_fails) begin
      int unsigned fields;
      int unsigned fbytes;
      fields = (j.job.opcode == OP_INV) ? 1 : 3;
      fbytes = field_bytes(32'(j.job.width));
      for (int unsigned f = 0; f < fields; f++) begin
        for (int unsigned b = 0; b < fbytes / 16; b++) begin
          longint unsigned beat;
          beat = (j.job.res_addr >> 4) + longint'(f * fbytes / 16 + b);
          check(u_mem.memory.exists(beat
                ) && u_mem.memory[beat] == {j.words[f][2*b+1], j.words[f][2*b]}, $sformatf(
                "context %0d seq %0d field %0d beat %0d", c, j.job.seq, f, b));
        end
      end
      results_checked++;
    end
    if (j.write_fails) write_errors++;
    if (j.upset) begin
      token_faults++;
      if (j.upset_field < 2) token_faults_routed++;
      if (j.job.secret) token_faults_secret++;
    end

    jobs[id].done = 1;
    jobs_done++;
    open_jobs[c]--;
    expect_seq[c] = (expect_seq[c] + 1'b1) & IndexBits'(2 * ring_size(c) - 1);
    return id;
  endfunction

  // COALESCING MODEL
  int unsigned pending[NUM_CTX];
  longint unsigned first_at[NUM_CTX];
  longint unsigned now = 0;
  int unsigned irq_events = 0;

  function automatic void check_interrupts(input bit notice_irq);
    for (int unsigned c = 0; c < NUM_CTX; c++) begin
      bit expect_event;
      bit had;
      int unsigned limit;
      limit = (coal_count == 0) ? 1 : 32'(coal_count);
      had = pending[c] != 0;
      expect_event = 0;
      if (notice_valid && 32'(notice_ctx) == c) begin
        pending[c]++;
        if (pending[c] == 1) first_at[c] = now;
        if (notice_irq || pending[c] >= limit) expect_event = 1;
      end
      if (had && coal_timeout != 0 && now - first_at[c] >= longint'(coal_timeout)) begin
        expect_event = 1;
      end
      if (expect_event) pending[c] = 0;
      if (irq_done[c] || expect_event)
        check(irq_done[c] == expect_event, $sformatf(
              "context %0d interrupt event %0b, expected %0b", c, irq_done[c], expect_event));
      if (expect_event) irq_events++;
    end
  endfunction

  always @(posedge clk) begin
    now++;
    if (!rst_n || !clear_done) begin
      for (int unsigned c = 0; c < NUM_CTX; c++) pending[c] = 0;
    end else begin
      bit notice_irq;
      notice_irq = 0;
      if (notice_valid) begin
        int unsigned id;
        check(32'(notice_ctx) < NUM_CTX, "notice context out of range");
        id = check_completion(32'(notice_ctx), 0);
        notice_irq = jobs[id].job.irq;
        notices++;
      end
      if (record_error_valid) begin
        check(irq_error == (NUM_CTX'(1) << record_error_ctx), "error interrupt missing");
        void'(check_completion(32'(record_error_ctx), 1));
        record_errors++;
      end else begin
        check(irq_error == '0, "error interrupt without a record error");
      end
      check_interrupts(notice_irq);
      counts_seen[0] += 32'(count_done);
      counts_seen[1] += 32'(count_error);
      counts_seen[2] += 32'(count_fault);
      counts_seen[3] += 32'(count_rerun);
    end
  end

  // RESULT PORT RULES
  // A result other than ABORTED needs a free slot of its own core. Once it
  // has been refused, it is taken in the first cycle that its slot is free.
  logic [NUM_CORES-1:0] refused_q;
  int unsigned slot_waits = 0;  // cycles such a result waited for a busy slot
  int unsigned late_takes = 0;  // such results taken after a refusal
  int unsigned bypass_waits = 0;  // ABORTED results refused while the slot was free

  always @(posedge clk) begin
    if (!rst_n) begin
      refused_q <= '0;
    end else begin
      for (int unsigned k = 0; k < NUM_CORES; k++) begin
        if (res_done_valid[k] && res_done[k].status != ST_ABORTED) begin
          check(!res_done_ready[k] || res_slot_ready[k], $sformatf(
                "core %0d result taken while its slot is busy", k));
          if (refused_q[k] && res_slot_ready[k]) begin
            check(res_done_ready[k], $sformatf(
                  "core %0d result held back while its slot is free", k));
          end
          if (!res_slot_ready[k]) slot_waits++;
          if (refused_q[k] && res_done_ready[k]) late_takes++;
        end
        if (res_done_valid[k] && res_done[k].status == ST_ABORTED && res_slot_ready[k] &&
            !res_done_ready[k]) begin
          bypass_waits++;
        end
        refused_q[k] <= res_done_valid[k] && !res_done_ready[k];
      end
    end
  end

  // RESET CHECKS
  bit reset_window;

  always @(posedge clk) begin
    if (reset_window || !clear_done) begin
      check(
          res_slot_ready == '0 && res_done_ready == '0 && !err_ready && !wr_req_valid &&
                !wr_data_valid && !notice_valid,
          "completion port open before the sweep ended");
    end
    reset_window <= !rst_n;
  end

  // Each bank must read all zeros when the sweep ends.
  int unsigned sweeps_checked = 0;

  for (genvar k = 0; k < NUM_CORES; k++) begin : gen_sweep_check
    for (genvar b = 0; b < 2; b++) begin : gen_bank
      bit done_before = 0;
      always @(posedge clk) begin
        if (clear_done && !done_before) begin
          bit clean;
          clean = 1;
          for (int unsigned a = 0; a < (1 << (RA - 1)); a++) begin
            if (u_dut.u_slots.gen_ram[k].gen_slot[0].gen_bank[b].u_bank.storage_q[a] != '0) clean = 0;
            if (u_dut.u_slots.gen_ram[k].gen_slot[1].gen_bank[b].u_bank.storage_q[a] != '0) clean = 0;
          end
          check(clean, $sformatf("result RAM of core %0d bank %0d not cleared", k, b));
          sweeps_checked++;
        end
        done_before = clear_done;
      end
    end
  end

  // Both banks of each result slot, all zeros, sampled every cycle
  logic [NUM_CORES-1:0][1:0] slot_zero;

  for (genvar k = 0; k < NUM_CORES; k++) begin : gen_slot_zero
    for (genvar s = 0; s < 2; s++) begin : gen_slot
      always @(posedge clk) begin
        bit clean;
        clean = 1;
        for (int unsigned a = 0; a < (1 << (RA - 1)); a++) begin
          if (u_dut.u_slots.gen_ram[k].gen_slot[s].gen_bank[0].u_bank.storage_q[a] != '0) clean = 0;
          if (u_dut.u_slots.gen_ram[k].gen_slot[s].gen_bank[1].u_bank.storage_q[a] != '0) clean = 0;
        end
        slot_zero[k][s] <= clean;
      end
    end
  end

  // STORED RECORDS AGAINST IN-ORDER ONES
  logic reorder_wait_start = 1'b0;
  logic reorder_wait_done;

  slx_cpl_reorder_wait #(
      .NUM_CTX(NUM_CTX)
  ) u_reorder_wait (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .start_i(reorder_wait_start),
      .done_o (reorder_wait_done)
  );

  // SEQUENCE
  task automatic configure(input bit enable);
    for (int unsigned c = 0; c < NUM_CTX; c++) begin
      cfg[c].enable = enable;
    end
  endtask

  task automatic reset_models();
    for (int unsigned c = 0; c < NUM_CTX; c++) begin
      reserved[c]   = '0;
      expect_seq[c] = '0;
      open_jobs[c]  = 0;
      job_of[c].delete();
    end
    for (int unsigned k = 0; k < NUM_CORES; k++) core_queue[k].delete();
    // packets cut by a reset are not owed
    for (int i = 0; i < KeyIds; i++) begin
      if (key_busy[i] && jobs[key_job[i]].error_path) cancel_keys--;
      key_busy[i] = 0;
    end
    err_queue.delete();
  endtask

  function automatic bit all_done();
    for (int unsigned c = 0; c < NUM_CTX; c++) if (open_jobs[c] != 0) return 0;
    return jobs_left == 0;
  endfunction

  task automatic run_jobs(input int unsigned count, input int unsigned limit,
                         input bit wait_keys = 1);
    jobs_left = count;
    gen_on = 1;
    for (int unsigned t = 0; t < limit && !all_done(); t++) @(posedge clk);
    gen_on = 0;
    check(all_done(), $sformatf("jobs still open after %0d cycles", limit));
    if (wait_keys) begin
      for (int unsigned t = 0; t < 5000 && keys_busy(); t++) @(posedge clk);
      check(!keys_busy(), "a key packet is missing after the last record");
    end
  endtask

  function automatic bit keys_busy();
    foreach (key_busy[i]) if (key_busy[i]) return 1;
    return 0;
  endfunction

  initial begin
    seed(64'd7_1305);
    reset_window = 1;
    cfg = '0;
    for (int unsigned c = 0; c < NUM_CTX; c++) begin
      cfg[c].cq_log2 = 4'(2 + c % 4);
      cfg[c].cq_base = 64'h0000_0020_0000_0000 + 64'h1_0000 * longint'(c);
    end
    // this ring straddles a 4 GiB boundary
    cfg[0].cq_log2 = 4'd4;
    cfg[0].cq_base = 64'h0000_0003_FFFF_FF80;
    // every record in slot 5 of the last context fails
    u_mem.error_map[(cfg[NUM_CTX-1].cq_base>>4)+5] = RESP_SLVERR;
    coal_count = 8'd3;
    coal_timeout = 16'd40;
    err_valid = 1'b0;
    err_job = '0;
    res_wr_valid = '0;
    res_wr_addr = '0;
    res_wr_data = '0;
    res_done_valid = '0;
    res_done = '0;
    reset_models();
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    wait (clear_done);
    @(posedge clk);
    configure(1);
    reorder_wait_start = 1'b1;

    // first run
    run_jobs(900, 400_000);
    repeat (100) @(posedge clk);

    // restart every context with new ring sizes and check the sequence starts over
    configure(0);
    repeat (3) @(posedge clk);
    for (int unsigned c = 0; c < NUM_CTX; c++) cfg[c].cq_log2 = 4'(1 + (c + 1) % 5);
    reset_models();
    coal_count   = 8'd0;
    coal_timeout = 16'd0;
    configure(1);
    run_jobs(500, 400_000);

    // reset in mid-traffic, then a clean run
    wait (reorder_wait_done);
    coal_count = 8'd5;
    coal_timeout = 16'd25;
    jobs_left = 400;
    gen_on = 1;
    repeat (1500) @(posedge clk);
    rst_n = 1'b0;
    gen_on = 0;
    jobs_left = 0;
    repeat (3) @(posedge clk);
    configure(0);
    reset_models();
    rst_n = 1'b1;
    wait (clear_done);
    @(posedge clk);
    configure(1);
    run_jobs(600, 400_000);

    // Every record must still be posted while the key manager takes no
    // result word, because every context is aborting.
    stall_phase = 1;
    repeat (2) @(posedge clk);
    run_jobs(300, 200_000, 0);
    check(keys_busy(), "the stall phase sent no secret job");
    stall_phase = 0;
    for (int unsigned t = 0; t < 20000 && keys_busy(); t++) @(posedge clk);
    check(!keys_busy(), "a key packet is missing after the stall");

    // A SLOT BUSY ON ONE CORE
    // Core 1 fills both slots with secret results behind the stalled key
    // port and then offers a result without data, which must wait although
    // core 2 has a free slot. Core 0 meanwhile offers an ABORTED result and
    // right behind it one without data, which the busy bypass refuses. That
    // one must be taken in the next cycle, while core 1 is still full.
    directed = 1;
    key_hold = 1;
    back_to_back = 1;
    repeat (3) @(posedge clk);
    begin
      int unsigned held;
      int unsigned takes;
      file_job(directed_job(1, ST_DONE, 1, 0), 1);
      file_job(directed_job(2, ST_DONE, 1, 0), 1);
      file_job(directed_job(3, ST_ZERO_OPERAND, 0, 0), 1);
      held = jobs.size() - 1;
      for (int unsigned t = 0; t < 3000 && !(core_job[1] == held && res_done_valid[1]); t++) begin
        @(posedge clk);
      end
      repeat (2) @(posedge clk);
      check(core_job[1] == held && res_done_valid[1] && !res_slot_ready[1] && res_slot_ready[2],
            "core 1 is not waiting with both slots busy");

      takes = late_takes;
      file_job(directed_job(0, ST_ABORTED, 0, 0), 0);
      file_job(directed_job(1, ST_RANGE_ERROR, 0, 0), 0);
      repeat (50) @(posedge clk);
      check(core_queue[0].size() == 0 && core_state[0] == CORE_IDLE && late_takes > takes,
            "core 0 result not taken after the bypass refused it");
      check(core_job[1] == held && res_done_valid[1], "core 1 result taken into a busy slot");
    end
    key_hold = 0;
    run_jobs(0, 20_000);

    // BYPASS BUSY
    // Every core offers ABORTED results back to back while the error path
    // competes for the merge, so a result often meets its bypass still
    // holding the record or packet of the one before.
    for (int unsigned i = 0; i < 8; i++) begin
      int c;
      for (int unsigned k = 0; k < NUM_CORES; k++) begin
        c = open_context(i + k);
        if (c >= 0) file_job(directed_job(c, ST_ABORTED, i % 3 == 0, 0), k);
      end
      c = open_context(i);
      if (c >= 0) file_job(directed_job(c, ST_BAD_OPCODE, 0, 1), 0);
    end
    run_jobs(0, 20_000);
    back_to_back = 0;

    // SECRET SLOTS CUT AT THE DEADLINE
    // Core 1 holds two secret results behind a stalled key port and a third
    // result waits for a slot. The first packet is cut at its deadline, so its
    // slot must be cleared and freed for the waiting result.
    key_hold = 1;
    key_limit_on = 1;
    key_limit = 300;
    begin
      int unsigned first_job;
      int unsigned second_job;
      int unsigned held;
      int unsigned cuts;
      longint unsigned taken_at;
      file_job(directed_job(1, ST_DONE, 1, 0), 1);
      first_job = jobs.size() - 1;
      file_job(directed_job(2, ST_DONE, 1, 0), 1);
      second_job = jobs.size() - 1;
      file_job(directed_job(3, ST_ZERO_OPERAND, 0, 0), 1);
      held = jobs.size() - 1;
      cuts = key_cuts;
      for (int unsigned t = 0; t < 3000 && !(core_job[1] == held && res_done_valid[1]); t++) begin
        @(posedge clk);
      end
      repeat (2) @(posedge clk);
      check(core_job[1] == held && res_done_valid[1] && !res_slot_ready[1] && slot_zero[1] == '0,
            "core 1 is not waiting behind two secret slots");
      for (int unsigned t = 0; t < 3000 && key_cuts == cuts; t++) @(posedge clk);
      for (int unsigned t = 0; t < 100 && !(key_valid && key_ready && key_last); t++) begin
        @(posedge clk);
      end
      @(posedge clk);
      check(
          jobs[first_job].key_cut && !jobs[second_job].key_cut && core_job[1] == held &&
            res_done_valid[1],
          "first secret packet not cut, or the waiting result taken early");
      repeat (3 * ((W + 2 + 127) / 128) + 3) @(posedge clk);
      check(slot_zero[1] != '0, $sformatf(
            "no slot of core 1 cleared %0d cycles after the cut packet ended",
            3 * ((W + 2 + 127) / 128) + 3
            ));
      taken_at = 0;
      for (int unsigned t = 0; t < 200 && taken_at == 0; t++) begin
        if (!(core_job[1] == held && res_done_valid[1])) taken_at = key_cycle - last_drop_cycle;
        @(posedge clk);
      end
      check(taken_at != 0, "the waiting result not taken after the cut slot was cleared");
      run_jobs(0, 20_000);
      check(jobs[second_job].key_cut && key_cuts == cuts + 2 && slot_zero[1] == '1,
            "second secret packet not cut, or a slot of core 1 not cleared");
      $display("cut slot of core 1 handed to the waiting result %0d cycles after the last drop",
               taken_at);
    end

    // STATUS-ONLY PACKETS CUT
    // An ABORTED job, a job cancelled in staging and a FAULT keep their records.
    // A fast secret ZERO_OPERAND result has a one-word packet from a slot and
    // its record would read DONE, so it turns into KEY_ERROR.
    key_limit = 20;
    begin
      int unsigned cuts;
      int unsigned aborted_job;
      int unsigned cancelled_job;
      int unsigned status_job;
      int unsigned fault_job;
      cuts = key_cuts;
      file_job(directed_job(1, ST_FAULT, 1, 0), 1);
      fault_job = jobs.size() - 1;
      file_job(directed_job(1, ST_ABORTED, 1, 0), 0);
      aborted_job = jobs.size() - 1;
      file_job(directed_job(3, ST_ABORTED, 1, 1), 0);
      cancelled_job = jobs.size() - 1;
      file_job(directed_job(2, ST_ZERO_OPERAND, 1, 0), 2);
      status_job = jobs.size() - 1;
      run_jobs(0, 20_000);
      check(
          key_cuts == cuts + 4 && jobs[aborted_job].key_cut && jobs[cancelled_job].key_cut &&
            jobs[status_job].key_cut && jobs[fault_job].key_cut,
          $sformatf("%0d of 4 status-only packets cut", key_cuts - cuts));
    end

    // A packet that ends before its deadline keeps its record
    key_hold  = 0;
    key_limit = 2000;
    begin
      int unsigned cuts;
      cuts = key_cuts;
      file_job(directed_job(1, ST_DONE, 1, 0), 2);
      file_job(directed_job(2, ST_DONE, 1, 0), 0);
      run_jobs(0, 20_000);
      check(key_cuts == cuts, "a packet cut before its deadline");
    end

    // EARLY RECORD OF AN ABORTING CONTEXT
    // The record is posted ahead of its held packet and keeps its status when
    // the packet is cut later.
    key_hold = 1;
    key_limit = 400;
    forced_abort[2] = 1'b1;
    begin
      int unsigned cuts;
      int unsigned posted;
      int unsigned early_job;
      cuts   = key_cuts;
      posted = cut_after_post;
      file_job(directed_job(2, ST_DONE, 1, 0), 0);
      early_job = jobs.size() - 1;
      for (int unsigned t = 0; t < 5000 && key_cuts == cuts; t++) @(posedge clk);
      check(key_cuts == cuts + 1 && cut_after_post == posted + 1 && jobs[early_job].key_cut,
            "the early record was not posted before its packet was cut");
      run_jobs(0, 20_000);
    end
    forced_abort = '0;
    repeat (5) @(posedge clk);

    // An abort that starts in cycle d counts from cycle d + 1, so the record
    // waits for the clearing and reads KEY_ERROR.
    key_limit = 60;
    late_abort_ctx = 3;
    late_abort = 1;
    begin
      int unsigned posted;
      int unsigned late_job;
      posted = cut_after_post;
      file_job(directed_job(3, ST_DONE, 1, 0), 0);
      late_job = jobs.size() - 1;
      run_jobs(0, 20_000);
      check(jobs[late_job].key_cut && !late_abort && cut_after_post == posted,
            "record of a context aborted at the deadline posted before the cut");
    end
    forced_abort = '0;
    repeat (5) @(posedge clk);

    // ABORT WHILE A PACKET IS HELD
    // A secret result of context 2 has its packet on the stalled key port and
    // a secret result of context 1 fills the other slot of core 0. Context 2
    // then starts aborting. It counts as aborting one cycle after abort_i
    // rises, and with no other record queued its record must be taken in that
    // cycle or the next, while the packet still waits on its first word.
    key_limit_on = 0;
    begin
      int unsigned held_job;
      int unsigned other_job;
      int unsigned slot_limit;
      bit full;
      bit freed;
      file_job(directed_job(2, ST_DONE, 1, 0), 0);
      held_job = jobs.size() - 1;
      file_job(directed_job(1, ST_DONE, 1, 0), 0);
      other_job = jobs.size() - 1;
      watch_ctx = 2;
      watch_seq = jobs[held_job].job.seq;
      watch_key = jobs[held_job].job.key_id;
      watch_takes = 0;
      watch_abort_at = 0;
      watch_on = 1;
      full = 0;
      for (int unsigned t = 0; t < 3000 && !full; t++) begin
        @(posedge clk);
        full = key_valid && key_id == watch_key && core_state[0] == CORE_IDLE && !res_slot_ready[0];
      end
      repeat (4) @(posedge clk);
      check(key_valid && key_id == watch_key && !res_slot_ready[0] && watch_takes == 0,
            "packet of context 2 not held with both slots of core 0 busy");

      forced_abort[2] = 1'b1;
      repeat (40) @(posedge clk);
      check(
          watch_takes == 1 && watch_held && watch_take_at > watch_abort_at &&
            watch_take_at <= watch_abort_at + 2 && watch_status == ST_DONE,
          $sformatf(
          "aborting record taken %0d times, abort at %0d, take at %0d, held %0b, status %0d",
          watch_takes,
          watch_abort_at,
          watch_take_at,
          watch_held,
          watch_status
          ));
      for (int unsigned t = 0; t < 500 && !jobs[held_job].done; t++) @(posedge clk);
      check(
          jobs[held_job].done && key_valid && key_id == watch_key && !res_slot_ready[0] &&
            !jobs[other_job].done,
          "record not posted while its packet was held, or the other slot moved");
      forced_abort = '0;
      repeat (5) @(posedge clk);

      // Hold the other packet again once the first ends, so that only the
      // cleared slot can free core 0.
      key_hold = 0;
      for (int unsigned t = 0; t < 200 && key_busy[watch_key]; t++) @(posedge clk);
      key_hold = 1;
      check(!key_busy[watch_key] && !jobs[held_job].key_cut, "held packet not sent whole");
      slot_limit = 3 * ((W + 2 + 127) / 128) + 3;
      freed = 0;
      for (int unsigned t = 0; t < slot_limit && !freed; t++) begin
        @(posedge clk);
        freed = res_slot_ready[0];
      end
      check(freed && slot_zero[0] != '0 && key_busy[jobs[other_job].job.key_id], $sformatf(
            "slot of the sent packet not cleared and freed within %0d cycles", slot_limit));
      key_hold = 0;
      run_jobs(0, 20_000);
      check(watch_takes == 1 && jobs[held_job].done && jobs[other_job].done && slot_zero[0] == '1,
            $sformatf("record of the held packet taken %0d times", watch_takes));
      watch_on = 0;
    end
    key_hold = 0;
    key_limit_on = 0;
    directed = 0;

    // Random jobs meet short deadlines that change every cycle, with no abort.
    begin
      int unsigned cuts;
      cuts = key_cuts;
      cut_phase = 1;
      key_limit_on = 1;
      run_jobs(400, 400_000);
      cut_phase = 0;
      key_limit_on = 0;
      check(key_cuts > cuts + 10, $sformatf(
            "only %0d packets cut in the random phase", key_cuts - cuts));
    end
    check(cut_records > 5 && cut_status_records > 0 && cut_fault_records > 0, $sformatf(
          "%0d KEY_ERROR records after a cut, %0d of them after a status-only packet, %0d FAULT",
          cut_records,
          cut_status_records,
          cut_fault_records
          ));
    $display(
        "key packets cut %0d, words discarded %0d, KEY_ERROR records %0d (%0d status-only), FAULT kept %0d, cut after an early record %0d",
        key_cuts, key_drops, cut_records, cut_status_records, cut_fault_records, cut_after_post);
    check(slot_waits > 0 && late_takes > 0 && bypass_waits > 0, $sformatf(
          "%0d cycles waiting for a slot, %0d late takes, %0d cycles waiting for the bypass",
          slot_waits, late_takes, bypass_waits));
    $display("cycles waiting for a slot %0d, late takes %0d, cycles waiting for the bypass %0d",
             slot_waits, late_takes, bypass_waits);

    for (int unsigned i = 0; i < 4; i++) begin
      check(counts_seen[i] == counts_expected[i], $sformatf(
            "counter %0d pulses %0d, expected %0d", i, counts_seen[i], counts_expected[i]));
    end
    check(u_mem.protocol_errors == 0, $sformatf("%0d AXI protocol errors", u_mem.protocol_errors));
    check(write_errors > 0 && record_errors > 0, "error responses not exercised");
    check(irq_events > 0, "no interrupt event");
    check(key_packets > 20, $sformatf("only %0d key packets", key_packets));
    check(cancel_keys > 5 && cancel_packets == cancel_keys, $sformatf(
          "%0d packets for %0d cancelled jobs with a key ID", cancel_packets, cancel_keys));
    check(early_posts > 0 && bypassed > 0, $sformatf(
          "%0d early secret records, %0d bypassed ABORTED results", early_posts, bypassed));
    check(late_posts > 0, "no early record in the cycle after an abort fell");
    check(sweeps_checked == 4 * NUM_CORES, $sformatf("%0d sweeps checked", sweeps_checked));
    check(token_faults > 20 && token_faults_routed > 5 && token_faults_secret > 0, $sformatf(
          "%0d token faults, %0d of them on the context or slot, %0d secret", token_faults,
          token_faults_routed, token_faults_secret));
    $display("token faults %0d, on the context or slot %0d, secret %0d", token_faults,
             token_faults_routed, token_faults_secret);
    $display(
        "completions %0d, notices %0d, record errors %0d, results %0d, write errors %0d, irq events %0d, key packets %0d, cancel packets %0d, early records %0d (%0d after the abort fell), bypassed %0d",
        jobs_done, notices, record_errors, results_checked, write_errors, irq_events, key_packets,
        cancel_packets, early_posts, late_posts, bypassed);
    finish();
  end

  initial begin
    #100_000_000;
    check(0, "timeout");
    finish();
  end

endmodule
