// Vector-driven testbench of slx_core with stage and result-slot models.
module tb_slx_core
  import slx_pkg::*;
  import slx_core_pkg::*;
#(
    parameter int unsigned W = 64,
    parameter int unsigned NUM_CTX = 8
);

  // SIZES
  localparam int unsigned FieldWords = 2 * ((W + 2 + 127) / 128);
  localparam int unsigned SlotWords = 3 * FieldWords;
  localparam int unsigned AddrBits = $clog2(SlotWords);
  localparam int unsigned ValueBits = 128 * ((W + 127) / 128) + 128;
  localparam int unsigned SignedBits = 2 * ValueBits + 32;  // holds every product of the checks
  localparam int unsigned Slots = 2;  // result slots per core
  localparam int unsigned ResetCycles = 4;
  localparam int unsigned SweepLimit = 4096;
  localparam int unsigned AbortBound = 8;  // cycles from abort to a stopped job
  localparam int unsigned ZeroizeCycles = slx_core_pkg::slx_zeroize_cycles(W);
  localparam int unsigned ProtocolErrorLimit = 100;  // ends the run
  localparam int unsigned ShardBlock = 64;  // job lines

  localparam int unsigned OpXgcd = 32'(OP_XGCD);
  localparam int unsigned OpInv = 32'(OP_INV);

  typedef logic [ValueBits-1:0] value_t;
  typedef logic signed [SignedBits-1:0] signed_t;

  typedef enum int unsigned {
    KIND_PLAIN,
    KIND_ABORT_OWN,
    KIND_ABORT_OTHER,
    KIND_STAGE_STATUS,
    KIND_ABORT_SLOT
  } kind_e;

  // One vector line, its staging and its run. The class is local to the
  // testbench, so its name need not match the file.
  /* verilator lint_off DECLFILENAME */
  class slx_core_case;
    int unsigned line_number;
    string stimulus;
    kind_e kind;

    // vector fields
    int unsigned opcode;
    int unsigned ct;
    int unsigned width;
    value_t a;
    value_t b;
    int unsigned status;
    signed_t g;
    signed_t b_a;
    signed_t b_b;
    signed_t inv;
    int unsigned iterations;
    int unsigned power;
    int unsigned swap;

    // staging in the testbench
    slx_status_e op_status;
    int unsigned stage_power;
    bit stage_swap;
    value_t a0;
    value_t b0;
    int unsigned bitlen_a;
    int unsigned bitlen_b;
    value_t gcd;
    slx_staged_t staged;
    slx_status_e expected_status;
    bit expected_write;

    // run
    longint unsigned take_cycle;
    bit released;
    int unsigned streams;
    bit abort_late;
    string notes;
    int unsigned upsets;  // runs of this job given an upset
    int unsigned upsets_done;
    bit zeroize_failed;
  endclass
  /* verilator lint_on DECLFILENAME */

  // CLOCK AND RESET
  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // DEVICE UNDER TEST
  logic clear_done;
  logic busy;
  logic secret;
  logic [NUM_CTX-1:0] abort;
  logic job_valid;
  slx_staged_t job;
  logic job_take;
  logic word_start;
  logic word_valid;
  logic [63:0] word_a;
  logic [63:0] word_b;
  logic word_last;
  logic release_slot;
  logic res_slot_ready;
  logic res_wr_valid;
  logic [AddrBits-1:0] res_wr_addr;
  logic [63:0] res_wr_data;
  logic res_done_valid;
  slx_result_t res_done;
  logic res_done_ready;
  slx_dbg_req_t dbg_req;
  slx_dbg_rsp_t dbg_rsp;

  slx_core #(
      .W(W),
      .NUM_CTX(NUM_CTX)
  ) u_core (
      .clk_i(clk),
      .rst_ni(rst_n),
      .clear_done_o(clear_done),
      .busy_o(busy),
      .secret_o(secret),
      .abort_i(abort),
      .job_valid_i(job_valid),
      .job_i(job),
      .job_take_o(job_take),
      .word_start_o(word_start),
      .word_valid_i(word_valid),
      .word_a_i(word_a),
      .word_b_i(word_b),
      .word_last_i(word_last),
      .release_o(release_slot),
      .res_slot_ready_i(res_slot_ready),
      .res_wr_valid_o(res_wr_valid),
      .res_wr_addr_o(res_wr_addr),
      .res_wr_data_o(res_wr_data),
      .res_done_valid_o(res_done_valid),
      .res_done_o(res_done),
      .res_done_ready_i(res_done_ready),
      .dbg_req_i(dbg_req),
      .dbg_rsp_o(dbg_rsp)
  );

  // OPTIONS
  string vector_path;
  int unsigned max_jobs;
  int unsigned min_width;  // jobs narrower than this are skipped
  int unsigned shards;  // blocks of ShardBlock job lines are dealt to the shards in turn
  int unsigned shard;
  int unsigned seed;
  int unsigned backpressure;
  int unsigned fixed_latency;  // 0 draws 1 to 4 per stream
  int unsigned abort_test;
  int unsigned ct_check;
  int unsigned resets;  // resets in mid-job
  int unsigned show_limit;
  int unsigned watchdog_limit;
  int unsigned upset_runs;  // runs of each job whose u gets a flipped bit
  int unsigned halt_rate;  // a halt about once in this many job cycles, 0 for none
  string trace_path;  // model trace of the readouts, keyed by vector line and count
  int unsigned upset_port;  // XGCD jobs flip a word at the result port instead
  int unsigned upset_ctl;  // jobs flip a bit of delta in their first update instead
  int unsigned secret_jobs;  // every job is secret

  // RANDOM NUMBERS
  int unsigned random_state;

  function automatic int unsigned next_random();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  function automatic int unsigned random_below(input int unsigned limit);
    return next_random() % limit;
  endfunction

  function automatic logic [63:0] random_word();
    return {next_random(), next_random()};
  endfunction

  // EXACT ARITHMETIC
  function automatic int unsigned trailing_zeros(input value_t value);
    for (int unsigned i = 0; i < ValueBits; i++) if (value[i]) return i;
    return ValueBits;
  endfunction

  function automatic int unsigned bit_length(input value_t value);
    for (int i = ValueBits - 1; i >= 0; i--) if (value[i]) return i + 1;
    return 0;
  endfunction

  function automatic value_t gcd(input value_t x, input value_t y);
    value_t remainder;
    while (y != 0) begin
      remainder = x % y;
      x = y;
      y = remainder;
    end
    return x;
  endfunction

  function automatic signed_t signed_value(input int unsigned sign, input value_t magnitude);
    signed_t value = signed_t'({1'b0, magnitude});
    return (sign != 0) ? -value : value;
  endfunction

  function automatic string show_signed(input signed_t value);
    signed_t magnitude = (value < 0) ? -value : value;
    return (value < 0) ? $sformatf("-%0h", magnitude) : $sformatf("%0h", magnitude);
  endfunction

  function automatic string opcode_name(input int unsigned opcode);
    string name = (opcode == OpInv) ? "INV" : "XGCD";
    return name;
  endfunction

  function automatic int unsigned field_words(input int unsigned width);
    return slx_field_bytes(width) / 8;
  endfunction

  // STAGING
  // Follows the staging steps of the reduction algorithm note, including the
  // substitute pair a0 = b0 = 1 after an operand error.
  function automatic void stage_case(input slx_core_case c);
    value_t a = c.a;
    value_t b = c.b;
    value_t exchange;

    if ((a >> c.width) != 0 || (b >> c.width) != 0) c.op_status = ST_RANGE_ERROR;
    else if (a == 0 || b == 0) c.op_status = ST_ZERO_OPERAND;
    else c.op_status = ST_DONE;

    if (c.op_status != ST_DONE) begin
      c.stage_power = 0;
      c.stage_swap = 1'b0;
      c.a0 = 1;
      c.b0 = 1;
      c.gcd = 0;
      c.expected_status = c.op_status;
    end else begin
      c.stage_power = (trailing_zeros(a) < trailing_zeros(b)) ? trailing_zeros(a) :
          trailing_zeros(b);
      a = a >> c.stage_power;
      b = b >> c.stage_power;
      c.stage_swap = !b[0];
      if (c.stage_swap) begin
        exchange = a;
        a = b;
        b = exchange;
      end
      c.a0  = a;
      c.b0  = b;
      c.gcd = gcd(c.a, c.b);
      if (c.opcode == OpInv && c.gcd != 1) c.expected_status = ST_NOT_INVERTIBLE;
      else c.expected_status = ST_DONE;
    end
    c.bitlen_a = bit_length(c.a0);
    c.bitlen_b = bit_length(c.b0);

    c.staged.job.ctx = CtxBits'(random_below(NUM_CTX));
    c.staged.job.sq_index = IndexBits'(next_random());
    c.staged.job.seq = IndexBits'(next_random());
    c.staged.job.opcode = slx_opcode_e'(c.opcode);
    c.staged.job.ct = c.ct[0];
    c.staged.job.secret = secret_jobs != 0;
    c.staged.job.irq = 1'(next_random());
    c.staged.job.width = WidthBits'(c.width);
    c.staged.job.key_handle = next_random();
    c.staged.job.tag = random_word();
    c.staged.job.a_addr = random_word() & ~64'hf;
    c.staged.job.b_addr = random_word() & ~64'hf;
    c.staged.job.res_addr = random_word() & ~64'hf;
    c.staged.job.status = ST_DONE;
    c.staged.power = PowerBits'(c.stage_power);
    c.staged.swap = c.stage_swap;
    c.staged.bitlen_a = WidthBits'(c.bitlen_a);
    c.staged.bitlen_b = WidthBits'(c.bitlen_b);
    c.staged.op_status = c.op_status;

    c.expected_write = (c.expected_status == ST_DONE) || (c.expected_status == ST_NOT_INVERTIBLE) ||
        (c.ct != 0);
  endfunction

  // VECTOR FILE
  int vector_file;
  int unsigned line_count;
  int unsigned jobs_read;
  int unsigned job_lines;
  bit file_done;

  function automatic slx_core_case read_case();
    string text;
    int fields;
    int unsigned opcode, ct, width, status, sign_a, sign_b, iterations, power, swap;
    int unsigned file_width;
    value_t a, b, g, mag_a, mag_b, inv;
    slx_core_case c;

    while (jobs_read < max_jobs && !$feof(
        vector_file
    )) begin
      if ($fgets(text, vector_file) == 0) break;
      line_count++;
      // A "# W" header line names the build width the file was written for.
      if ($sscanf(text, "# W %h", file_width) == 1 && file_width != W) begin
        c = new();
        c.line_number = line_count;
        c.stimulus = text;
        c.notes = $sformatf("vector file is for W = %0d, the build is W = %0d", file_width, W);
        jobs_read++;
        return c;
      end
      fields = $sscanf(
          text,
          "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
          opcode,
          ct,
          width,
          a,
          b,
          status,
          g,
          sign_a,
          mag_a,
          sign_b,
          mag_b,
          inv,
          iterations,
          power,
          swap
      );
      if (fields <= 0 || (fields == 15 && width < min_width)) continue;
      job_lines++;
      if ((job_lines - 1) / ShardBlock % shards != shard) continue;
      jobs_read++;
      c = new();
      c.line_number = line_count;
      c.kind = KIND_PLAIN;
      c.stimulus = $sformatf("%0h %0h %0h %0h %0h", opcode, ct, width, a, b);
      if (fields != 15 || !(opcode inside {OpXgcd, OpInv}) || ct > 1 || width == 0 ||
          width > W) begin
        c.notes = $sformatf("unusable vector line (%0d fields, build width %0d)", fields, W);
        return c;
      end
      c.opcode = opcode;
      c.ct = ct;
      c.width = width;
      c.a = a;
      c.b = b;
      c.status = status;
      c.g = signed_t'({1'b0, g});
      c.b_a = signed_value(sign_a, mag_a);
      c.b_b = signed_value(sign_b, mag_b);
      c.inv = signed_t'({1'b0, inv});
      c.iterations = iterations;
      c.power = power;
      c.swap = swap;
      stage_case(c);

      // The vector file and the testbench's own staging must agree.
      if (c.expected_status != slx_status_e'(status))
        c.notes = $sformatf("vector status %02h, staging gives %02h", status, c.expected_status);
      else if (c.op_status == ST_DONE && (power != c.stage_power || swap != 32'(c.stage_swap)))
        c.notes = $sformatf(
            "vector power %0h swap %0h, staging gives %0h %0h",
            power,
            swap,
            c.stage_power,
            c.stage_swap
        );
      return c;
    end
    file_done = 1'b1;
    return null;
  endfunction

  // RESULTS
  int unsigned passed;
  int unsigned failed;
  int unsigned shown;
  int unsigned protocol_errors;
  longint unsigned cycle;
  longint unsigned busy_cycles;
  longint unsigned sweep_start;
  longint unsigned reset_cycle;
  bit reset_request;
  int unsigned resets_done;
  int unsigned jobs_dropped;

  // constant-time cycle counts, keyed by opcode and width
  longint unsigned ct_cycles[int unsigned];
  int unsigned ct_jobs[int unsigned];
  int unsigned ct_operand_errors[int unsigned];
  int unsigned ct_first_line[int unsigned];

  int unsigned kind_jobs[5];
  int unsigned upsets_applied;

  // fast-mode statistics per opcode
  longint unsigned fast_iterations[3];
  longint unsigned fast_cycles[3];
  longint unsigned fast_width[3];
  int unsigned fast_jobs[3];

  function automatic void protocol_error(input string what);
    failed++;
    protocol_errors++;
    if (protocol_errors >= ProtocolErrorLimit) finished = 1'b1;
    if (shown < show_limit) begin
      shown++;
      $display("FAIL cycle %0d: %s", cycle, what);
    end
  endfunction

  // The CPA lanes hold no word in the first cycle after a reset, before any
  // clock edge has loaded their pipelines.
  function automatic void check_after_reset();
    if (u_core.u_cpa.u_lane_a.valid_o !== 1'b0 || u_core.u_cpa.u_lane_b.valid_o !== 1'b0 ||
        u_core.u_cpa.u_lane_a.first_o !== 1'b0 || u_core.u_cpa.u_lane_b.first_o !== 1'b0 ||
        u_core.u_cpa.u_lane_a.last_o !== 1'b0 || u_core.u_cpa.u_lane_b.last_o !== 1'b0)
      protocol_error("CPA lane output flags set in the first cycle after reset");
  endfunction

  // RESULT SLOT
  logic [63:0] slot_image[SlotWords];
  bit slot_written[SlotWords];
  bit slot_open;
  int unsigned drain_timers[$];

  function automatic void open_slot();
    slot_open = 1'b1;
    for (int unsigned i = 0; i < SlotWords; i++) begin
      slot_image[i]   = random_word();
      slot_written[i] = 1'b0;
    end
  endfunction

  function automatic void close_slot();
    if (slot_open) drain_timers.push_back(backpressure != 0 ? random_below(40) : 0);
    slot_open = 1'b0;
    for (int unsigned i = 0; i < SlotWords; i++) slot_written[i] = 1'b0;
  endfunction

  function automatic signed_t field_value(input int unsigned field, input int unsigned words);
    signed_t value = '0;
    for (int unsigned i = 0; i < words; i++) value[64*i+:64] = slot_image[field*FieldWords+i];
    if (value[64*words-1]) value = value | (~signed_t'(0) << (64 * words));
    return value;
  endfunction

  function automatic bit field_complete(input int unsigned field, input int unsigned words);
    for (int unsigned i = 0; i < words; i++) if (!slot_written[field*FieldWords+i]) return 1'b0;
    return 1'b1;
  endfunction

  // RESULT CHECK
  function automatic void check_result(input slx_core_case c, input slx_result_t result);
    string problems = c.notes;
    string expected;
    string seen;
    int unsigned words = field_words(c.width);
    int unsigned fields = (c.opcode == OpInv) ? 1 : 3;
    bit check_values = (c.kind == KIND_PLAIN) || (c.kind == KIND_ABORT_OTHER);
    signed_t seen_field[3];
    signed_t expected_field[3];
    signed_t a = signed_t'({1'b0, c.a});
    signed_t b = signed_t'({1'b0, c.b});
    int unsigned key = 32'(c.staged.job.secret) * 32'h10_0000 + c.opcode * 65536 + c.width;
    longint unsigned cycles = cycle - c.take_cycle;

    expected_field[0] = (c.opcode == OpInv) ? c.inv : c.g;
    expected_field[1] = c.b_a;
    expected_field[2] = c.b_b;
    for (int unsigned f = 0; f < 3; f++) seen_field[f] = field_value(f, words);

    // handshake and token
    if (!c.released) problems = {problems, " stage slot not released by res_done;"};
    if (c.abort_late)
      problems = {problems, $sformatf(" no res_done within %0d cycles of abort;", AbortBound)};
    if (result.job != c.staged.job) problems = {problems, " job token changed;"};
    if (result.rerun != (c.upsets != 0))
      problems = {problems, (c.upsets != 0) ? " rerun not set;" : " rerun set;"};
    if (result.status != c.expected_status) problems = {problems, " status;"};
    if (result.write_data != c.expected_write) problems = {problems, " write_data;"};

    // vector comparison
    if (c.staged.job.secret && result.iterations != 0)
      problems = {problems, " secret job with an iteration count;"};
    if (check_values && !c.staged.job.secret && result.iterations != c.iterations)
      problems = {problems, " iterations;"};
    if (check_values && c.expected_write) begin
      for (int unsigned f = 0; f < fields; f++) begin
        if (!field_complete(f, words))
          problems = {problems, $sformatf(" field %0d not fully written;", f)};
        else if (seen_field[f] != expected_field[f])
          problems = {problems, $sformatf(" field %0d;", f)};
      end
    end

    // exact arithmetic on the words seen, independent of the vector file
    if (check_values && result.status == ST_DONE && result.write_data && c.opcode == OpXgcd) begin
      if (seen_field[0] != signed_t'({1'b0, c.gcd})) problems = {problems, " g is not the gcd;"};
      if (seen_field[1] * a + seen_field[2] * b != seen_field[0])
        problems = {problems, " b_a*A + b_b*B != g;"};
    end
    if (check_values && result.status == ST_DONE && result.write_data && c.opcode == OpInv) begin
      if (seen_field[0] < 0 || seen_field[0] >= b)
        problems = {problems, " inverse outside [0, M);"};
      else if ((seen_field[0] * a) % b != ((b == 1) ? 0 : 1))
        problems = {problems, " inverse times x is not 1 mod M;"};
    end
    if (check_values && result.status == ST_NOT_INVERTIBLE && result.write_data &&
        (c.gcd == 1 || seen_field[0] != signed_t'({1'b0, c.gcd})))
      problems = {problems, " not-invertible field is not the gcd;"};
    if (check_values && result.write_data &&
        (result.status == ST_ZERO_OPERAND || result.status == ST_RANGE_ERROR)) begin
      for (int unsigned f = 0; f < fields; f++)
      if (seen_field[f] != 0) problems = {problems, $sformatf(" field %0d not zero;", f)};
    end

    // constant-time cycle count
    if (ct_check != 0 && c.ct != 0 && c.kind == KIND_PLAIN) begin
      if (!ct_cycles.exists(key)) begin
        ct_cycles[key] = cycles;
        ct_jobs[key] = 0;
        ct_operand_errors[key] = 0;
        ct_first_line[key] = c.line_number;
      end else if (ct_cycles[key] != cycles) begin
        problems = {
          problems,
          $sformatf(
              " took %0d cycles, line %0d took %0d;", cycles, ct_first_line[key], ct_cycles[key]
          )
        };
      end
      ct_jobs[key]++;
      if (c.op_status != ST_DONE) ct_operand_errors[key]++;
    end
    if (c.ct == 0 && c.kind == KIND_PLAIN && c.expected_status inside {ST_DONE, ST_NOT_INVERTIBLE})
    begin
      fast_iterations[c.opcode] += 64'(c.iterations);
      fast_cycles[c.opcode] += cycles;
      fast_width[c.opcode] += 64'(c.width);
      fast_jobs[c.opcode]++;
    end

    if (c.upsets_done != c.upsets)
      problems = {problems, $sformatf(" %0d of %0d upsets applied;", c.upsets_done, c.upsets)};
    else if (c.upsets != 0) upsets_applied++;
    kind_jobs[c.kind]++;
    if (problems == "") begin
      passed++;
      return;
    end
    failed++;
    if (shown >= show_limit) return;
    shown++;

    expected = $sformatf("status %02h write %0d", c.expected_status, c.expected_write);
    seen = $sformatf("status %02h write %0d", result.status, result.write_data);
    if (check_values) begin
      expected = {expected, $sformatf(" iterations %0h", c.iterations)};
      seen = {seen, $sformatf(" iterations %0h", result.iterations)};
      for (int unsigned f = 0; f < fields; f++) begin
        expected = {expected, $sformatf(" f%0d %s", f, show_signed(expected_field[f]))};
        seen = {seen, $sformatf(" f%0d %s", f, show_signed(seen_field[f]))};
      end
    end
    $display("FAIL line %0d (%s): %s", c.line_number, c.kind.name(), c.stimulus);
    $display("  expected: %s", expected);
    $display("  seen:     %s", seen);
    $display("  %s", problems);
  endfunction

  // ZEROIZATION
  // Macros name the registers of one Bezout variable or CPA lane, because a
  // function cannot take an instance.
  `define BEZOUT_HOLDS_DATA(index) \
    (u_core.u_red.gen_bezout[index].u_var.sum_q != '0 || \
     u_core.u_red.gen_bezout[index].u_var.carry_q != '0)
  `define LANE_HOLDS_DATA(lane) \
    (lane.saved_q != '0 || lane.pair_sum_q != '0 || lane.pair_carry_q != '0 || \
     lane.low0_q != '0 || lane.low1_q != '0 || lane.high0_q != '0 || lane.high1_q != '0 || \
     lane.carry_q || lane.word_q != '0 || lane.cin0_q || lane.cin1_q)

  // Lists the core registers that still hold data when a secret job's
  // result is first offered.
  function automatic string zeroize_problems();
    string found = "";
    if (u_core.u_red.a0_q != '0 || u_core.u_red.b0_q != '0) found = {found, " a0/b0"};
    if (u_core.u_red.a3_q != '0 || u_core.u_red.b3_q != '0) found = {found, " 3a0/3b0"};
    if (u_core.u_red.ab_sum_q != '0 || u_core.u_red.ab_carry_q != '0) found = {found, " a/b"};
    if (`BEZOUT_HOLDS_DATA(0)) found = {found, " u"};
    if (`BEZOUT_HOLDS_DATA(1)) found = {found, " y"};
    if (`BEZOUT_HOLDS_DATA(2)) found = {found, " m"};
    if (`BEZOUT_HOLDS_DATA(3)) found = {found, " n"};
    if (u_core.u_red.zero_q != '0) found = {found, " zero flags"};
    if (u_core.u_ctl.delta_q != '0 || u_core.u_ctl.zero_seen_q) found = {found, " delta"};
    if (u_core.u_ctl.kb0_q != '0 || u_core.u_ctl.neg_vb0_q != '0) found = {found, " k tables"};
    if (u_core.u_cpa.previous_a_q != '0 || u_core.u_cpa.previous_b_q != '0 ||
        u_core.u_cpa.out_a_q != '0 || u_core.u_cpa.out_b_q != '0)
      found = {found, " cpa output"};
    if (u_core.u_cpa.load_top_a_q || u_core.u_cpa.load_top_b_q || u_core.u_cpa.modulus_top_q ||
        u_core.u_cpa.sign_a_q || u_core.u_cpa.sign_b_q || u_core.u_cpa.unit_one_q ||
        u_core.u_cpa.unit_minus_q)
      found = {found, " cpa flags"};
    if (u_core.u_cpa.bit_shift_q != '0 || u_core.u_cpa.negate_q || u_core.u_cpa.minus_a_q ||
        u_core.u_cpa.double_b_q || u_core.u_cpa.modulus_a_q)
      found = {found, " cpa pass setup"};
    foreach (u_core.u_cpa.u_buffer.storage_q[e])
    if (u_core.u_cpa.u_buffer.storage_q[e] != '0) begin
      found = {found, $sformatf(" buffer[%0d]", e)};
      break;
    end
    if (`LANE_HOLDS_DATA(u_core.u_cpa.u_lane_a)) found = {found, " lane A"};
    if (`LANE_HOLDS_DATA(u_core.u_cpa.u_lane_b)) found = {found, " lane B"};
    if (u_core.u_chk.res_sum_q != '0 || u_core.u_chk.res_carry_q != '0)
      found = {found, " residues"};
    if (u_core.u_chk.port_sum_q != '0 || u_core.u_chk.port_carry_q != '0 ||
        u_core.u_chk.written_q != '0)
      found = {found, " port residues"};
    if (u_core.u_chk.low0_q != '0 || u_core.u_chk.low1_q != '0 || u_core.u_chk.high0_q != '0 ||
        u_core.u_chk.high1_q != '0 || u_core.u_chk.resolved_q != '0)
      found = {found, " resolver"};
    if (u_core.u_chk.binary_q != '0 || u_core.u_chk.digits_u_q != '0 ||
        u_core.u_chk.digits_m_q != '0 || u_core.u_chk.times_a0_q != '0 ||
        u_core.u_chk.times_b0_q != '0 || u_core.u_chk.product_sum_q != '0 ||
        u_core.u_chk.product_carry_q != '0)
      found = {found, " product"};
    if (u_core.u_chk.exponent_q != '0 || u_core.u_chk.sign_q) found = {found, " checker flags"};
    if (u_core.u_seq.job_q.power != '0 || u_core.u_seq.job_q.swap ||
        u_core.u_seq.job_q.bitlen_a != '0 || u_core.u_seq.job_q.bitlen_b != '0)
      found = {found, " stage facts"};
    if (u_core.u_seq.sign_r_q || u_core.u_seq.invertible_q || u_core.u_seq.sign_c_q ||
        u_core.u_seq.source_q != '0 || u_core.u_seq.k_q != '0)
      found = {found, " sequencer signs"};
    if (u_core.u_seq.count1_q != '0 || u_core.u_seq.count2_q != '0 ||
        u_core.u_seq.iter1_q != '0 || u_core.u_seq.iter2_q != '0 || u_core.u_seq.zero1_q ||
        u_core.u_seq.zero2_q)
      found = {found, " counts"};
    return found;
  endfunction

  `undef BEZOUT_HOLDS_DATA
  `undef LANE_HOLDS_DATA

  // STAGE AND RESULT MODELS
  slx_core_case offered;
  slx_core_case taken;
  slx_core_case streamed;
  slx_core_case in_flight[$];
  slx_core_case abort_case;
  bit swept;
  bit finished;
  int unsigned offer_gap;
  int unsigned stream_index;
  longint unsigned stream_first_cycle;
  bit stream_active;
  longint unsigned abort_cycle;
  int unsigned abort_target;
  bit abort_pending;
  bit abort_raised;
  longint unsigned abort_deadline;
  bit abort_own;
  int unsigned slot_aborts;
  longint unsigned last_progress;
  bit done_waiting;
  slx_result_t done_held;

  function automatic slx_staged_t random_staged();
    slx_staged_t value;
    for (int unsigned i = 0; i < $bits(slx_staged_t); i += 32) value[i+:32] = next_random();
    return value;
  endfunction

  // Chooses what the abort test does with the next job.
  function automatic void plan_abort(input slx_core_case c);
    int unsigned span = (c.ct != 0) ? slx_ct_iterations(c.width) : c.iterations;
    int unsigned plan = random_below(8);
    if (c.notes != "") return;
    case (plan % 4)
      0: begin
        if (c.expected_write && span >= 2) begin
          c.kind = KIND_ABORT_OWN;
          c.expected_status = ST_ABORTED;
          c.expected_write = 1'b0;
        end
      end
      1: if (NUM_CTX > 1 && c.expected_write && span >= 2) c.kind = KIND_ABORT_OTHER;
      2: begin
        c.kind = KIND_STAGE_STATUS;
        c.staged.op_status = (plan == 2) ? ST_ABORTED : ST_READ_ERROR;
        c.expected_status = c.staged.op_status;
        c.expected_write = 1'b0;
      end
      // The result slot stays closed after the reduction, and the abort
      // arrives while the job waits for it.
      3: begin
        if (c.expected_write) begin
          c.kind = KIND_ABORT_SLOT;
          c.expected_status = ST_ABORTED;
          c.expected_write = 1'b0;
        end
      end
      default: ;
    endcase
  endfunction

  // A checker mismatch reruns the job once, and a second one ends it with
  // FAULT and no result written.
  function automatic void plan_upset(input slx_core_case c);
    c.upsets = upset_runs;
    if (upset_runs >= 2) begin
      c.expected_status = ST_FAULT;
      c.expected_write  = 1'b0;
    end
  endfunction

  /* verilator lint_off BLKSEQ */
  // UPSET
  bit ctl_flipped;  // delta already flipped in this run
  bit ctl_quiet;  // assertions off until the rerun's INIT
  bit ctl_flipped_once;  // assertions to be turned on again

  // Bit 0 of u's sum flips in the hold after the reduction, so the final
  // coefficient of a0 is off by one and the Bezout identity cannot hold.
  // With +UPSET_PORT, an XGCD job instead has bit 0 of the CPA output
  // register flipped on the first word of its coefficient pass, after the
  // lane fold and before the result port.
  // With +UPSET_CTL, bit 0 of delta flips in the first update of each run,
  // which only the parity check of slx_ctl sees.
  always @(negedge clk) begin
    if (ctl_quiet && u_core.u_seq.state_q.name() == "SQ_INIT") ctl_quiet = 1'b0;
    if (!ctl_quiet && ctl_flipped_once && u_core.u_seq.state_q.name() == "SQ_ITER") begin
      ctl_flipped_once = 1'b0;
      $asserton;
    end
    if (taken != null && taken.upsets_done < taken.upsets) begin
      if (upset_ctl != 0) begin
        if (u_core.u_seq.state_q.name() != "SQ_ITER") ctl_flipped = 1'b0;
        else if (!ctl_flipped) begin
          // The upset flag stays set until the rerun's INIT, and Verilator
          // takes no scope for assertion control, so every assertion is off
          // from the flip to the rerun's first update.
          $assertoff;
          ctl_quiet = 1'b1;
          ctl_flipped_once = 1'b1;
          u_core.u_ctl.delta_q[0] = !u_core.u_ctl.delta_q[0];
          ctl_flipped = 1'b1;
          taken.upsets_done++;
        end
      end else if (upset_port != 0 && taken.opcode == OpXgcd) begin
        if (u_core.u_cpa.out_valid_q && u_core.u_cpa.write_q && u_core.u_cpa.count_q == '0 &&
            u_core.u_cpa.pass_q == slx_core_pkg::PASS_COEF) begin
          u_core.u_cpa.out_a_q[0] = !u_core.u_cpa.out_a_q[0];
          taken.upsets_done++;
        end
      end else if (u_core.u_seq.state_q.name() == "SQ_POST_HOLD") begin
        u_core.u_red.gen_bezout[0].u_var.sum_q[0] = !u_core.u_red.gen_bezout[0].u_var.sum_q[0];
        taken.upsets_done++;
      end
    end
  end

  // DEBUG WINDOW
  // With +HALT=N the core is halted about once in N cycles of a job. Each
  // halt reads the whole state, checks both Bezout identities in exact
  // arithmetic, and then steps or resumes. Steps are checked by the count,
  // and the job's result by the vector file as for any job.
  typedef enum int unsigned {
    DBG_RUN,
    DBG_WAIT,
    DBG_READ,
    DBG_STEP
  } dbg_phase_e;

  localparam int unsigned DbgWords = (W + 5 + 31) / 32 + 1;  // words of a pair, with a sign word
  localparam int unsigned DbgReads = 6 * DbgWords + 6;
  localparam int unsigned DbgWaitLimit = 400;

  dbg_phase_e dbg_phase;
  int unsigned dbg_index;  // position in the read list
  int unsigned dbg_wait;
  bit dbg_fresh;  // a select was driven at the last edge
  bit dbg_count_known;
  logic [31:0] dbg_count_expected;
  logic [31:0] dbg_words[6][DbgWords];
  logic [31:0] dbg_extra[6];  // a word 255, delta words 0 and 1, count, job, reserved code
  int unsigned halts_done;
  int unsigned steps_done;
  int unsigned reads_done;

  function automatic void dbg_read_target(input int unsigned index, output int unsigned code,
                                          output int unsigned word);
    if (index < 6 * DbgWords) begin
      code = index / DbgWords;
      word = index % DbgWords;
    end else begin
      unique case (index - 6 * DbgWords)
        0: begin
          code = 0;
          word = 255;
        end
        1: begin
          code = 6;
          word = 0;
        end
        2: begin
          code = 6;
          word = 1;
        end
        3: begin
          code = 7;
          word = 0;
        end
        4: begin
          code = 8;
          word = 0;
        end
        default: begin
          code = 9 + index % 7;
          word = 0;
        end
      endcase
    end
  endfunction

  function automatic signed_t dbg_value(input int unsigned code);
    signed_t value = '0;
    for (int unsigned k = 0; k < DbgWords; k++) value[32*k+:32] = dbg_words[code][k];
    if (dbg_words[code][DbgWords-1][31]) value = value | (~signed_t'(0) << (32 * DbgWords));
    return value;
  endfunction

  string trace[string];
  int unsigned traced;  // readouts compared with the trace

  function automatic void load_trace();
    int file = $fopen(trace_path, "r");
    string text;
    int unsigned line, count, split;
    if (file == 0) $fatal(1, "cannot open trace file '%s' (+TRACE=file)", trace_path);
    while ($fgets(text, file) != 0) begin
      if ($sscanf(text, "%d %d", line, count) != 2) continue;
      split = 0;
      for (int spaces = 0; split < text.len() && spaces < 2; split++) begin
        if (text[split] == " ") spaces++;
      end
      trace[$sformatf("%0d %0d", line, count)] = text.substr(split, text.len() - 2);
    end
    $fclose(file);
    $display("trace: %0d states from %s", trace.num(), trace_path);
  endfunction

  function automatic void dbg_check_trace(input signed_t a, input signed_t b, input signed_t u,
                                          input signed_t y, input signed_t m, input signed_t n);
    localparam int unsigned Bits = 32 * DbgWords;
    string key = $sformatf("%0d %0d", taken.line_number, dbg_extra[3]);
    string seen = $sformatf(
        "%h %h %h %h %h %h %h",
        a[Bits-1:0],
        b[Bits-1:0],
        u[Bits-1:0],
        y[Bits-1:0],
        m[Bits-1:0],
        n[Bits-1:0],
        dbg_extra[1]
    );
    if (!trace.exists(key)) begin
      protocol_error($sformatf("line %0d: no model state for count %0d", taken.line_number,
                               dbg_extra[3]));
    end else if (trace[key] != seen) begin
      protocol_error($sformatf("line %0d count %0d: readout differs from the model",
                               taken.line_number, dbg_extra[3]));
      $display("  model:   %s", trace[key]);
      $display("  readout: %s", seen);
    end
    traced++;
  endfunction

  function automatic void dbg_check_state();
    signed_t a = dbg_value(0), b = dbg_value(1), u = dbg_value(2);
    signed_t y = dbg_value(3), m = dbg_value(4), n = dbg_value(5);
    signed_t a0 = signed_t'({1'b0, taken.a0});
    signed_t b0 = signed_t'({1'b0, taken.b0});
    logic [31:0] sign_a = {32{dbg_words[0][DbgWords-1][31]}};
    logic [31:0] job_word = 32'({taken.staged.job.ct, 4'(taken.staged.job.opcode),
                                 taken.staged.job.ctx});
    reads_done++;
    if (u * a0 + m * b0 != a)
      protocol_error($sformatf("line %0d: readout a %s, u*a0 + m*b0 differs", taken.line_number,
                               show_signed(a)));
    if (y * a0 + n * b0 != b)
      protocol_error($sformatf("line %0d: readout b %s, y*a0 + n*b0 differs", taken.line_number,
                               show_signed(b)));
    if (dbg_words[0][DbgWords-1] != sign_a || dbg_extra[0] != sign_a)
      protocol_error("readout of a above the pair is not its sign");
    if (dbg_extra[2] != {32{dbg_extra[1][31]}}) protocol_error("delta word 1 is not its sign");
    if (dbg_count_known && dbg_extra[3] != dbg_count_expected)
      protocol_error($sformatf("line %0d: count %0d after a step, expected %0d",
                               taken.line_number, dbg_extra[3], dbg_count_expected));
    if (dbg_extra[4] != job_word) protocol_error("job readout differs from the staged job");
    if (dbg_extra[5] != 0) protocol_error("a reserved register code reads other than zero");
    if (trace_path != "") dbg_check_trace(a, b, u, y, m, n);
  endfunction

  function automatic void dbg_select(input int unsigned index);
    int unsigned code, word;
    dbg_read_target(index, code, word);
    dbg_req.code <= 4'(code);
    dbg_req.word <= 8'(word);
    dbg_req.select <= 1'b1;
    dbg_index = index;
    dbg_fresh = 1'b1;
    dbg_wait = 0;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dbg_req <= '0;
      dbg_phase = DBG_RUN;
      dbg_count_known = 1'b0;
    end else if (halt_rate != 0) begin
      automatic bit run_over = taken == null || dbg_rsp.state >= 4'd6;
      dbg_req.select <= 1'b0;
      dbg_wait++;
      unique case (dbg_phase)
        DBG_RUN: begin
          if (taken != null && busy && dbg_rsp.state <= 4'd5 && random_below(halt_rate) == 0) begin
            dbg_req.halt <= 1'b1;
            dbg_phase = DBG_WAIT;
            dbg_wait = 0;
            dbg_count_known = 1'b0;
          end
        end
        DBG_WAIT: begin
          if (dbg_rsp.halted) begin
            if (dbg_rsp.state != 4'd5) protocol_error("halted outside ITER");
            halts_done++;
            dbg_select(0);
            dbg_phase = DBG_READ;
          end else if (run_over || dbg_wait > DbgWaitLimit) begin
            dbg_req.halt <= 1'b0;
            dbg_phase = DBG_RUN;
          end
        end
        DBG_READ: begin
          automatic int unsigned code, word;
          if (!dbg_rsp.halted) begin
            if (abort_test == 0) protocol_error("halted dropped during a readout");
            dbg_req.halt <= 1'b0;
            dbg_phase = DBG_RUN;
          end else if (dbg_fresh) begin
            dbg_fresh = 1'b0;
          end else if (dbg_rsp.ready) begin
            dbg_read_target(dbg_index, code, word);
            if (code < 6 && word < DbgWords) dbg_words[code][word] = dbg_rsp.data;
            else dbg_extra[dbg_index-6*DbgWords] = dbg_rsp.data;
            if (dbg_index + 1 < DbgReads) begin
              dbg_select(dbg_index + 1);
            end else begin
              dbg_check_state();
              dbg_count_expected = dbg_extra[3] + 32'd1;
              if (random_below(4) != 0) begin
                dbg_req.step <= 1'b1;
                dbg_phase = DBG_STEP;
              end else begin
                dbg_req.halt <= 1'b0;
                dbg_phase = DBG_RUN;
              end
            end
          end else if (dbg_wait > 256) begin
            protocol_error("readout not ready within 256 cycles");
            dbg_req.halt <= 1'b0;
            dbg_phase = DBG_RUN;
          end
        end
        DBG_STEP: begin
          if (dbg_rsp.step_taken) begin
            dbg_req.step <= 1'b0;
            steps_done++;
            dbg_count_known = 1'b1;
            dbg_phase = DBG_WAIT;
            dbg_wait = 0;
          end else if (run_over) begin
            dbg_req.step <= 1'b0;
            dbg_req.halt <= 1'b0;
            dbg_phase = DBG_RUN;
          end
        end
        default: ;
      endcase
    end
  end

  // The models keep their own state in blocking assignments, in the order of
  // the checks below, and drive the core's inputs with nonblocking ones.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      if (clk && (job_take || word_start || release_slot || res_wr_valid || res_done_valid))
        protocol_error("core output active in reset");
      jobs_dropped += in_flight.size() + ((offered != null) ? 1 : 0);
      abort <= '0;
      job_valid <= 1'b0;
      job <= random_staged();
      word_valid <= 1'b0;
      word_last <= 1'b0;
      word_a <= random_word();
      word_b <= random_word();
      res_slot_ready <= 1'b0;
      res_done_ready <= 1'b0;
      offered = null;
      taken = null;
      streamed = null;
      abort_case = null;
      in_flight.delete();
      drain_timers.delete();
      slot_open = 1'b0;
      stream_active = 1'b0;
      abort_pending = 1'b0;
      abort_raised = 1'b0;
      done_waiting = 1'b0;
      swept = 1'b0;
      offer_gap = 0;
      sweep_start = cycle;
      last_progress = cycle;
    end else begin
      automatic int unsigned free_slots;
      automatic int unsigned latency;
      automatic bit ready_next;
      cycle++;
      if (busy) busy_cycles++;

      // SWEEP
      if (!swept) begin
        if (clear_done) begin
          automatic string left = zeroize_problems();
          if (left != "") protocol_error($sformatf("data left after the sweep in:%s", left));
          swept = 1'b1;
          last_progress = cycle;
          if (resets_done == 0) $display("clear_done after %0d cycles", cycle - sweep_start);
        end else if (cycle - sweep_start > 64'(SweepLimit)) begin
          protocol_error($sformatf("clear_done not raised within %0d cycles", SweepLimit));
          finished = 1'b1;
        end
      end else if (!clear_done) begin
        protocol_error("clear_done dropped");
      end

      // RELEASE
      if (release_slot) begin
        if (taken == null) protocol_error("release with no stage slot taken");
        else begin
          taken.released = 1'b1;
          if (streamed == taken) stream_active = 1'b0;
          taken = null;
        end
      end

      // TAKE
      if (job_take) begin
        if (!job_valid) protocol_error("job_take without job_valid");
        else if (taken != null) protocol_error("job_take while a stage slot is still taken");
        else begin
          taken = offered;
          offered = null;
          taken.take_cycle = cycle;
          in_flight.push_back(taken);
          if (resets_done < resets && reset_cycle == 0 && random_below(8) == 0)
            reset_cycle = cycle + 64'(random_below(2 * W + 100));
          last_progress = cycle;
          job_valid <= 1'b0;
          job <= random_staged();
        end
      end

      // OPERAND WORDS
      if (word_start) begin
        if (taken == null) protocol_error("word_start with no stage slot taken");
        else begin
          streamed = taken;
          streamed.streams++;
          stream_active = 1'b1;
          stream_index = 0;
          latency = (fixed_latency != 0) ? fixed_latency : 1 + random_below(4);
          stream_first_cycle = cycle + 64'(latency) - 1;
        end
      end
      word_valid <= 1'b0;
      word_last <= 1'b0;
      word_a <= random_word();
      word_b <= random_word();
      if (stream_active && cycle >= stream_first_cycle) begin
        automatic int unsigned words = slx_operand_words(streamed.width);
        word_valid <= 1'b1;
        word_a <= streamed.a0[64*stream_index+:64];
        word_b <= streamed.b0[64*stream_index+:64];
        word_last <= (stream_index == words - 1);
        stream_index++;
        if (stream_index == words) begin
          stream_active = 1'b0;

          // Abort within the reduction, which cannot have ended before
          // its iteration count has passed since the last word.
          if (abort_case == streamed && !abort_pending && streamed.streams == 1 &&
              streamed.kind != KIND_ABORT_SLOT) begin
            automatic
            int unsigned
            span = (streamed.ct != 0) ? slx_ct_iterations(
                streamed.width
            ) : streamed.iterations;
            abort_pending = 1'b1;
            abort_cycle   = cycle + 1 + 64'(random_below(span - 1));
          end
        end
      end

      // RESULT WORDS
      if (res_wr_valid) begin
        if (!slot_open) begin
          if (!res_slot_ready) protocol_error("result word written without res_slot_ready");
          open_slot();
        end
        if (32'(res_wr_addr) >= SlotWords)
          protocol_error($sformatf("result word address %0d outside the slot", res_wr_addr));
        else begin
          slot_image[res_wr_addr]   = res_wr_data;
          slot_written[res_wr_addr] = 1'b1;
        end
      end

      // SECRET STATE
      begin
        automatic
        bit
        secret_in_core = busy && in_flight.size() > 0 && in_flight[0].staged.job.secret;
        if (secret != secret_in_core)
          protocol_error($sformatf(
                         "secret_o is %0d with %0s job in the core",
                         secret,
                         secret_in_core ? "a secret" : "no secret"
                         ));
        // checked as the handoff is first offered, because the zero flags of
        // the cleared state rise again while it waits
        if (res_done_valid && !done_waiting && secret_in_core) begin
          automatic string left = zeroize_problems();
          if (left != "" && !in_flight[0].zeroize_failed) begin
            in_flight[0].zeroize_failed = 1'b1;
            protocol_error(
                $sformatf(
                "secret job line %0d handed over with data in:%s", in_flight[0].line_number, left));
          end
        end
      end

      // RESULT DONE
      if (done_waiting && (!res_done_valid || res_done != done_held))
        protocol_error("res_done_valid dropped or payload changed before res_done_ready");
      done_waiting = res_done_valid && !res_done_ready;
      done_held = res_done;
      if (res_done_valid && res_done_ready) begin
        if (in_flight.size() == 0) protocol_error("res_done with no job taken");
        else begin
          automatic slx_core_case c = in_flight.pop_front();
          check_result(c, res_done);
          last_progress = cycle;
          if (c == abort_case) begin
            abort <= '0;
            abort_case = null;
            abort_pending = 1'b0;
            abort_raised = 1'b0;
          end
        end
        close_slot();
      end

      // ABORT
      if (abort_case != null && abort_case.kind == KIND_ABORT_SLOT && !abort_pending &&
          !abort_raised && u_core.u_seq.state_q.name() == "SQ_SLOT") begin
        abort_pending = 1'b1;
        abort_cycle   = cycle + 64'(random_below(4));
        slot_aborts++;
      end
      if (abort_case != null && abort_pending && cycle == abort_cycle) begin
        abort <= '0;
        abort[abort_target] <= 1'b1;
        abort_raised = 1'b1;
        abort_deadline = cycle + 1 + 64'(AbortBound) +
            (abort_case.staged.job.secret ? 64'(ZeroizeCycles) : 64'd0);
      end
      if (abort_case != null && abort_raised && abort_own && !abort_case.abort_late &&
          !res_done_valid && cycle >= abort_deadline)
        abort_case.abort_late = 1'b1;

      // RESET IN TRAFFIC
      if (reset_cycle != 0 && cycle >= reset_cycle) begin
        reset_cycle   = 0;
        reset_request = 1'b1;
      end

      // NEXT JOB
      if (swept && offered == null && !file_done &&
          (abort_test == 0 || (taken == null && in_flight.size() == 0))) begin
        if (offer_gap > 0) offer_gap--;
        else begin
          offered = read_case();
          if (offered != null) begin
            if (abort_test != 0) begin
              plan_abort(offered);
              if (offered.kind inside {KIND_ABORT_OWN, KIND_ABORT_OTHER, KIND_ABORT_SLOT}) begin
                abort_case = offered;
                abort_own = (offered.kind != KIND_ABORT_OTHER);
                abort_target = 32'(offered.staged.job.ctx);
                if (!abort_own)
                  abort_target = (abort_target + 1 + random_below(NUM_CTX - 1)) % NUM_CTX;
              end
            end
            if (upset_runs != 0 && offered.notes == "" && offered.kind == KIND_PLAIN &&
                offered.op_status == ST_DONE && offered.expected_write)
              plan_upset(offered);
            job_valid <= 1'b1;
            job <= offered.staged;
            if (backpressure != 0) offer_gap = (random_below(4) == 0) ? random_below(20) : 0;
          end
        end
      end

      // SLOT READY
      foreach (drain_timers[i]) if (drain_timers[i] > 0) drain_timers[i]--;
      while (drain_timers.size() > 0 && drain_timers[0] == 0) void'(drain_timers.pop_front());
      free_slots = Slots - drain_timers.size() - (slot_open ? 1 : 0);
      if (backpressure == 0 || res_slot_ready) ready_next = (free_slots > 0);
      else ready_next = (free_slots > 0) && (random_below(4) == 0);
      if (abort_case != null && abort_case.kind == KIND_ABORT_SLOT) ready_next = 1'b0;
      res_slot_ready <= ready_next;
      res_done_ready <= (backpressure == 0) || (random_below(3) != 0);

      // WATCHDOG AND END
      if (swept && cycle - last_progress > 64'(watchdog_limit)) begin
        if (in_flight.size() > 0)
          protocol_error($sformatf(
                         "watchdog: line %0d not finished in %0d cycles",
                         in_flight[0].line_number,
                         watchdog_limit
                         ));
        else if (offered != null)
          protocol_error(
              $sformatf(
              "watchdog: line %0d not taken in %0d cycles", offered.line_number, watchdog_limit));
        else protocol_error($sformatf("watchdog: no progress in %0d cycles", watchdog_limit));
        finished = 1'b1;
      end
      if (swept && file_done && offered == null && taken == null && in_flight.size() == 0)
        finished = 1'b1;
    end
  end
  /* verilator lint_on BLKSEQ */

  // REPORT
  function automatic void report();
    $display("%0d cycles, core busy in %0d", cycle, busy_cycles);
    foreach (ct_cycles[key]) begin
      if (key >= 32'h10_0000)
        $display(
            "ct secret %s w=%0d: %0d jobs, %0d cycles from take to res_done, %0d operand errors",
            opcode_name(
                key / 65536 % 16
            ),
            key % 65536,
            ct_jobs[key],
            ct_cycles[key],
            ct_operand_errors[key]
        );
      else
        $display(
            "ct %s w=%0d: %0d jobs, %0d cycles from take to res_done, %0d operand errors",
            opcode_name(
                key / 65536
            ),
            key % 65536,
            ct_jobs[key],
            ct_cycles[key],
            ct_operand_errors[key]
        );
    end
    for (int unsigned op = OpXgcd; op <= OpInv; op++) begin
      if (fast_jobs[op] == 0) continue;
      $display("fast %s: %0d jobs, %.3f iterations per bit, %.1f cycles per job beyond iterations",
               opcode_name(op), fast_jobs[op], real'(fast_iterations[op]) / real'(fast_width[op]),
               real'(fast_cycles[op] - fast_iterations[op]) / real'(fast_jobs[op]));
    end
  endfunction

  // SEQUENCE
  initial begin
    if (!$value$plusargs("VEC=%s", vector_path)) vector_path = "";
    if (!$value$plusargs("MAX=%d", max_jobs)) max_jobs = 32'hffff_ffff;
    if (!$value$plusargs("MINW=%d", min_width)) min_width = 0;
    if (!$value$plusargs("SHARDS=%d", shards)) shards = 1;
    if (!$value$plusargs("SHARD=%d", shard)) shard = 0;
    if (shards == 0 || shard >= shards) $fatal(1, "+SHARD must be below +SHARDS");
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("BP=%d", backpressure)) backpressure = 1;
    if (!$value$plusargs("LAT=%d", fixed_latency)) fixed_latency = 0;
    if (!$value$plusargs("ABORT=%d", abort_test)) abort_test = 0;
    if (!$value$plusargs("CT=%d", ct_check)) ct_check = 0;
    if (!$value$plusargs("RESETS=%d", resets)) resets = 0;
    if (!$value$plusargs("SHOW=%d", show_limit)) show_limit = 5;
    if (!$value$plusargs("WDOG=%d", watchdog_limit)) watchdog_limit = 2000 + 8 * W;
    if (!$value$plusargs("UPSET=%d", upset_runs)) upset_runs = 0;
    if (!$value$plusargs("HALT=%d", halt_rate)) halt_rate = 0;
    if (!$value$plusargs("TRACE=%s", trace_path)) trace_path = "";
    if (halt_rate != 0 && ct_check != 0) $fatal(1, "+HALT changes the constant-time count");
    if (!$value$plusargs("UPSET_PORT=%d", upset_port)) upset_port = 0;
    if (!$value$plusargs("UPSET_CTL=%d", upset_ctl)) upset_ctl = 0;
    if (!$value$plusargs("SECRET=%d", secret_jobs)) secret_jobs = 0;
    if (upset_runs > 2) $fatal(1, "+UPSET must be 0, 1 or 2");
    if (fixed_latency > 4) $fatal(1, "+LAT must be 0 (random) or 1 to 4");

    // The constant-time count is compared without backpressure and with a
    // fixed stream latency, because both add cycles outside the core.
    if (ct_check != 0) begin
      backpressure = 0;
      if (fixed_latency == 0) fixed_latency = 2;
    end
    random_state = seed * 2654435761 + 1;
    if (random_state == 0) random_state = 1;

    passed = 0;
    failed = 0;
    halts_done = 0;
    traced = 0;
    steps_done = 0;
    reads_done = 0;
    cycle = 0;
    busy_cycles = 0;
    reset_cycle = 0;
    reset_request = 1'b0;
    resets_done = 0;
    jobs_dropped = 0;
    shown = 0;
    protocol_errors = 0;
    line_count = 0;
    jobs_read = 0;
    job_lines = 0;
    file_done = 1'b0;
    finished = 1'b0;
    for (int unsigned k = 0; k < 5; k++) kind_jobs[k] = 0;
    slot_aborts = 0;
    upsets_applied = 0;
    for (int unsigned op = 0; op < 3; op++) begin
      fast_iterations[op] = 0;
      fast_cycles[op] = 0;
      fast_width[op] = 0;
      fast_jobs[op] = 0;
    end

    if (trace_path != "") load_trace();
    vector_file = $fopen(vector_path, "r");
    if (vector_file == 0) $fatal(1, "cannot open vector file '%s' (+VEC=file)", vector_path);
    $display("tb_slx_core W=%0d NUM_CTX=%0d: %s, seed %0d", W, NUM_CTX, vector_path, seed);
    $display("backpressure %0d, latency %0d, abort %0d, ct check %0d, resets %0d, secret %0d",
             backpressure, fixed_latency, abort_test, ct_check, resets, secret_jobs);

    // Drop reset before the first edge, so that no model sees the random
    // power-up state.
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (ResetCycles) @(negedge clk);
    rst_n = 1'b1;
    check_after_reset();

    while (!finished) begin
      @(posedge clk);
      if (reset_request) begin
        @(negedge clk);
        rst_n = 1'b0;
        repeat (1 + random_below(3)) @(negedge clk);
        rst_n = 1'b1;
        check_after_reset();
        reset_request = 1'b0;
        resets_done++;
      end
    end
    $fclose(vector_file);

    report();
    if (passed + failed == 0) protocol_error("no job ran");
    if (resets != 0) begin
      $display("%0d resets in mid-job, %0d jobs dropped by them", resets_done, jobs_dropped);
      if (resets_done < resets)
        protocol_error($sformatf("only %0d of %0d resets were applied", resets_done, resets));
    end
    if (abort_test != 0) begin
      $display(
          "abort test: %0d aborted, %0d beside another abort, %0d ended by the stage, %0d aborted waiting for a slot",
          kind_jobs[KIND_ABORT_OWN], kind_jobs[KIND_ABORT_OTHER], kind_jobs[KIND_STAGE_STATUS],
          slot_aborts);
      if (kind_jobs[KIND_ABORT_OWN] == 0 || (NUM_CTX > 1 && kind_jobs[KIND_ABORT_OTHER] == 0) ||
          slot_aborts == 0)
        protocol_error("abort test ran no abort");
    end
    if (ct_check != 0 && ct_jobs.num() == 0) protocol_error("constant-time check found no ct job");
    if (upset_runs != 0 && upsets_applied == 0) protocol_error("upset test applied no upset");
    if (halt_rate != 0) begin
      $display("debug: %0d halts, %0d steps, %0d state readouts, %0d compared with the trace",
               halts_done, steps_done, reads_done, traced);
      if (halts_done == 0 || steps_done == 0) protocol_error("debug test halted or stepped no job");
    end
    if (ct_check != 0) begin
      automatic bit compared = 1'b0;
      foreach (ct_jobs[key]) if (ct_jobs[key] > 1) compared = 1'b1;
      if (!compared)
        protocol_error("constant-time check found no two jobs of one opcode and width");
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_slx_core failed");
    $finish;
  end

endmodule
