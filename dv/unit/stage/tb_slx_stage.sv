// Unit testbench of slx_stage against staging done in exact integers.
module tb_slx_stage
  import slx_pkg::*;
  import slx_axi_pkg::*;
#(
    parameter int unsigned W = 1024,
    parameter int unsigned Jobs = 2000
);

  localparam int unsigned NumCtx = 4;
  localparam int unsigned ClientId = 2;
  localparam int unsigned BeatsMax = (W + 127) / 128;
  localparam int unsigned ImageBits = 128 * BeatsMax;
  localparam int unsigned Depth = 2 * BeatsMax;  // words in each staging bank
  localparam int unsigned Latency = 3;  // word_start_i to the first word
  localparam int unsigned CancelSlack = 3;  // cycles from the last answered read to the cancel
  localparam int unsigned MaxJobs = Jobs + 64;
  localparam longint TimeoutCycles = 2000 * Jobs + 10000;
  localparam int unsigned ResetAtJob = Jobs / 2;

  typedef logic [ImageBits-1:0] image_t;

  typedef enum int {
    JOB_NEW,
    JOB_STAGED,
    JOB_TAKEN,
    JOB_RELEASED,
    JOB_DEAD,  // aborted before a take, cancel expected
    JOB_CANCELLED,
    JOB_LOST  // cut by reset
  } job_state_e;

  typedef enum int {
    CORE_IDLE,
    CORE_TAKING,
    CORE_BUSY,
    CORE_RELEASING
  } core_state_e;

  // one granted key request and its words still to send
  typedef struct {
    int id;
    bit slot;
    int sent;
    int total;
    int fail_at;  // word index that fails instead, or -1
  } key_entry_t;

  typedef struct {
    int id;
    bit operand;
    logic [ClientTagBits-1:0] tag;
    int beats;
    int next;
    int error_beat;
    longint ready_at;
  } read_t;

  // CLOCK AND DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  logic clear_done;
  logic disp_valid = 1'b0;
  slx_job_t disp_job;
  logic disp_ready;
  logic [NumCtx-1:0] abort;
  logic rd_req_valid;
  dma_rd_req_t rd_req;
  logic rd_req_ready;
  logic rd_beat_valid;
  dma_rd_beat_t rd_beat;
  logic job_valid;
  slx_staged_t job;
  logic job_take;
  logic word_start;
  logic word_valid;
  logic [63:0] word_a;
  logic [63:0] word_b;
  logic word_last;
  logic release_job;
  logic take_q;
  logic start_q;
  logic start_joined_q;  // the start goes with a take
  logic cancel_valid;
  slx_job_t cancel_job;
  logic cancel_ready;
  logic key_req_valid;
  logic key_req_slot;
  logic [CtxBits-1:0] key_req_ctx;
  logic [31:0] key_req_handle;
  logic [KeyWordsBits-1:0] key_req_words;
  logic key_grant;
  logic grant_enable;
  logic [KeyIdBits-1:0] grant_id;
  logic key_word_valid;
  logic key_word_ready;
  logic word_offer;  // key stand-in presents a word
  logic word_slot;
  logic word_operand;
  logic [KeyWordsBits-1:0] word_index;
  logic [63:0] word_data;
  logic word_final;
  logic [1:0] fail_offer;
  logic [1:0] key_fail;
  int word_ctx;
  int fail_ctx;

  // The core takes in the cycle it sees the offer, and an abort can withdraw it.
  assign job_take = take_q && job_valid;
  assign word_start = start_q && (!start_joined_q || job_valid);

  // slx_key drops words and failures of a request in the cycle its context aborts
  assign key_grant = key_req_valid && grant_enable;
  assign key_word_valid = word_offer && !abort[word_ctx];
  assign key_fail = fail_offer & {2{!abort[fail_ctx]}};

  slx_stage #(
      .W(W),
      .NUM_CTX(NumCtx),
      .ClientId(ClientId)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .clear_done_o(clear_done),
      .secret_o(),
      .disp_valid_i(disp_valid),
      .disp_job_i(disp_job),
      .disp_ready_o(disp_ready),
      .abort_i(abort),
      .cancel_valid_o(cancel_valid),
      .cancel_job_o(cancel_job),
      .cancel_ready_i(cancel_ready),
      .key_req_valid_o(key_req_valid),
      .key_req_slot_o(key_req_slot),
      .key_req_ctx_o(key_req_ctx),
      .key_req_handle_o(key_req_handle),
      .key_req_words_o(key_req_words),
      .key_grant_i(key_grant),
      .key_grant_id_i(grant_id),
      .key_word_valid_i(key_word_valid),
      .key_word_ready_o(key_word_ready),
      .key_word_slot_i(word_slot),
      .key_word_operand_i(word_operand),
      .key_word_index_i(word_index),
      .key_word_data_i(word_data),
      .key_word_last_i(word_final),
      .key_fail_i(key_fail),
      .rd_req_valid_o(rd_req_valid),
      .rd_req_o(rd_req),
      .rd_req_ready_i(rd_req_ready),
      .rd_beat_valid_i(rd_beat_valid),
      .rd_beat_i(rd_beat),
      .job_valid_o(job_valid),
      .job_o(job),
      .job_take_i(job_take),
      .word_start_i(word_start),
      .word_valid_o(word_valid),
      .word_a_o(word_a),
      .word_b_o(word_b),
      .word_last_o(word_last),
      .release_i(release_job)
  );

  // RESULT COUNTS
  import tb_util_pkg::passed;
  import tb_util_pkg::failed;
  import tb_util_pkg::check;

  // EXACT STAGING
  function automatic int trailing_zeros(input image_t value);
    for (int i = 0; i < ImageBits; i++) begin
      if (value[i]) return i;
    end
    return ImageBits;
  endfunction

  function automatic int bit_length(input image_t value);
    for (int i = ImageBits - 1; i >= 0; i--) begin
      if (value[i]) return i + 1;
    end
    return 0;
  endfunction

  function automatic image_t random_image(input int bits);
    image_t value;
    for (int i = 0; i < ImageBits / 32; i++) value[32*i+:32] = $urandom;
    if (bits < ImageBits) value &= ~({ImageBits{1'b1}} << bits);
    return value;
  endfunction

  // a random number of at most bits bits, often shorter
  function automatic image_t random_operand(input int bits);
    int length;
    length = ($urandom_range(3) == 0) ? 1 + $urandom_range(bits - 1) : bits;
    return random_image(length);
  endfunction

  function automatic int random_power(input int w);
    int pick;
    pick = $urandom_range(9);
    case (pick)
      0, 1, 2, 3, 4: return 0;
      5, 6: return $urandom_range(8, 1);
      7, 8: return $urandom_range(w - 1);
      default: return w - 1;
    endcase
  endfunction

  // JOB TABLE
  job_state_e job_state[MaxJobs];
  slx_job_t job_token[MaxJobs];
  int job_width[MaxJobs];
  image_t job_a[MaxJobs];
  image_t job_b[MaxJobs];
  bit job_aborted[MaxJobs];
  bit job_read_error[MaxJobs];
  bit job_key_error[MaxJobs];
  bit job_granted[MaxJobs];
  slx_status_e expect_status[MaxJobs];
  int expect_power[MaxJobs];
  bit expect_swap[MaxJobs];
  int expect_bitlen_a[MaxJobs];
  int expect_bitlen_b[MaxJobs];
  image_t expect_a0[MaxJobs];
  image_t expect_b0[MaxJobs];
  int jobs_made = 0;

  int kind_count[8];
  int status_count[256];
  int secret_jobs = 0;
  int swaps = 0;
  int big_powers = 0;

  function automatic void make_job(input int id);
    int w;
    int power;
    int room;
    int kind;
    image_t a;
    image_t b;
    image_t above;
    int tz_a;
    int tz_b;
    int pick_width;
    int pick_zero;
    bit secret;
    slx_job_t token;

    pick_width = $urandom_range(5);
    pick_zero  = $urandom_range(2);
    case (pick_width)
      0, 1: w = 64;
      2, 3: w = 130;
      default: w = W;
    endcase
    if (w > W) w = W;

    kind  = $urandom_range(7);
    power = random_power(w);
    room  = w - power;
    case (kind)
      0, 1: begin  // random pair with a common power
        a = random_operand(room) << power;
        b = random_operand(room) << power;
      end
      2: begin  // stripped b even, so the stage swaps
        a = (random_operand(room) | 1) << power;
        b = random_operand(room > 1 ? room - 1 : 1) << (power + (room > 1 ? 1 : 0));
        if (room > 2 && $urandom_range(1) == 0) b = b << $urandom_range(room - 2);
        b &= ~({ImageBits{1'b1}} << w);
      end
      3: begin  // one or both operands zero
        a = random_operand(w);
        b = random_operand(w);
        case (pick_zero)
          0: a = '0;
          1: b = '0;
          default: begin
            a = '0;
            b = '0;
          end
        endcase
      end
      4: begin  // bits above w inside the last beat, maybe with a zero operand
        a = random_operand(room) << power;
        b = random_operand(room) << power;
        if (w % 128 != 0) begin
          above = image_t'(1) << $urandom_range(128 * ((w + 127) / 128) - 1, w);
          if ($urandom_range(1) == 0) a |= above;
          else b |= above;
          if ($urandom_range(3) == 0) a &= above;
        end
      end
      5: begin  // the largest common power
        a = image_t'(1) << (w - 1);
        b = ($urandom_range(1) == 0) ? a : image_t'(3) << (w - 2);
        if ($urandom_range(1) == 0) {a, b} = {b, a};
      end
      6: begin  // small values
        a = image_t'($urandom_range(9));
        b = image_t'($urandom_range(9, 1));
      end
      default: begin  // equal operands, all ones at full width
        a = ($urandom_range(1) == 0) ? ~({ImageBits{1'b1}} << w) : random_operand(w);
        b = a;
      end
    endcase
    kind_count[kind]++;

    // key words carry whole 64-bit words only
    secret = ($urandom_range(3) == 0);
    if (secret) begin
      a &= ~({ImageBits{1'b1}} << (64 * words_of(w)));
      b &= ~({ImageBits{1'b1}} << (64 * words_of(w)));
      secret_jobs++;
    end

    job_width[id] = w;
    job_a[id] = a;
    job_b[id] = b;
    job_aborted[id] = 1'b0;
    job_read_error[id] = 1'b0;
    job_key_error[id] = 1'b0;
    job_granted[id] = 1'b0;

    // expected staging
    above = {ImageBits{1'b1}} << w;
    if (|(a & above) || |(b & above)) expect_status[id] = ST_RANGE_ERROR;
    else if (a == '0 || b == '0) expect_status[id] = ST_ZERO_OPERAND;
    else expect_status[id] = ST_DONE;

    if (expect_status[id] == ST_DONE) begin
      tz_a = trailing_zeros(a);
      tz_b = trailing_zeros(b);
      expect_power[id] = (tz_a < tz_b) ? tz_a : tz_b;
      expect_a0[id] = a >> expect_power[id];
      expect_b0[id] = b >> expect_power[id];
      expect_swap[id] = !expect_b0[id][0];
      if (expect_swap[id]) {expect_a0[id], expect_b0[id]} = {expect_b0[id], expect_a0[id]};
      expect_bitlen_a[id] = bit_length(expect_a0[id]);
      expect_bitlen_b[id] = bit_length(expect_b0[id]);
      if (expect_swap[id]) swaps++;
      if (expect_power[id] >= 64) big_powers++;
    end else begin
      expect_power[id] = 0;
      expect_swap[id] = 1'b0;
      expect_a0[id] = image_t'(1);
      expect_b0[id] = image_t'(1);
      expect_bitlen_a[id] = 1;
      expect_bitlen_b[id] = 1;
    end

    token.ctx = CtxBits'($urandom_range(NumCtx - 1));
    token.sq_index = IndexBits'($urandom);
    token.seq = IndexBits'($urandom);
    token.opcode = ($urandom_range(1) == 0) ? OP_XGCD : OP_INV;
    token.ct = 1'($urandom);
    token.secret = secret;
    token.irq = 1'($urandom);
    token.width = WidthBits'(w);
    token.key_handle = secret ? 32'(id) : $urandom;
    token.key_valid = 1'b0;
    token.key_id = '0;
    token.tag = 64'(id);
    token.a_addr = {20'($urandom), 32'(id), 12'h000};
    token.b_addr = {20'($urandom), 32'(id), 12'h800};
    token.res_addr = {$urandom, 28'($urandom), 4'h0};
    token.status = ST_DONE;
    job_token[id] = token;
    job_state[id] = JOB_NEW;
  endfunction

  function automatic slx_status_e final_status(input int id);
    if (job_aborted[id]) return ST_ABORTED;
    if (job_key_error[id]) return ST_KEY_ERROR;
    if (job_read_error[id]) return ST_READ_ERROR;
    return expect_status[id];
  endfunction

  // MODEL STATE
  longint cycle = 0;
  int cycles_since_reset = 0;
  int resets = 0;
  bit reset_done = 1'b0;
  bit reset_window_ok;
  bit clear_done_seen;

  int disp_id;
  int staged_order[$];
  int dispatched = 0;
  int taken_count = 0;
  int released = 0;
  int lost = 0;

  read_t reads[$];
  bit tag_busy[4];
  longint last_ready_at;
  int read_requests = 0;
  int error_beats = 0;
  int errors_before_last = 0;  // error beat while other reads of the job were open
  int foreign_beats = 0;

  int abort_left[NumCtx];
  int aborted_jobs = 0;
  int aborts_with_reads = 0;

  int cancel_expect[$];
  int cancel_wait[int];  // cycles free to go without a cancel offered
  int cancel_wait_max = 0;
  int cancels = 0;
  int secret_cancels = 0;
  int cancel_stalls = 0;
  int zero_checks = 0;
  int dead_zero_checks = 0;
  int dead_frees = 0;
  int reused_slots = 0;
  int prev_state[2];
  bit prev_dead[2];
  bit slot_was_dead[2];

  key_entry_t key_open[$];
  int key_grants = 0;
  int key_words = 0;
  int key_fails = 0;

  core_state_e core_state;
  int core_job;
  int core_wait;
  int core_streams_left;
  int same_cycle_takes = 0;
  int start_with_take = 0;
  int restarts = 0;

  bit stream_on;
  int stream_job;
  int stream_pos;
  int stream_words;
  bit stream_good;
  int streams_checked = 0;

  function automatic int beats_of(input int w);
    return (w + 127) / 128;
  endfunction

  function automatic int words_of(input int w);
    return (w + 63) / 64;
  endfunction

  // reads of the job registered on the request port or not yet answered in full
  function automatic int open_reads(input int id);
    int count;
    count = (rd_req_valid && int'(rd_req.addr[43:12]) == id) ? 1 : 0;
    foreach (reads[i]) if (reads[i].id == id) count++;
    return count;
  endfunction

  // presents the next beat of the oldest open read, with its error if due
  task automatic send_beat();
    image_t image;
    image = reads[0].operand ? job_b[reads[0].id] : job_a[reads[0].id];
    rd_beat_valid <= 1'b1;
    rd_beat.client <= ClientBits'(ClientId);
    rd_beat.tag <= reads[0].tag;
    rd_beat.beat <= XferBeatsBits'(reads[0].next);
    rd_beat.last <= (reads[0].next == reads[0].beats - 1);
    if (reads[0].next == reads[0].error_beat) begin
      rd_beat.error <= 1'b1;
      rd_beat.data  <= {$urandom, $urandom, $urandom, $urandom};
      job_read_error[reads[0].id] = 1'b1;
      error_beats++;
      if (reads[0].next < reads[0].beats - 1 || open_reads(reads[0].id) > 1) begin
        errors_before_last++;
      end
    end else begin
      rd_beat.error <= 1'b0;
      rd_beat.data  <= image[128*reads[0].next+:128];
    end
    reads[0].next++;
    if (reads[0].next == reads[0].beats) begin
      tag_busy[reads[0].tag[1:0]] = 1'b0;
      void'(reads.pop_front());
    end
  endtask

  function automatic bit sweep_clean();
    for (int i = 0; i < BeatsMax; i++) begin
      if (dut.u_store.gen_slot[0].gen_operand[0].gen_half[0].u_bank.storage_q[i] != '0) return 1'b0;
      if (dut.u_store.gen_slot[0].gen_operand[0].gen_half[1].u_bank.storage_q[i] != '0) return 1'b0;
      if (dut.u_store.gen_slot[0].gen_operand[1].gen_half[0].u_bank.storage_q[i] != '0) return 1'b0;
      if (dut.u_store.gen_slot[0].gen_operand[1].gen_half[1].u_bank.storage_q[i] != '0) return 1'b0;
      if (dut.u_store.gen_slot[1].gen_operand[0].gen_half[0].u_bank.storage_q[i] != '0) return 1'b0;
      if (dut.u_store.gen_slot[1].gen_operand[0].gen_half[1].u_bank.storage_q[i] != '0) return 1'b0;
      if (dut.u_store.gen_slot[1].gen_operand[1].gen_half[0].u_bank.storage_q[i] != '0) return 1'b0;
      if (dut.u_store.gen_slot[1].gen_operand[1].gen_half[1].u_bank.storage_q[i] != '0) return 1'b0;
    end
    if (dut.u_store.gen_slot[0].gen_operand[0].gen_half[0].u_bank.read_data_o != '0) return 1'b0;
    if (dut.u_store.gen_slot[0].gen_operand[0].gen_half[1].u_bank.read_data_o != '0) return 1'b0;
    if (dut.u_store.gen_slot[0].gen_operand[1].gen_half[0].u_bank.read_data_o != '0) return 1'b0;
    if (dut.u_store.gen_slot[0].gen_operand[1].gen_half[1].u_bank.read_data_o != '0) return 1'b0;
    if (dut.u_store.gen_slot[1].gen_operand[0].gen_half[0].u_bank.read_data_o != '0) return 1'b0;
    if (dut.u_store.gen_slot[1].gen_operand[0].gen_half[1].u_bank.read_data_o != '0) return 1'b0;
    if (dut.u_store.gen_slot[1].gen_operand[1].gen_half[0].u_bank.read_data_o != '0) return 1'b0;
    if (dut.u_store.gen_slot[1].gen_operand[1].gen_half[1].u_bank.read_data_o != '0) return 1'b0;
    return (word_a == '0) && (word_b == '0);
  endfunction

  // banks, read registers and statistics of one slot
  function automatic bit slot_clean(input int s);
    for (int i = 0; i < BeatsMax; i++) begin
      if (s == 0) begin
        if (dut.u_store.gen_slot[0].gen_operand[0].gen_half[0].u_bank.storage_q[i] != '0) return 0;
        if (dut.u_store.gen_slot[0].gen_operand[0].gen_half[1].u_bank.storage_q[i] != '0) return 0;
        if (dut.u_store.gen_slot[0].gen_operand[1].gen_half[0].u_bank.storage_q[i] != '0) return 0;
        if (dut.u_store.gen_slot[0].gen_operand[1].gen_half[1].u_bank.storage_q[i] != '0) return 0;
      end else begin
        if (dut.u_store.gen_slot[1].gen_operand[0].gen_half[0].u_bank.storage_q[i] != '0) return 0;
        if (dut.u_store.gen_slot[1].gen_operand[0].gen_half[1].u_bank.storage_q[i] != '0) return 0;
        if (dut.u_store.gen_slot[1].gen_operand[1].gen_half[0].u_bank.storage_q[i] != '0) return 0;
        if (dut.u_store.gen_slot[1].gen_operand[1].gen_half[1].u_bank.storage_q[i] != '0) return 0;
      end
    end
    if (s == 0) begin
      if (dut.u_store.gen_slot[0].gen_operand[0].gen_half[0].u_bank.read_data_o != '0) return 0;
      if (dut.u_store.gen_slot[0].gen_operand[0].gen_half[1].u_bank.read_data_o != '0) return 0;
      if (dut.u_store.gen_slot[0].gen_operand[1].gen_half[0].u_bank.read_data_o != '0) return 0;
      if (dut.u_store.gen_slot[0].gen_operand[1].gen_half[1].u_bank.read_data_o != '0) return 0;
    end else begin
      if (dut.u_store.gen_slot[1].gen_operand[0].gen_half[0].u_bank.read_data_o != '0) return 0;
      if (dut.u_store.gen_slot[1].gen_operand[0].gen_half[1].u_bank.read_data_o != '0) return 0;
      if (dut.u_store.gen_slot[1].gen_operand[1].gen_half[0].u_bank.read_data_o != '0) return 0;
      if (dut.u_store.gen_slot[1].gen_operand[1].gen_half[1].u_bank.read_data_o != '0) return 0;
    end
    for (int op = 0; op < 2; op++) begin
      if (dut.u_slots.low_q[s][op] != '0 || dut.u_slots.high_q[s][op] != '0) return 0;
    end
    return dut.u_slots.power_q[s] == '0 && !dut.u_slots.swap_q[s] &&
        dut.u_slots.bitlen_a_q[s] == '0 && dut.u_slots.bitlen_b_q[s] == '0;
  endfunction

  // Flags and positions that the scan and the stream derive from the words:
  // the slot's own flags and operand status, the scan results register unless
  // it holds a beat of the other slot, and the stream registers unless a
  // stream is running.
  function automatic bit scan_clean(input int s);
    if (dut.u_slots.nonzero_q[s] != '0 || dut.u_slots.range_q[s] != '0) return 0;
    if (dut.u_slots.op_status_q[s] != ST_DONE) return 0;
    if (!dut.u_intake.stat_valid_q || dut.u_intake.stat_slot_q == 1'(s)) begin
      if (dut.u_intake.stat_nonzero_q || dut.u_intake.stat_range_q) return 0;
      if (dut.u_intake.stat_low_q != '0 || dut.u_intake.stat_high_q != '0) return 0;
    end
    if (!dut.u_store.stream_active_q && !dut.u_store.fetch_valid_q) begin
      if (dut.u_store.stream_offset_q != '0 || dut.u_store.stream_shift_q != '0) return 0;
      if (dut.u_store.stream_swap_q || dut.u_store.fetch_swap_q) return 0;
      if (dut.u_store.stream_substitute_q || dut.u_store.fetch_substitute_q) return 0;
      if (dut.u_store.fetch_shift_q != '0) return 0;
    end
    return 1;
  endfunction

  function automatic void check_offer(input int id);
    slx_status_e status;
    bit ok;
    status = final_status(id);
    ok = (job.job == job_token[id]) && (job.op_status == status);
    if (status == ST_DONE) begin
      ok &= (int'(job.power) == expect_power[id]) && (job.swap == expect_swap[id]);
      ok &= (int'(job.bitlen_a) == expect_bitlen_a[id]);
      ok &= (int'(job.bitlen_b) == expect_bitlen_b[id]);
    end else begin
      ok &= (job.power == '0) && !job.swap;
      ok &= (job.bitlen_a == WidthBits'(1)) && (job.bitlen_b == WidthBits'(1));
    end
    check(ok, $sformatf(
          "job %0d w %0d: seen %s %0d %0d %0d/%0d, expected %s %0d %0d %0d/%0d",
          id,
          job_width[id],
          job.op_status.name(),
          job.power,
          job.swap,
          job.bitlen_a,
          job.bitlen_b,
          status.name(),
          expect_power[id],
          expect_swap[id],
          expect_bitlen_a[id],
          expect_bitlen_b[id]
          ));
    status_count[status]++;
  endfunction

  // stream words after a substitution are a0 = b0 = 1
  function automatic void expected_word(input int id, input int index, output logic [63:0] a,
                                        output logic [63:0] b);
    if (final_status(id) == ST_DONE) begin
      a = 64'(expect_a0[id] >> (64 * index));
      b = 64'(expect_b0[id] >> (64 * index));
    end else begin
      a = 64'(index == 0);
      b = 64'(index == 0);
    end
  endfunction

  // DIRECTED CASES
  // The random model stands still while these run. A case sets drive between
  // edges and the clocked block applies it. The memory accepts as many requests
  // as accept_credit allows and sends as many beats as beat_credit allows, so a
  // read can be held on the request port or outstanding for as long as a case
  // needs.
  localparam int unsigned HoldCycles = 40;
  localparam int unsigned WaitLimit = 400;

  typedef struct {
    logic disp_valid;
    slx_job_t disp_job;
    logic [NumCtx-1:0] abort;
    logic cancel_ready;
    logic take;
    logic release_job;
  } drive_t;

  bit directed = 1'b0;
  drive_t drive;
  int accept_credit;
  int beat_credit;
  int error_job = -1;  // its operand A fails on the first beat
  int next_directed = Jobs;
  int requests_of[int];
  longint offer_at[int];  // first edge with the job offered
  longint last_beat_at[int];  // edge that presents its latest beat
  longint cancel_at[int];
  slx_status_e take_status[int];
  int cancel_order[$];

  task automatic directed_edge();
    int id;
    if (disp_valid && disp_ready) drive.disp_valid = 1'b0;
    if (job_take) begin
      drive.take = 1'b0;
      take_status[int'(job.job.tag)] = job.op_status;
    end
    if (job_valid) begin
      id = int'(job.job.tag);
      if (!offer_at.exists(id)) offer_at[id] = cycle;
      check(open_reads(id) == 0, $sformatf("job %0d offered with reads open", id));
    end
    if (cancel_valid) begin
      id = int'(cancel_job.tag);
      check(open_reads(id) == 0, $sformatf("cancel of job %0d with reads open", id));
      if (cancel_ready) begin
        cancel_at[id] = cycle;
        cancel_order.push_back(id);
        check(cancel_job.status == ST_ABORTED, $sformatf("cancel of job %0d not ABORTED", id));
      end
    end

    // memory
    if (rd_req_valid && rd_req_ready) begin
      read_t read;
      id = int'(rd_req.addr[43:12]);
      read.id = id;
      read.operand = rd_req.addr[11];
      read.tag = rd_req.tag;
      read.beats = int'(rd_req.beats);
      read.next = 0;
      read.error_beat = (id == error_job && !read.operand) ? 0 : -1;
      read.ready_at = cycle;
      reads.push_back(read);
      requests_of[id] = requests_of.exists(id) ? requests_of[id] + 1 : 1;
      accept_credit--;
    end
    rd_beat_valid <= 1'b0;
    if (beat_credit > 0 && reads.size() != 0) begin
      last_beat_at[reads[0].id] = cycle;
      send_beat();
      beat_credit--;
    end

    disp_valid <= drive.disp_valid;
    disp_job <= drive.disp_job;
    abort <= drive.abort;
    rd_req_ready <= (accept_credit > 0);
    cancel_ready <= drive.cancel_ready;
    take_q <= drive.take;
    release_job <= drive.release_job;
    drive.release_job = 1'b0;
    start_q <= 1'b0;
    start_joined_q <= 1'b0;
    grant_enable <= 1'b0;
    word_offer <= 1'b0;
    fail_offer <= '0;
  endtask

  // ONE CYCLE OF EVERY MODEL
  // All models run in one block, so the order of events within an edge is explicit.
  always @(posedge clk) begin
    bit take_seen;
    bit release_seen;
    bit start_seen;
    bit disp_seen;
    bit request_seen;
    int id;
    logic [63:0] expect_a;
    logic [63:0] expect_b;

    cycle++;
    if (!rst_n) begin
      cycles_since_reset = 0;
      reset_window_ok = 1'b1;
      clear_done_seen = 1'b0;
      for (int i = 0; i < jobs_made; i++) begin
        if (job_state[i] inside {JOB_STAGED, JOB_TAKEN, JOB_DEAD}) begin
          job_state[i] = JOB_LOST;
          lost++;
        end
      end
      staged_order.delete();
      cancel_expect.delete();
      cancel_wait.delete();
      key_open.delete();
      for (int s = 0; s < 2; s++) begin
        prev_state[s] = 0;
        prev_dead[s] = 1'b0;
        slot_was_dead[s] = 1'b0;
      end
      cancel_ready <= 1'b0;
      grant_enable <= 1'b0;
      word_offer   <= 1'b0;
      fail_offer   <= '0;
      reads.delete();
      for (int t = 0; t < 4; t++) tag_busy[t] = 1'b0;
      last_ready_at = 0;
      for (int c = 0; c < NumCtx; c++) abort_left[c] = 0;
      core_state = CORE_IDLE;
      core_job   = -1;
      stream_on  = 1'b0;
      abort <= '0;
      rd_req_ready <= 1'b0;
      rd_beat_valid <= 1'b0;
      take_q <= 1'b0;
      start_joined_q <= 1'b0;
      start_q <= 1'b0;
      release_job <= 1'b0;

      // a job waits at the dispatch port through reset
      if (!disp_valid && jobs_made < Jobs) begin
        disp_id = jobs_made;
        make_job(disp_id);
        jobs_made++;
        disp_valid <= 1'b1;
        disp_job   <= job_token[disp_id];
      end
    end else if (directed) begin
      directed_edge();
    end else begin
      cycles_since_reset++;

      // reset window and sweep
      if (cycles_since_reset <= 1) begin
        reset_window_ok &= !disp_ready && !job_valid && !rd_req_valid && !word_valid && !clear_done;
      end
      if (!clear_done) reset_window_ok &= !disp_ready && !job_valid && !rd_req_valid;
      if (clear_done && !clear_done_seen) begin
        clear_done_seen = 1'b1;
        check(reset_window_ok, "output valid or ready during reset or the sweep");
        check(cycles_since_reset <= 64 + Depth, $sformatf(
              "sweep took %0d cycles", cycles_since_reset));
        check(sweep_clean(),
              "staging banks, read registers or word outputs not cleared by the sweep");
      end

      // events of this edge
      take_seen = job_take && job_valid;
      release_seen = release_job;
      start_seen = word_start;
      disp_seen = disp_valid && disp_ready;
      request_seen = rd_req_valid && rd_req_ready;

      // slot clearing, seen through the hierarchy
      for (int s = 0; s < 2; s++) begin
        int state;
        bit dead;
        state = int'(dut.u_slots.slot_state_q[s]);
        dead  = dut.u_slots.dead_q[s];
        if (prev_state[s] == 6 && state != 6) begin
          check(slot_clean(s), $sformatf("slot %0d not clear after its zeroization", s));
          check(scan_clean(s), $sformatf("scan results of slot %0d kept after its zeroization",
                                         s));
          zero_checks++;
          if (prev_dead[s]) dead_zero_checks++;
        end
        if (prev_dead[s] && !dead && dut.u_slots.slot_job_q[s].secret) begin
          check(slot_clean(s), $sformatf("dead secret slot %0d freed before it was cleared", s));
          dead_frees++;
        end
        if (dead) slot_was_dead[s] = 1'b1;
        prev_state[s] = state;
        prev_dead[s]  = dead;
      end
      if (disp_seen && slot_was_dead[dut.u_slots.disp_slot]) begin
        reused_slots++;
        slot_was_dead[dut.u_slots.disp_slot] = 1'b0;
      end

      // Cancels come once per aborted staged job, oldest first within a
      // context, and only once every read of the job has been answered. A
      // cancel free to go is offered within CancelSlack cycles, whatever the
      // reads of other contexts do.
      if (cancel_valid) begin
        check(open_reads(int'(cancel_job.tag)) == 0, $sformatf(
              "cancel of job %0d with reads open", cancel_job.tag));
      end
      foreach (cancel_expect[i]) begin
        bit free;
        id = cancel_expect[i];
        free = (open_reads(id) == 0);
        for (int j = 0; j < i; j++) begin
          if (job_token[cancel_expect[j]].ctx == job_token[id].ctx) free = 1'b0;
        end
        cancel_wait[id] = (free && !cancel_valid) ? cancel_wait[id] + 1 : 0;
        if (cancel_wait[id] > cancel_wait_max) cancel_wait_max = cancel_wait[id];
        check(cancel_wait[id] <= CancelSlack, $sformatf(
              "cancel of job %0d held back with its reads answered", id));
      end
      if (cancel_valid && cancel_ready) begin
        slx_job_t expect_job;
        int at;
        id = int'(cancel_job.tag);
        at = -1;
        foreach (cancel_expect[i]) begin
          if (at < 0 && cancel_expect[i] == id) at = i;
        end
        check(at >= 0, $sformatf("cancel of job %0d not expected", id));
        if (at >= 0) begin
          for (int j = 0; j < at; j++) begin
            check(job_token[cancel_expect[j]].ctx != job_token[id].ctx, $sformatf(
                  "cancel of job %0d ahead of an older job of its context", id));
          end
          cancel_expect.delete(at);
          expect_job = job_token[id];
          expect_job.status = ST_ABORTED;
          check(cancel_job == expect_job, $sformatf("cancel of job %0d carries other fields", id));
          job_state[id] = JOB_CANCELLED;
          cancels++;
          if (job_token[id].secret) secret_cancels++;
        end
      end
      if (cancel_valid && !cancel_ready) cancel_stalls++;

      // an offered job is staged and not aborted
      if (job_valid) begin
        id = int'(job.job.tag);
        check(id < jobs_made && job_state[id] == JOB_STAGED, $sformatf(
              "job %0d offered in state %s", id, job_state[id].name()));
        check(open_reads(id) == 0, $sformatf("job %0d offered with reads open", id));
      end

      // key requests and grants
      if (key_req_valid) begin
        id = int'(key_req_handle);
        check(
            id < jobs_made && job_state[id] == JOB_STAGED && job_token[id].secret &&
                  !job_granted[id] && !abort[key_req_ctx] &&
                  key_req_ctx == job_token[id].ctx &&
                  int'(key_req_words) == words_of(
            job_width[id]), $sformatf("key request for job %0d", id));
        if (key_grant && id < jobs_made) begin
          key_entry_t entry;
          job_granted[id] = 1'b1;
          job_token[id].key_valid = 1'b1;
          job_token[id].key_id = grant_id;
          entry.id = id;
          entry.slot = key_req_slot;
          entry.sent = 0;
          entry.total = 2 * words_of(job_width[id]);
          entry.fail_at = ($urandom_range(19) == 0) ? $urandom_range(entry.total - 1) : -1;
          key_open.push_back(entry);
          key_grants++;
        end
      end

      // key words and failures
      if (key_word_valid && key_word_ready) begin
        key_words++;
        key_open[0].sent++;
        if (key_open[0].sent == key_open[0].total) void'(key_open.pop_front());
      end
      if (|key_fail) begin
        job_key_error[key_open[0].id] = 1'b1;
        key_fails++;
        void'(key_open.pop_front());
      end

      // core: release before take, because both may come in one cycle
      if (release_seen) begin
        job_state[core_job] = JOB_RELEASED;
        released++;
        core_job = -1;
      end
      if (take_seen) begin
        id = int'(job.job.tag);
        check(staged_order.size() != 0 && staged_order[0] == id, $sformatf(
              "job %0d taken out of dispatch order", id));
        if (staged_order.size() != 0) void'(staged_order.pop_front());
        check_offer(id);
        job_state[id] = JOB_TAKEN;
        taken_count++;
        core_job = id;
        core_streams_left = (final_status(id) == ST_DONE) ? 1 + ($urandom_range(3) == 0) :
            $urandom_range(1);
        core_wait = $urandom_range(6);
      end

      // word stream against the expected words
      if (stream_on) begin
        stream_pos++;
        if (stream_pos >= Latency && stream_pos < Latency + stream_words) begin
          expected_word(stream_job, stream_pos - Latency, expect_a, expect_b);
          if (!(word_valid && word_a == expect_a && word_b == expect_b &&
                word_last == (stream_pos == Latency + stream_words - 1))) begin
            if (stream_good) begin
              $display("job %0d word %0d: valid %0d a %h b %h last %0d, expected %h %h",
                       stream_job, stream_pos - Latency, word_valid, word_a, word_b, word_last,
                       expect_a, expect_b);
            end
            stream_good = 1'b0;
          end
        end else begin
          if (word_valid) stream_good = 1'b0;
        end
        if (stream_pos == Latency + stream_words || start_seen) begin
          if (stream_pos == Latency + stream_words) begin
            check(stream_good, $sformatf("word stream of job %0d", stream_job));
            streams_checked++;
          end
          stream_on = 1'b0;
        end
      end else begin
        if (word_valid) check(1'b0, "word without a stream");
      end
      if (start_seen) begin
        stream_on = 1'b1;
        stream_job = core_job;
        stream_pos = 0;
        stream_words = words_of(job_width[core_job]);
        stream_good = 1'b1;
      end

      // abort kills every staged job of the context that was not taken at this edge
      begin
        int keep[$];
        key_entry_t open_keep[$];
        keep.delete();
        open_keep.delete();
        foreach (staged_order[i]) begin
          id = staged_order[i];
          if (abort[int'(job_token[id].ctx)]) begin
            job_aborted[id] = 1'b1;
            job_state[id]   = JOB_DEAD;
            cancel_expect.push_back(id);
            aborted_jobs++;
            if (open_reads(id) != 0) aborts_with_reads++;
          end else begin
            keep.push_back(id);
          end
        end
        staged_order = keep;
        foreach (key_open[i]) begin
          if (!job_aborted[key_open[i].id]) open_keep.push_back(key_open[i]);
        end
        key_open = open_keep;
      end

      // dispatch
      if (disp_seen) begin
        job_state[disp_id] = JOB_STAGED;
        staged_order.push_back(disp_id);
        dispatched++;
      end

      // read requests
      if (request_seen) begin
        read_t read;
        id = int'(rd_req.addr[43:12]);
        read.id = id;
        read.operand = rd_req.addr[11];
        read.tag = rd_req.tag;
        read.beats = int'(rd_req.beats);
        read.next = 0;
        read.error_beat = ($urandom_range(99) < 6) ? $urandom_range(read.beats - 1) : -1;
        read.ready_at = cycle + 64'(1 + $urandom_range(40));
        if (read.ready_at < last_ready_at) read.ready_at = last_ready_at;
        last_ready_at = read.ready_at;
        check(id < jobs_made && (job_state[id] == JOB_STAGED || final_status(id
              ) inside {ST_ABORTED, ST_READ_ERROR}) && rd_req.client == ClientBits'(ClientId) &&
                  rd_req.addr == (read.operand ? job_token[id].b_addr : job_token[id].a_addr) &&
                  read.beats == beats_of(
              job_width[id]
              ) && rd_req.tag[0] == read.operand && rd_req.tag[ClientTagBits-1:2] == '0 &&
                  !tag_busy[rd_req.tag[1:0]],
              $sformatf("read request %h tag %h beats %0d", rd_req.addr, rd_req.tag, rd_req.beats));
        tag_busy[rd_req.tag[1:0]] = 1'b1;
        reads.push_back(read);
        read_requests++;
      end

      // DMA stand-in, in order, with random latency, gaps, errors and other clients
      rd_req_ready  <= ($urandom_range(99) < 60);
      rd_beat_valid <= 1'b0;
      if (reads.size() != 0 && cycle >= reads[0].ready_at && $urandom_range(99) < 75) begin
        send_beat();
      end else if ($urandom_range(99) < 20) begin
        rd_beat_valid <= 1'b1;
        rd_beat.client <= ClientBits'((ClientId + 1 + $urandom_range(5)) % 8);
        rd_beat.tag <= ClientTagBits'($urandom);
        rd_beat.beat <= XferBeatsBits'($urandom);
        rd_beat.last <= 1'($urandom);
        rd_beat.error <= 1'($urandom);
        rd_beat.data <= {$urandom, $urandom, $urandom, $urandom};
        foreign_beats++;
      end

      // ring stand-in for cancels, with stalls of up to 40 cycles
      if ($urandom_range(99) < 3) cancel_ready <= 1'b0;
      else if (!cancel_ready && $urandom_range(19) == 0) cancel_ready <= 1'b1;
      else if (cancel_ready) cancel_ready <= ($urandom_range(99) < 80);

      // key stand-in: grants at random, then the words of the oldest open request
      grant_enable <= ($urandom_range(1) == 0);
      grant_id <= KeyIdBits'($urandom);
      word_offer <= 1'b0;
      fail_offer <= '0;
      if (key_open.size() != 0 && $urandom_range(99) < 70) begin
        key_entry_t entry;
        int words;
        int image_word;
        image_t image;
        entry = key_open[0];
        words = words_of(job_width[entry.id]);
        word_ctx <= int'(job_token[entry.id].ctx);
        fail_ctx <= int'(job_token[entry.id].ctx);
        if (entry.sent == entry.fail_at) begin
          fail_offer[entry.slot] <= 1'b1;
        end else begin
          image = (entry.sent >= words) ? job_b[entry.id] : job_a[entry.id];
          image_word = (entry.sent >= words) ? entry.sent - words : entry.sent;
          word_offer <= 1'b1;
          word_slot <= entry.slot;
          word_operand <= (entry.sent >= words);
          word_index <= KeyWordsBits'(image_word);
          word_data <= image[64*image_word+:64];
          word_final <= (image_word == words - 1);
        end
      end

      // ring stand-in: a new job at once after reset, then with random gaps
      if (disp_seen || !disp_valid) begin
        disp_valid <= 1'b0;
        if (jobs_made < Jobs && (cycles_since_reset == 1 || $urandom_range(3) == 0)) begin
          disp_id = jobs_made;
          make_job(disp_id);
          jobs_made++;
          disp_valid <= 1'b1;
          disp_job   <= job_token[disp_id];
        end
      end

      // aborts: rare level pulses per context
      for (int c = 0; c < NumCtx; c++) begin
        if (abort_left[c] > 0) abort_left[c]--;
        else if ($urandom_range(599) == 0) abort_left[c] = $urandom_range(30, 1);
        abort[c] <= (abort_left[c] > 0);
      end

      // core stand-in
      take_q <= 1'b0;
      start_q <= 1'b0;
      start_joined_q <= 1'b0;
      release_job <= 1'b0;
      case (core_state)
        CORE_IDLE: begin
          if (job_valid && !take_seen && $urandom_range(2) == 0) begin
            take_q <= 1'b1;
            core_state = CORE_TAKING;
            if ($urandom_range(4) == 0) begin
              start_q <= 1'b1;
              start_joined_q <= 1'b1;
            end
          end
        end
        CORE_TAKING: begin
          if (take_seen) begin
            core_state = CORE_BUSY;
            if (start_seen) begin
              core_streams_left = (core_streams_left > 0) ? core_streams_left - 1 : 0;
              start_with_take++;
            end
          end else begin
            core_state = CORE_IDLE;
          end
        end
        CORE_BUSY: begin
          if (stream_on) begin
            if (stream_pos > 0 && $urandom_range(199) == 0) begin
              start_q <= 1'b1;
              restarts++;
            end
          end else if (core_wait > 0) begin
            core_wait--;
          end else if (core_streams_left > 0) begin
            start_q <= 1'b1;
            core_streams_left--;
            core_wait = $urandom_range(4);
          end else begin
            release_job <= 1'b1;
            core_state = CORE_RELEASING;
            if (job_valid && $urandom_range(2) == 0) take_q <= 1'b1;
          end
        end
        default: begin  // CORE_RELEASING
          if (take_seen) begin
            core_state = CORE_BUSY;
            same_cycle_takes++;
          end else begin
            core_state = CORE_IDLE;
          end
        end
      endcase
    end
  end

  // Directed jobs are public or secret, at full width, numbered after the random ones.
  function automatic int directed_job(input int ctx, input bit secret);
    int id;
    id = next_directed++;
    make_job(id);
    job_width[id] = W;
    job_token[id].ctx = CtxBits'(ctx);
    job_token[id].secret = secret;
    job_token[id].width = WidthBits'(W);
    job_token[id].key_handle = 32'(id);
    return id;
  endfunction

  task automatic directed_dispatch(input int id);
    int edges;
    drive.disp_valid = 1'b1;
    drive.disp_job = job_token[id];
    edges = 0;
    do begin
      @(negedge clk);
      edges++;
    end while (drive.disp_valid && edges < WaitLimit);
    check(!drive.disp_valid, $sformatf("job %0d not dispatched", id));
    drive.disp_valid = 1'b0;
  endtask

  task automatic wait_requests(input int id, input int count);
    int edges;
    edges = 0;
    while (!(requests_of.exists(id) && requests_of[id] == count) && edges < WaitLimit) begin
      @(negedge clk);
      edges++;
    end
    check(edges < WaitLimit, $sformatf("job %0d: %0d read requests not taken", id, count));
  endtask

  task automatic abort_context(input int ctx);
    drive.abort[ctx] = 1'b1;
    repeat (4) @(negedge clk);
    drive.abort[ctx] = 1'b0;
  endtask

  // The beats still held are released, and the case waits for the given cancels.
  task automatic wait_cancels(input int count);
    int edges;
    edges = 0;
    while (cancel_order.size() < count && edges < WaitLimit) begin
      @(negedge clk);
      edges++;
    end
    check(edges < WaitLimit, $sformatf("%0d of %0d cancels seen", cancel_order.size(), count));
  endtask

  // SLVERR on the first beat of A, while B is outstanding or, with b_held set,
  // still waits on the request port. The job must not be offered before the
  // last beat of B has been answered.
  task automatic case_read_error(input bit b_held);
    int id;
    int edges;
    id = directed_job(0, 1'b0);
    error_job = id;
    accept_credit = b_held ? 1 : 2;
    beat_credit = 0;
    directed_dispatch(id);
    wait_requests(id, b_held ? 1 : 2);
    repeat (2) @(negedge clk);
    if (b_held) check(rd_req_valid && !rd_req_ready, "read of B not held on the request port");

    beat_credit = 1;
    repeat (HoldCycles) @(negedge clk);
    check(!offer_at.exists(id), $sformatf(
          "read error case %0d: job offered with %s", b_held, b_held ? "B held on the request port" :
          "B outstanding"));

    accept_credit = b_held ? 1 : 0;
    beat_credit = 2 * BeatsMax;
    edges = 0;
    while (!offer_at.exists(id) && edges < WaitLimit) begin
      @(negedge clk);
      edges++;
    end
    check(offer_at.exists(id) && last_beat_at.exists(id) && offer_at[id] > last_beat_at[id],
          $sformatf("read error case %0d: job not offered after its last beat", b_held));
    check(requests_of[id] == 2, $sformatf("read error case %0d: %0d read requests", b_held,
                                          requests_of[id]));

    drive.take = 1'b1;
    edges = 0;
    do begin
      @(negedge clk);
      edges++;
    end while (drive.take && edges < WaitLimit);
    check(!drive.take, "directed job not taken");
    drive.take = 1'b0;
    check(take_status.exists(id) && take_status[id] == ST_READ_ERROR, $sformatf(
          "read error case %0d: job not taken as READ_ERROR", b_held));
    drive.release_job = 1'b1;
    repeat (4) @(negedge clk);
    error_job = -1;
  endtask

  // Abort of a slot with A outstanding and B still on the request port. The
  // cancel must wait for the last beat of B, and B must still be requested.
  task automatic case_abort_reads();
    int id;
    id = directed_job(1, 1'b0);
    accept_credit = 1;
    beat_credit = 0;
    cancel_order.delete();
    directed_dispatch(id);
    wait_requests(id, 1);
    repeat (2) @(negedge clk);
    check(rd_req_valid && !rd_req_ready, "read of B not held on the request port");

    abort_context(1);
    repeat (HoldCycles) @(negedge clk);
    check(cancel_order.size() == 0, "abort case: cancel with reads open");

    accept_credit = 1;
    beat_credit = 2 * BeatsMax;
    wait_cancels(1);
    check(cancel_order.size() == 1 && cancel_order[0] == id && cancel_at[id] > last_beat_at[id],
          "abort case: cancel not after the last beat");
    check(requests_of[id] == 2, $sformatf("abort case: %0d read requests", requests_of[id]));
    check(!offer_at.exists(id), "abort case: aborted job offered");
  endtask

  // Two jobs of one context die together: the older with both reads
  // outstanding, the younger a secret job waiting for its key. The younger
  // cancel must wait behind the older one.
  task automatic case_abort_pair();
    int older;
    int younger;
    older = directed_job(2, 1'b0);
    younger = directed_job(2, 1'b1);
    accept_credit = 2;
    beat_credit = 0;
    cancel_order.delete();
    directed_dispatch(older);
    wait_requests(older, 2);
    directed_dispatch(younger);
    repeat (4) @(negedge clk);

    abort_context(2);
    repeat (HoldCycles) @(negedge clk);
    check(cancel_order.size() == 0, "abort pair case: cancel with reads open");

    beat_credit = 2 * BeatsMax;
    wait_cancels(2);
    check(cancel_order.size() == 2 && cancel_order[0] == older && cancel_order[1] == younger,
          "abort pair case: cancels out of order");
    check(cancel_at.exists(older) && cancel_at[older] > last_beat_at[older],
          "abort pair case: cancel not after the last beat");
  endtask

  // Aborts of two contexts in turn. The slot of context 0 dies first with
  // both reads outstanding, then the secret slot of context 3, which has
  // issued none. The second cancel must not wait for the reads of the first.
  // With older_reads set the slot with the reads is the older one.
  task automatic case_abort_turns(input bit older_reads);
    int reader;
    int waiter;
    longint abort_cycle;
    if (older_reads) begin
      reader = directed_job(0, 1'b0);
      waiter = directed_job(3, 1'b1);
    end else begin
      waiter = directed_job(3, 1'b1);
      reader = directed_job(0, 1'b0);
    end
    accept_credit = 2;
    beat_credit = 0;
    cancel_order.delete();
    if (older_reads) begin
      directed_dispatch(reader);
      wait_requests(reader, 2);
      directed_dispatch(waiter);
    end else begin
      directed_dispatch(waiter);
      directed_dispatch(reader);
      wait_requests(reader, 2);
    end
    repeat (4) @(negedge clk);

    abort_context(0);
    repeat (5) @(negedge clk);
    abort_cycle = cycle;
    abort_context(3);
    repeat (HoldCycles) @(negedge clk);
    check(cancel_order.size() == 1 && cancel_order[0] == waiter, $sformatf(
          "abort turns case %0d: cancel of context 3 held back by the reads of context 0",
          older_reads));
    check(cancel_at.exists(waiter) && cancel_at[waiter] <= abort_cycle + 2 * CancelSlack,
          $sformatf("abort turns case %0d: cancel of context 3 late", older_reads));

    beat_credit = 2 * BeatsMax;
    wait_cancels(2);
    check(cancel_order.size() == 2 && cancel_order[1] == reader, $sformatf(
          "abort turns case %0d: cancel of context 0 missing", older_reads));
    check(cancel_at.exists(reader) && cancel_at[reader] > last_beat_at[reader], $sformatf(
          "abort turns case %0d: cancel not after the last beat", older_reads));
  endtask

  task automatic run_directed();
    @(negedge clk);
    drive = '{default: '0};
    drive.cancel_ready = 1'b1;
    accept_credit = 0;
    beat_credit = 0;
    directed = 1'b1;
    repeat (4) @(negedge clk);

    case_read_error(1'b0);
    case_read_error(1'b1);
    case_abort_reads();
    case_abort_pair();
    case_abort_turns(1'b1);
    case_abort_turns(1'b0);

    repeat (20) @(negedge clk);
    check(
        reads.size() == 0 && !rd_req_valid && !job_valid && !cancel_valid &&
          int'(dut.u_slots.slot_state_q[0]) == 0 && int'(dut.u_slots.slot_state_q[1]) == 0,
        "slots not free after the directed cases");
    $display("directed cases: %0d jobs", next_directed - Jobs);
  endtask

  // RUN
  initial begin
    int idle;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // one reset in mid-traffic
    wait (jobs_made >= ResetAtJob);
    repeat ($urandom_range(20)) @(posedge clk);
    rst_n <= 1'b0;
    resets++;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // run until every job is released and the reads are drained
    idle = 0;
    while (idle < 100 && cycle < TimeoutCycles) begin
      @(posedge clk);
      if (jobs_made == Jobs && !disp_valid && staged_order.size() == 0 && core_job < 0 &&
          reads.size() == 0 && cancel_expect.size() == 0) begin
        idle++;
      end else begin
        idle = 0;
      end
    end
    check(cycle < TimeoutCycles, "timeout");
    check(
        disp_ready && !job_valid && !rd_req_valid && int'(dut.u_slots.slot_state_q[0]) == 0 &&
          int'(dut.u_slots.slot_state_q[1]) == 0 && !cancel_valid,
        "slots not free at the end");
    begin
      bit all_done;
      all_done = 1'b1;
      for (int i = 0; i < jobs_made; i++) begin
        all_done &= job_state[i] inside {JOB_RELEASED, JOB_CANCELLED, JOB_LOST};
      end
      check(all_done && jobs_made == Jobs, "every job released, cancelled or cut by reset");
    end
    check(
        swaps > 0 && (W <= 64 || big_powers > 0) && aborted_jobs > 0 && error_beats > 0 &&
          status_count[ST_RANGE_ERROR] > 0 && status_count[ST_ZERO_OPERAND] > 0 &&
          status_count[ST_READ_ERROR] > 0 && status_count[ST_KEY_ERROR] > 0 &&
          cancels > 0 && secret_cancels > 0 && cancel_stalls > 0 && dead_zero_checks > 0 &&
          dead_frees > 0 && reused_slots > 0 && same_cycle_takes > 0 && start_with_take > 0 &&
          errors_before_last > 0 && aborts_with_reads > 0,
        "coverage of the test mix");

    // directed cases on the idle unit
    run_directed();

    $display("W %0d: %0d jobs made, %0d dispatched, %0d taken, %0d released, %0d lost to reset", W,
             jobs_made, dispatched, taken_count, released, lost);
    $display("statuses: DONE %0d, RANGE %0d, ZERO %0d, READ_ERROR %0d, KEY_ERROR %0d",
             status_count[ST_DONE], status_count[ST_RANGE_ERROR], status_count[ST_ZERO_OPERAND],
             status_count[ST_READ_ERROR], status_count[ST_KEY_ERROR]);
    $display("%0d aborted, %0d cancels (%0d secret), %0d stalled cycles, %0d slots reused",
             aborted_jobs, cancels, secret_cancels, cancel_stalls, reused_slots);
    $display("%0d secret jobs, %0d grants, %0d key words, %0d key failures", secret_jobs,
             key_grants, key_words, key_fails);
    $display("%0d zeroizations checked, %0d after a cancel, %0d dead secret slots freed",
             zero_checks, dead_zero_checks, dead_frees);
    $display("%0d swaps, %0d powers of 64 or more, %0d streams, %0d restarts", swaps, big_powers,
             streams_checked, restarts);
    $display("%0d reads, %0d error beats (%0d with reads still open), %0d foreign beats", read_requests,
             error_beats, errors_before_last, foreign_beats);
    $display("%0d aborts with reads open, %0d take with release, %0d start with take",
             aborts_with_reads, same_cycle_takes, start_with_take);
    $display("longest wait of a cancel free to go: %0d cycles", cancel_wait_max);
    $display("kinds: %p", kind_count);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_slx_stage failed");
    $finish;
  end

endmodule
