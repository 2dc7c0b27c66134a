// Single-bit upset campaign on slx_core with its own stage and result-slot models.
module tb_slx_faults
  import slx_pkg::*;
#(
    parameter int unsigned W = 64,
    parameter int unsigned NUM_CTX = 8
);

  // SIZES
  localparam int unsigned FieldWords = 2 * ((W + 2 + 127) / 128);
  localparam int unsigned SlotWords = 3 * FieldWords;
  localparam int unsigned AddrBits = $clog2(SlotWords);
  localparam int unsigned ValueBits = 128 * ((W + 127) / 128) + 128;
  localparam int unsigned SignedBits = 2 * ValueBits + 32;
  localparam int unsigned MaskBits = 4 * W + 2048;  // wider than any core register
  localparam int unsigned ResetCycles = 3;
  localparam int unsigned SweepLimit = 4096;
  localparam int unsigned StreamLatency = 2;
  localparam int unsigned CleanLimit = 8 * W + 2000;

  typedef logic [ValueBits-1:0] value_t;
  typedef logic signed [SignedBits-1:0] signed_t;

  // One campaign point: the job, its expected result and where the upset goes.
  // The class is local to the testbench, so its name need not match the file.
  /* verilator lint_off DECLFILENAME */
  class fault_point;
    int unsigned id;
    string set_name;  // uniform, named or sanity
    string register;  // a register name, or "-" when drawn from select
    logic [63:0] select;  // flop draw over the whole table, or a named register's bit draw
    int unsigned cycle_draw;  // fraction of the window, in units of 2^-32
    string anchor;  // window of a sanity point: load, iter, slot or result
    int unsigned offset;
    int unsigned bit_position;  // sanity points only
    int unsigned hold;  // cycles the result is refused before it is taken

    int unsigned opcode;
    int unsigned ct;
    int unsigned width;
    value_t a;
    value_t b;
    value_t a0;
    value_t b0;
    slx_staged_t staged;
    slx_status_e status;
    signed_t field[3];
    int unsigned iterations;
  endclass

  class fault_run;
    bit finished;
    bit token_fault;  // the token check of slx_cpl failed at the take
    slx_result_t result;  // as slx_cpl completes it
    logic [63:0] slot[SlotWords];
    bit written[SlotWords];
    longint unsigned done_cycle;
    longint unsigned load_cycle;
    longint unsigned iter_cycle;
    longint unsigned slot_cycle;
    string flip_state;
    bit flip_applied;
    int unsigned streams;  // a second stream start is a rerun
  endclass
  /* verilator lint_on DECLFILENAME */

  // CLOCK
  logic clk;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // DEVICE UNDER TEST
  logic rst_n;
  logic clear_done;
  logic busy;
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
  logic res_wr_valid;
  logic [AddrBits-1:0] res_wr_addr;
  logic [63:0] res_wr_data;
  logic res_done_valid;
  slx_result_t res_done;
  logic res_ready;

  slx_core #(
      .W(W),
      .NUM_CTX(NUM_CTX)
  ) u_core (
      .clk_i(clk),
      .rst_ni(rst_n),
      .clear_done_o(clear_done),
      .busy_o(busy),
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
      .res_slot_ready_i(1'b1),
      .res_wr_valid_o(res_wr_valid),
      .res_wr_addr_o(res_wr_addr),
      .res_wr_data_o(res_wr_data),
      .res_done_valid_o(res_done_valid),
      .res_done_o(res_done),
      .res_done_ready_i(res_ready),
      .dbg_req_i('0),
      .dbg_rsp_o()
  );

  // The token check of slx_cpl, which decides how the taken result completes.
  logic token_error;
  slx_route_t token_route;

  slx_cpl_token u_token (
      .clk_i(clk),
      .rst_ni(rst_n),
      .take_i(res_done_valid && res_ready),
      .job_i(res_done.job),
      .job_parity_i(res_done.job_parity),
      .route_i(res_done.route),
      .error_o(token_error),
      .route_o(token_route)
  );

  // REGISTER TABLE
  // Every flop of the core, in the order of the include file. A table entry
  // is either one packed variable or one unpacked array of words.
  string register_name[$];
  int unsigned register_bits[$];
  longint unsigned total_bits;

  `define SLX_FAULT_LANE(name, path) \
  `SLX_FAULT_REG({name, ".saved_q"}, path.saved_q) \
  `SLX_FAULT_REG({name, ".pair_sum_q"}, path.pair_sum_q) \
  `SLX_FAULT_REG({name, ".pair_carry_q"}, path.pair_carry_q) \
  `SLX_FAULT_REG({name, ".cin0_q"}, path.cin0_q) \
  `SLX_FAULT_REG({name, ".low0_q"}, path.low0_q) \
  `SLX_FAULT_REG({name, ".low1_q"}, path.low1_q) \
  `SLX_FAULT_REG({name, ".high0_q"}, path.high0_q) \
  `SLX_FAULT_REG({name, ".high1_q"}, path.high1_q) \
  `SLX_FAULT_REG({name, ".cin1_q"}, path.cin1_q) \
  `SLX_FAULT_REG({name, ".carry_q"}, path.carry_q) \
  `SLX_FAULT_REG({name, ".word_q"}, path.word_q) \
  `SLX_FAULT_REG({name, ".valid0_q"}, path.valid0_q) \
  `SLX_FAULT_REG({name, ".first0_q"}, path.first0_q) \
  `SLX_FAULT_REG({name, ".last0_q"}, path.last0_q) \
  `SLX_FAULT_REG({name, ".valid1_q"}, path.valid1_q) \
  `SLX_FAULT_REG({name, ".first1_q"}, path.first1_q) \
  `SLX_FAULT_REG({name, ".last1_q"}, path.last1_q) \
  `SLX_FAULT_REG({name, ".valid2_q"}, path.valid2_q) \
  `SLX_FAULT_REG({name, ".first2_q"}, path.first2_q) \
  `SLX_FAULT_REG({name, ".last2_q"}, path.last2_q)

  // TABLE
  `define SLX_FAULT_REG(name, path) \
  register_name.push_back(name); \
  register_bits.push_back($bits(path));
  `define SLX_FAULT_MEM(name, path) \
  register_name.push_back(name); \
  register_bits.push_back($size(path) * $bits(path[0]));

  function automatic void build_table();
    `include "slx_fault_registers.svh"
  endfunction

  `undef SLX_FAULT_REG
  `undef SLX_FAULT_MEM

  // READ ONE BIT
  `define SLX_FAULT_REG(name, path) \
  if (index == slot) value = (MaskBits'(path) >> position) & MaskBits'(1); \
  slot++;
  `define SLX_FAULT_MEM(name, path) \
  if (index == slot) value = MaskBits'(path[position / $bits(path[0])][position % $bits(path[0])]); \
  slot++;

  function automatic bit read_bit(input int unsigned index, input int unsigned position);
    logic [MaskBits-1:0] value = '0;
    int unsigned slot = 0;
    `include "slx_fault_registers.svh"
    return value[0];
  endfunction

  `undef SLX_FAULT_REG
  `undef SLX_FAULT_MEM

  // FLIP ONE BIT
  // The flop is overwritten between two clock edges, as an upset would do,
  // so the next edge and all logic before it see the flipped value.
  `define SLX_FAULT_REG(name, path) \
  if (index == slot) path = type(path)'(path ^ $bits(path)'(mask)); \
  slot++;
  `define SLX_FAULT_MEM(name, path) \
  if (index == slot) \
    path[position / $bits(path[0])][position % $bits(path[0])] = \
        ~path[position / $bits(path[0])][position % $bits(path[0])]; \
  slot++;

  task automatic flip_bit(input int unsigned index, input int unsigned position);
    logic [MaskBits-1:0] mask = '0;
    int unsigned slot = 0;
    mask[position] = 1'b1;
    `include "slx_fault_registers.svh"
  endtask

  `undef SLX_FAULT_REG
  `undef SLX_FAULT_MEM
  `undef SLX_FAULT_LANE

  function automatic int register_index(input string name);
    foreach (register_name[i]) if (register_name[i] == name) return i;
    return -1;
  endfunction

  // POINT FILE
  int point_file;
  int unsigned line_count;

  function automatic signed_t signed_value(input int unsigned sign, input value_t magnitude);
    signed_t value = signed_t'({1'b0, magnitude});
    return (sign != 0) ? -value : value;
  endfunction

  function automatic fault_point read_point();
    string text;
    string set_name, register, anchor;
    int fields;
    int unsigned id, cycle_draw, offset, bit_position, hold, opcode, ct, width, power, swap;
    int unsigned bitlen_a, bitlen_b, status, sign_a, sign_b, iterations, ctx;
    logic [63:0] select, tag;
    value_t a, b, a0, b0, g, mag_a, mag_b, inv;
    fault_point p;

    while ($fgets(
        text, point_file
    ) != 0) begin
      line_count++;
      if (text.len() < 2 || text[0] == "#") continue;
      fields = $sscanf(
          text,
          "%h %s %s %h %h %s %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
          id,
          set_name,
          register,
          select,
          cycle_draw,
          anchor,
          offset,
          bit_position,
          hold,
          opcode,
          ct,
          width,
          a,
          b,
          power,
          swap,
          bitlen_a,
          bitlen_b,
          a0,
          b0,
          status,
          g,
          sign_a,
          mag_a,
          sign_b,
          mag_b,
          inv,
          iterations,
          tag
      );
      if (fields != 29) $fatal(1, "point file line %0d has %0d fields", line_count, fields);
      if (width == 0 || width > W) $fatal(1, "point %0d: width %0d above W", id, width);
      p = new();
      p.id = id;
      p.set_name = set_name;
      p.register = register;
      p.select = select;
      p.cycle_draw = cycle_draw;
      p.anchor = anchor;
      p.offset = offset;
      p.bit_position = bit_position;
      p.hold = hold;
      p.opcode = opcode;
      p.ct = ct;
      p.width = width;
      p.a = a;
      p.b = b;
      p.a0 = a0;
      p.b0 = b0;
      p.status = slx_status_e'(status);
      p.field[0] = (opcode == 32'(OP_INV)) ? signed_t'({1'b0, inv}) : signed_t'({1'b0, g});
      p.field[1] = signed_value(sign_a, mag_a);
      p.field[2] = signed_value(sign_b, mag_b);
      p.iterations = iterations;

      ctx = id % NUM_CTX;
      p.staged = '0;
      p.staged.job.ctx = CtxBits'(ctx);
      p.staged.job.sq_index = IndexBits'(id);
      p.staged.job.seq = IndexBits'(id + 1);
      p.staged.job.opcode = slx_opcode_e'(opcode);
      p.staged.job.ct = ct[0];
      p.staged.job.irq = id[0];
      p.staged.job.width = WidthBits'(width);
      p.staged.job.key_handle = tag[63:32];
      p.staged.job.tag = tag;
      p.staged.job.a_addr = {tag[31:0], 32'h0000_1000};
      p.staged.job.b_addr = {tag[31:0], 32'h0000_2000};
      p.staged.job.res_addr = {tag[31:0], 32'h0000_3000};
      p.staged.job.status = ST_DONE;
      p.staged.power = PowerBits'(power);
      p.staged.swap = swap[0];
      p.staged.bitlen_a = WidthBits'(bitlen_a);
      p.staged.bitlen_b = WidthBits'(bitlen_b);
      p.staged.op_status = ST_DONE;
      return p;
    end
    return null;
  endfunction

  // RUN ONE JOB
  // The bench samples the core's outputs at the rising edge, before the
  // flops move, and drives its inputs with nonblocking assignments. Cycle k
  // is the state after the k-th rising edge since the job was offered, and an
  // upset at cycle k is written at the falling edge that follows, so the
  // next edge and all logic before it see the flipped flop.
  typedef enum int unsigned {
    PH_IDLE,
    PH_RESET,
    PH_SWEEP,
    PH_RUN
  } phase_e;

  phase_e phase;
  fault_point current;
  fault_run run;
  bit run_request;
  bit run_finished;
  longint unsigned run_limit;
  longint unsigned cycle;
  int unsigned phase_count;
  int unsigned stream_index;
  int unsigned stream_wait;
  bit streaming;
  int unsigned held;
  bit taken;
  int upset_register;
  int unsigned upset_position;
  longint unsigned upset_cycle;
  logic upset_now;
  logic upset_strobe;

  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin : bench
    unique case (phase)
      PH_IDLE: begin
        if (run_request) begin
          run_request = 1'b0;
          rst_n <= 1'b0;
          job_valid <= 1'b0;
          phase_count = 0;
          phase = PH_RESET;
        end
      end

      PH_RESET: begin
        phase_count++;
        if (phase_count == ResetCycles) begin
          rst_n <= 1'b1;
          phase_count = 0;
          phase = PH_SWEEP;
        end
      end

      PH_SWEEP: begin
        phase_count++;
        if (phase_count > SweepLimit)
          $fatal(1, "clear_done not raised within %0d cycles", SweepLimit);
        if (rst_n && clear_done) begin
          job <= current.staged;
          job_valid <= 1'b1;
          res_ready <= current.hold == 0;
          streaming = 1'b0;
          held = 0;
          taken = 1'b0;
          cycle = 0;
          phase = PH_RUN;
        end
      end

      PH_RUN: begin
        // phase marks of the clean run, from the state of the previous cycle
        if (upset_register < 0 && cycle > 0) begin
          automatic string state = u_core.u_seq.state_q.name();
          if (run.load_cycle == 0 && state == "SQ_LOAD") run.load_cycle = cycle - 1;
          if (run.iter_cycle == 0 && state == "SQ_INIT") run.iter_cycle = cycle - 1;
          if (run.slot_cycle == 0 && state == "SQ_SLOT") run.slot_cycle = cycle - 1;
        end
        upset_now <= upset_register >= 0 && cycle == upset_cycle;

        // stage
        if (job_take) job_valid <= 1'b0;
        word_valid <= 1'b0;
        word_last <= 1'b0;
        word_a <= '0;
        word_b <= '0;
        if (streaming) begin
          if (stream_wait > 0) begin
            stream_wait--;
          end else begin
            word_valid <= 1'b1;
            word_a <= current.a0[64*stream_index+:64];
            word_b <= current.b0[64*stream_index+:64];
            word_last <= stream_index == slx_operand_words(current.width) - 1;
            stream_index++;
            if (stream_index == slx_operand_words(current.width)) streaming = 1'b0;
          end
        end
        if (word_start) begin
          run.streams++;
          streaming = 1'b1;
          stream_index = 0;
          stream_wait = StreamLatency - 1;
        end

        // result slot
        if (res_wr_valid && 32'(res_wr_addr) < SlotWords) begin
          run.slot[res_wr_addr] = res_wr_data;
          run.written[res_wr_addr] = 1'b1;
        end

        // result port
        // The token check is read in the cycle after the take. A failed
        // check completes the job as FAULT without a write, in the context
        // and slot of the route.
        if (taken) begin
          run.token_fault = token_error;
          if (token_error) begin
            run.result.status = ST_FAULT;
            run.result.write_data = 1'b0;
            run.result.job.ctx = token_route.ctx;
            run.result.job.seq = token_route.seq;
            run.result.job.irq = token_route.irq;
            run.result.job.secret = token_route.secret;
            run.result.job.key_valid = token_route.key_valid;
            run.result.job.key_id = token_route.key_id;
          end
          run_finished = 1'b1;
          phase = PH_IDLE;
        end else if (res_done_valid && res_ready) begin
          run.finished = 1'b1;
          run.result = res_done;
          run.done_cycle = cycle;
          taken = 1'b1;
          res_ready <= 1'b0;
          upset_now <= 1'b0;
        end else if (res_done_valid) begin
          held++;
          if (held >= current.hold) res_ready <= 1'b1;
        end else if (cycle >= run_limit) begin
          run.finished   = 1'b0;
          run.done_cycle = cycle;
          run_finished   = 1'b1;
          upset_now <= 1'b0;
          phase = PH_IDLE;
        end
        cycle++;
      end

      default: phase = PH_IDLE;
    endcase
  end

  // The upset block runs only at the falling edge after the chosen cycle, so
  // the core's logic is not evaluated again at every falling edge.
  assign upset_strobe = upset_now && !clk;

  always @(posedge upset_strobe) begin : upset
    automatic bit previous = read_bit(upset_register, upset_position);
    flip_bit(upset_register, upset_position);
    run.flip_applied = read_bit(upset_register, upset_position) != previous;
    run.flip_state   = u_core.u_seq.state_q.name();
  end
  /* verilator lint_on BLKSEQ */

  task automatic run_job(input fault_point p, input longint unsigned limit, input int register,
                         input int unsigned position, input longint unsigned at_cycle,
                         output fault_run r);
    r = new();
    r.flip_state = "-";
    for (int unsigned i = 0; i < SlotWords; i++) begin
      r.slot[i] = {$urandom, $urandom};
      r.written[i] = 1'b0;
    end
    current = p;
    run = r;
    run_limit = limit;
    upset_register = register;
    upset_position = position;
    upset_cycle = at_cycle;
    run_finished = 1'b0;
    run_request = 1'b1;
    wait (run_finished);
  endtask

  // CLASSIFY
  function automatic signed_t field_value(input fault_run r, input int unsigned field,
                                          input int unsigned words);
    signed_t value = '0;
    for (int unsigned i = 0; i < words; i++) value[64*i+:64] = r.slot[field*FieldWords+i];
    if (value[64*words-1]) value = value | (~signed_t'(0) << (64 * words));
    return value;
  endfunction

  function automatic bit field_complete(input fault_run r, input int unsigned field,
                                        input int unsigned words);
    for (int unsigned i = 0; i < words; i++) if (!r.written[field*FieldWords+i]) return 1'b0;
    return 1'b1;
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

  // Token fields that reach the record, the result writes or the key port.
  // The operand addresses, the mode and the descriptor status are not read
  // after the core, so an upset there changes nothing the host sees.
  function automatic string token_differences(input slx_job_t sent, input slx_job_t seen);
    string found = "";
    if (seen.ctx != sent.ctx) found = {found, "token.ctx,"};
    if (seen.sq_index != sent.sq_index) found = {found, "token.sq_index,"};
    if (seen.seq != sent.seq) found = {found, "token.seq,"};
    if (seen.opcode != sent.opcode) found = {found, "token.opcode,"};
    if (seen.secret != sent.secret) found = {found, "token.secret,"};
    if (seen.irq != sent.irq) found = {found, "token.irq,"};
    if (seen.width != sent.width) found = {found, "token.width,"};
    if (seen.key_handle != sent.key_handle) found = {found, "token.key_handle,"};
    if (seen.tag != sent.tag) found = {found, "token.tag,"};
    if (seen.res_addr != sent.res_addr) found = {found, "token.res_addr,"};
    return found;
  endfunction

  // Fields that place the record and the key packet. A FAULT that lands in
  // another context or slot breaks the order of two contexts.
  function automatic string route_differences(input slx_job_t sent, input slx_job_t seen);
    return (slx_route(seen) != slx_route(sent)) ? "route," : "";
  endfunction

  // Lists what differs from the model, empty when nothing does.
  function automatic string differences(input fault_point p, input fault_run r);
    string found = "";
    int unsigned words = slx_field_bytes(p.width) / 8;
    int unsigned fields = (p.opcode == 32'(OP_INV)) ? 1 : 3;
    bit expected_write = p.status inside {ST_DONE, ST_NOT_INVERTIBLE};
    bit fields_wrong = 1'b0;
    signed_t seen[3];

    if (r.result.status != p.status)
      found = {found, $sformatf("status=%s,", r.result.status.name())};
    if (r.result.write_data != expected_write) found = {found, "write_data,"};
    found = {found, token_differences(p.staged.job, r.result.job)};
    if (r.result.iterations != p.iterations) found = {found, "iterations,"};
    if (expected_write && r.result.write_data) begin
      for (int unsigned f = 0; f < fields; f++) begin
        seen[f] = field_value(r, f, words);
        if (!field_complete(r, f, words) || seen[f] != p.field[f]) fields_wrong = 1'b1;
      end
      if (fields_wrong) begin
        found = {found, "fields,"};
        // a different Bezout pair that still satisfies the identity
        if (p.opcode == 32'(OP_XGCD) && seen[0] == signed_t'({1'b0, gcd(
                p.a, p.b
            )}) && seen[1] * signed_t'({1'b0, p.a}) + seen[2] * signed_t'({1'b0, p.b}) == seen[0])
          found = {found, "valid-pair,"};
      end
    end
    return found;
  endfunction

  // OPTIONS AND COUNTS
  string point_path;
  int unsigned seed;
  int unsigned points_run;
  int unsigned clean_failures;

  function automatic string job_name(input fault_point p);
    return $sformatf(
        "%s %s w=%0d",
        (p.opcode == 32'(OP_INV)) ? "INV" : "XGCD",
        (p.ct != 0) ? "ct" : "fast",
        p.width
    );
  endfunction

  task automatic run_point(input fault_point p);
    fault_run clean, faulty;
    string found, class_name, register;
    bit rerun;
    bit misrouted;
    int index;
    int unsigned position;
    longint unsigned window_start, window_end, flip_cycle, limit;

    // clean run, checked against the model
    run_job(p, CleanLimit, -1, 0, 0, clean);
    found = clean.finished ? differences(p, clean) : "no result,";
    if (clean.finished && (clean.result.rerun || clean.streams != 1)) found = {found, "rerun,"};
    if (clean.token_fault) found = {found, "token-check,"};
    if (found != "") begin
      clean_failures++;
      $display("CLEAN %0d %s %s | %0h %0h", p.id, job_name(p), found, p.a, p.b);
      return;
    end

    // where the upset goes
    if (p.set_name == "uniform") begin
      longint unsigned draw = p.select % total_bits;
      index = 0;
      while (draw >= 64'(register_bits[index])) begin
        draw -= 64'(register_bits[index]);
        index++;
      end
      position = 32'(draw);
    end else begin
      index = register_index(p.register);
      if (index < 0) $fatal(1, "point %0d: no register %s", p.id, p.register);
      position = (p.set_name == "named") ? 32'(p.select % 64'(register_bits[index])) :
          p.bit_position;
    end
    register = register_name[index];
    if (position >= register_bits[index])
      $fatal(1, "point %0d: bit %0d outside %s", p.id, position, register);

    if (p.set_name == "uniform") begin
      window_start = 0;
      window_end   = clean.done_cycle - 1;
    end else begin
      window_start = clean.iter_cycle;
      window_end   = clean.slot_cycle;
    end
    // A result anchor counts back from the cycle before the take, so offset 0
    // lands in the cycle of the transfer itself.
    if (p.set_name == "sanity" && p.anchor == "result") begin
      flip_cycle = clean.done_cycle - 1 - 64'(p.offset);
    end else if (p.set_name == "sanity") begin
      flip_cycle = (p.anchor == "load") ? clean.load_cycle :
                   (p.anchor == "iter") ? clean.iter_cycle : clean.slot_cycle;
      flip_cycle += 64'(p.offset);
    end else begin
      flip_cycle = window_start + (((window_end - window_start + 1) * 64'(p.cycle_draw)) >> 32);
    end

    // faulty run, with room for a rerun and a fast-mode watchdog expiry
    limit = 2 * clean.done_cycle + 4 * 64'(W) + 1000;
    run_job(p, limit, index, position, flip_cycle, faulty);
    if (!faulty.flip_applied)
      $fatal(1, "point %0d: upset of %s bit %0d not applied", p.id, register, position);
    // The stage sees a rerun as a second stream start, with or without the flag.
    found = faulty.finished ? differences(p, faulty) : "";
    rerun = faulty.result.rerun || faulty.streams > 1;
    misrouted = faulty.finished && route_differences(p.staged.job, faulty.result.job) != "";
    if (!faulty.finished) class_name = "hang";
    else if (faulty.result.status == ST_FAULT && misrouted) class_name = "misrouted";
    else if (faulty.result.status == ST_FAULT) class_name = "reported";
    else if (found == "") class_name = rerun ? "reported" : "masked";
    else if (faulty.result.status inside {ST_DONE, ST_NOT_INVERTIBLE}) class_name = "silent";
    else class_name = "misreported";
    if (rerun) found = {found, faulty.result.rerun ? "rerun," : "rerun-without-flag,"};
    if (faulty.token_fault) found = {found, "token-check,"};
    if (faulty.finished && flip_cycle + 1 == faulty.done_cycle) found = {found, "transfer-cycle,"};
    if (found == "") found = "-";
    points_run++;
    $display("POINT %0d %s %s %0d %0d %0d %s %s %s %s", p.id, p.set_name, register, position,
             flip_cycle, clean.done_cycle, faulty.flip_state, class_name, found, job_name(p));
    if (class_name != "masked" && class_name != "reported")
      $display("JOB %0d %0h %0h", p.id, p.a, p.b);
    $fflush();
  endtask

  // SEQUENCE
  initial begin
    fault_point p;
    if (!$value$plusargs("POINTS=%s", point_path)) point_path = "";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    build_table();
    total_bits = 0;
    foreach (register_bits[i]) total_bits += 64'(register_bits[i]);
    foreach (register_bits[i])
    if (register_bits[i] > MaskBits) $fatal(1, "%s is wider than the flip mask", register_name[i]);
    $display("TABLE W=%0d registers %0d flops %0d", W, register_name.size(), total_bits);
    if ($test$plusargs("TABLE")) begin
      foreach (register_name[i]) $display("REGISTER %s %0d", register_name[i], register_bits[i]);
      $finish;
    end

    point_file = $fopen(point_path, "r");
    if (point_file == 0) $fatal(1, "cannot open point file '%s' (+POINTS=file)", point_path);
    rst_n = 1'b0;
    abort = '0;
    res_ready = 1'b1;
    job_valid = 1'b0;
    job = '0;
    word_valid = 1'b0;
    word_last = 1'b0;
    word_a = '0;
    word_b = '0;
    phase = PH_IDLE;
    upset_register = -1;
    upset_now = 1'b0;
    points_run = 0;
    clean_failures = 0;
    line_count = 0;
    p = read_point();
    while (p != null) begin
      run_point(p);
      p = read_point();
    end
    $fclose(point_file);
    $display("END points %0d clean-failures %0d", points_run, clean_failures);
    $finish;
  end

endmodule
