  // COVERAGE OF THE TEST PLAN
  // Included in tb_slx_top. Port events are sampled at the rising edge, and
  // the events that the classes queue are taken at the falling edge.

  localparam bit [7:0] CoverDone = 8'h00;
  localparam bit [7:0] CoverNotInvertible = 8'h01;
  localparam bit [7:0] CoverZeroOperand = 8'h02;
  localparam bit [7:0] CoverRangeError = 8'h03;
  localparam bit [7:0] CoverBadOpcode = 8'h10;
  localparam bit [7:0] CoverBadWidth = 8'h11;
  localparam bit [7:0] CoverBadBuffer = 8'h12;
  localparam bit [7:0] CoverReservedSet = 8'h13;
  localparam bit [7:0] CoverDescError = 8'h20;
  localparam bit [7:0] CoverReadError = 8'h21;
  localparam bit [7:0] CoverWriteError = 8'h22;
  localparam bit [7:0] CoverAborted = 8'h30;
  localparam bit [7:0] CoverFault = 8'h31;
  localparam bit [7:0] CoverKeyError = 8'h32;

  // Operand and record targets of a memory access
  typedef enum int {
    TARGET_DESCRIPTOR,
    TARGET_OPERAND,
    TARGET_RESULT,
    TARGET_RECORD
  } cover_target_e;

  // Place of a beat in its burst
  typedef enum int {
    BEAT_ONLY,
    BEAT_FIRST,
    BEAT_MIDDLE,
    BEAT_LAST
  } cover_beat_e;

  // Region of a register address
  typedef enum int {
    REGION_GLOBAL,
    REGION_CONTEXT,
    REGION_DEBUG,
    REGION_UNMAPPED
  } cover_region_e;

  // Kind of a refused register access
  typedef enum int {
    REFUSED_UNMAPPED,
    REFUSED_READ_ONLY,
    REFUSED_STROBE,
    REFUSED_DEBUG,
    REFUSED_DOORBELL,
    REFUSED_CQ_HEAD,
    REFUSED_CONFIG
  } cover_refused_e;

  // JOBS AND RECORDS
  covergroup cover_job with function sample (
      bit [3:0] opcode, bit ct, bit secret, bit [7:0] status, int unsigned contexts
  );
    option.per_instance = 1;
    operation: coverpoint opcode {bins xgcd = {4'd1}; bins inv = {4'd2};}
    mode: coverpoint ct {bins fast = {1'b0}; bins constant_time = {1'b1};}
    secret_flag: coverpoint secret {bins plain = {1'b0}; bins secret = {1'b1};}
    record_status: coverpoint status {
      bins done = {CoverDone};
      bins not_invertible = {CoverNotInvertible};
      bins zero_operand = {CoverZeroOperand};
      bins range_error = {CoverRangeError};
      bins bad_opcode = {CoverBadOpcode};
      bins bad_width = {CoverBadWidth};
      bins bad_buffer = {CoverBadBuffer};
      bins reserved_set = {CoverReservedSet};
      bins desc_error = {CoverDescError};
      bins read_error = {CoverReadError};
      bins write_error = {CoverWriteError};
      bins aborted = {CoverAborted};
      bins key_error = {CoverKeyError};
    }
    value_status: coverpoint status {
      bins done = {CoverDone}; bins zero_operand = {CoverZeroOperand}; bins range_error = {CoverRangeError};
    }
    active_contexts: coverpoint contexts {
      bins one = {1}; bins two_or_three = {[2 : 3]}; bins four_or_more = {[4 : 16]};
    }
    operation_mode_secret: cross operation, mode, secret_flag;
    mode_value_status: cross mode, value_status;
  endgroup

  // A secret record reads DONE however the operands turned out.
  covergroup cover_secret_record with function sample (bit [7:0] status);
    option.per_instance = 1;
    secret_status: coverpoint status {
      bins done = {CoverDone};
      bins aborted = {CoverAborted};
      bins key_error = {CoverKeyError};
      bins descriptor = {[CoverBadOpcode : CoverReservedSet]};
    }
  endgroup

  covergroup cover_ring with function sample (
      bit second_lap, bit last_index, bit phase, int unsigned sq_log2, int unsigned cq_log2
  );
    option.per_instance = 1;
    submission_lap: coverpoint second_lap {bins first = {1'b0}; bins second = {1'b1};}
    index_wrap: coverpoint last_index {bins last = {1'b1};}
    completion_phase: coverpoint phase {bins zero = {1'b0}; bins one = {1'b1};}
    submission_size: coverpoint sq_log2 {
      bins two = {1}; bins four_or_eight = {[2 : 3]}; bins sixteen_or_more = {[4 : 12]};
    }
    completion_size: coverpoint cq_log2 {
      bins two = {1}; bins four_or_eight = {[2 : 3]}; bins sixteen_or_more = {[4 : 12]};
    }
  endgroup

  // Fill of the completion ring when a record write is issued
  covergroup cover_cq_fill with function sample (int unsigned held, int unsigned size);
    option.per_instance = 1;
    fill: coverpoint (held + 1 == size ? 2 : held == 0 ? 0 : 1) {
      bins empty = {0}; bins partial = {1}; bins last_slot = {2};
    }
  endgroup

  covergroup cover_operands with function sample (bit [4:0] corners, int unsigned power, int unsigned width);
    option.per_instance = 1;
    equal: coverpoint corners[0] {bins a0_equals_b0 = {1'b1};}
    one: coverpoint corners[1] {bins operand_one = {1'b1};}
    all_ones: coverpoint corners[2] {bins full_width_ones = {1'b1};}
    swapped: coverpoint corners[3] {bins kept = {1'b0}; bins swapped = {1'b1};}
    even_b0: coverpoint corners[4] {bins odd = {1'b0}; bins even = {1'b1};}
    common_power: coverpoint (power == 0 ? 0 : power + 1 >= width ? 3 : power <= 3 ? 1 : 2) {
      bins none = {0}; bins few = {1}; bins many = {2}; bins top_bit = {3};
    }
  endgroup

  // ABORT
  covergroup cover_abort with function sample (int unsigned pending, bit secret_pending);
    option.per_instance = 1;
    idle_context: coverpoint pending {bins idle = {0};}
    jobs_in_flight: coverpoint (pending > 2 ? 2 : pending) {bins one = {1}; bins several = {2};}
    secret_in_flight: coverpoint secret_pending {bins none = {1'b0}; bins secret = {1'b1};}
    busy_secret: cross jobs_in_flight, secret_in_flight;
  endgroup

  // AXI ERRORS
  covergroup cover_axi_error with function sample (int target, bit [1:0] resp);
    option.per_instance = 1;
    error_target: coverpoint target {
      bins descriptor = {TARGET_DESCRIPTOR};
      bins operand = {TARGET_OPERAND};
      bins result = {TARGET_RESULT};
      bins record = {TARGET_RECORD};
    }
    error_kind: coverpoint resp {bins slverr = {2'b10}; bins decerr = {2'b11};}
    target_kind: cross error_target, error_kind;
  endgroup

  covergroup cover_operand_error with function sample (int beat, bit [1:0] resp);
    option.per_instance = 1;
    beat_place: coverpoint beat {bins only = {BEAT_ONLY}; bins first = {BEAT_FIRST}; bins last = {BEAT_LAST};}
    error_kind: coverpoint resp {bins slverr = {2'b10}; bins decerr = {2'b11};}
  endgroup

  // KEY PORT
  covergroup cover_key with function sample (int mode, bit [7:0] status, bit [31:0] control, bit short_packet);
    option.per_instance = 1;
    plan: coverpoint mode {
      bins serve = {KEY_SERVE};
      bins error_stop = {KEY_ERROR_STOP};
      bins error_on = {KEY_ERROR_ON};
      bins early_stop = {KEY_EARLY_STOP};
      bins early_on = {KEY_EARLY_ON};
      bins no_last = {KEY_NO_LAST};
      bins partial = {KEY_PARTIAL};
      bins silent = {KEY_SILENT};
    }
    packet_status: coverpoint status {
      bins done = {CoverDone};
      bins not_invertible = {CoverNotInvertible};
      bins zero_operand = {CoverZeroOperand};
      bins range_error = {CoverRangeError};
      bins aborted = {CoverAborted};
      bins key_error = {CoverKeyError};
    }
    operation: coverpoint control[3:0] {bins xgcd = {4'd1}; bins inv = {4'd2};}
    mode_bit: coverpoint control[4] {bins fast = {1'b0}; bins constant_time = {1'b1};}
    length: coverpoint short_packet {bins full = {1'b0}; bins status_only = {1'b1};}
    operation_mode: cross operation, mode_bit;
  endgroup

  covergroup cover_key_events with function sample (int event_kind, bit flag);
    option.per_instance = 1;
    dropped_word: coverpoint flag iff (event_kind == 0) {bins word = {1'b0}; bins last_word = {1'b1};}
    withdrawn: coverpoint flag iff (event_kind == 1) {bins by_timeout = {1'b0}; bins by_abort = {1'b1};}
    open_requests: coverpoint flag iff (event_kind == 2) {bins several = {1'b1};}
  endgroup

  // INTERRUPTS
  covergroup cover_irq with function sample (int path, int unsigned count, int unsigned timeout, bit enabled);
    option.per_instance = 1;
    irq_path: coverpoint path {bins count = {0}; bins flag = {1}; bins timer = {2}; bins error = {3};}
    count_setting: coverpoint (count > 2 ? 2 : count) {bins zero = {0}; bins one = {1}; bins several = {2};}
    timer_setting: coverpoint (timeout != 0) {bins off = {1'b0}; bins on = {1'b1};}
    masked: coverpoint enabled {bins masked = {1'b0}; bins enabled = {1'b1};}
  endgroup

  // REGISTER PORT
  covergroup cover_register with function sample (int region, bit write, bit [1:0] resp);
    option.per_instance = 1;
    address_region: coverpoint region {
      bins shared = {REGION_GLOBAL};
      bins per_context = {REGION_CONTEXT};
      bins debug = {REGION_DEBUG};
      bins unmapped = {REGION_UNMAPPED};
    }
    direction: coverpoint write {bins read = {1'b0}; bins write = {1'b1};}
    response: coverpoint resp {bins okay = {2'b00}; bins slverr = {2'b10};}
    region_direction: cross address_region, direction;
  endgroup

  covergroup cover_refused with function sample (int kind, bit lock);
    option.per_instance = 1;
    refused_kind: coverpoint kind {
      bins unmapped = {REFUSED_UNMAPPED};
      bins read_only = {REFUSED_READ_ONLY};
      bins partial_strobe = {REFUSED_STROBE};
      bins debug = {REFUSED_DEBUG};
      bins doorbell = {REFUSED_DOORBELL};
      bins cq_head = {REFUSED_CQ_HEAD};
      bins configuration = {REFUSED_CONFIG};
    }
    locked: coverpoint lock {bins open = {1'b0}; bins locked = {1'b1};}
  endgroup

  covergroup cover_debug with function sample (int register_index, bit write, bit [1:0] resp, bit strap);
    option.per_instance = 1;
    debug_register: coverpoint register_index {
      bins control = {0}; bins status = {1}; bins select = {2}; bins data = {3};
    }
    direction: coverpoint write {bins read = {1'b0}; bins write = {1'b1};}
    response: coverpoint resp {bins okay = {2'b00}; bins slverr = {2'b10};}
    strap_level: coverpoint strap {bins low = {1'b0}; bins high = {1'b1};}
    register_response: cross debug_register, response;
  endgroup

  covergroup cover_halt with function sample (bit halt, bit step, bit secret_open, bit okay);
    option.per_instance = 1;
    halt_bit: coverpoint halt {bins resume = {1'b0}; bins halt = {1'b1};}
    step_request: coverpoint step iff (halt) {bins step = {1'b1};}
    beside_secret: coverpoint secret_open iff (halt && okay) {bins none = {1'b0}; bins secret_open = {1'b1};}
  endgroup

  // RESET
  covergroup cover_reset with function sample (bit traffic, bit secret_open, bit halted);
    option.per_instance = 1;
    in_traffic: coverpoint traffic {bins quiet = {1'b0}; bins traffic = {1'b1};}
    secret_cut: coverpoint secret_open {bins secret_open = {1'b1};}
    while_halted: coverpoint halted {bins halted = {1'b1};}
  endgroup

  covergroup cover_first_access with function sample (int unsigned edges, bit write);
    option.per_instance = 1;
    after_release: coverpoint (edges > 4 ? 4 : edges) {bins first_cycle = {[0 : 3]}; bins later = {4};}
    direction: coverpoint write {bins read = {1'b0}; bins write = {1'b1};}
  endgroup

  cover_job job_cover = new();
  cover_secret_record secret_record_cover = new();
  cover_ring ring_cover = new();
  cover_cq_fill cq_fill_cover = new();
  cover_operands operand_cover = new();
  cover_abort abort_cover = new();
  cover_axi_error axi_error_cover = new();
  cover_operand_error operand_error_cover = new();
  cover_key key_cover = new();
  cover_key_events key_event_cover = new();
  cover_irq irq_cover = new();
  cover_register register_cover = new();
  cover_refused refused_cover = new();
  cover_debug debug_cover = new();
  cover_halt halt_cover = new();
  cover_reset reset_cover = new();
  cover_first_access first_access_cover = new();

  slx_tb_env env_cover;

  // CLASSIFICATION
  function automatic int cover_region(bit [11:0] address);
    if (address < 12'h054) return address inside {12'h028, 12'h02C} ? REGION_UNMAPPED : REGION_GLOBAL;
    if (address >= 12'h100 && address < 12'h100 + 12'h40 * NUM_CTX && address[5:0] <= 6'h28) return REGION_CONTEXT;
    if (address >= 12'h800 && address < 12'h810) return REGION_DEBUG;
    return REGION_UNMAPPED;
  endfunction

  function automatic bit cover_read_only(bit [11:0] address);
    if (address < 12'h100) return !(address inside {12'h008, 12'h010, 12'h014, 12'h018, 12'h01C, 12'h020});
    if (address >= 12'h800) return address inside {12'h804, 12'h80C};
    return address[5:0] inside {6'h18, 6'h20, 6'h28};
  endfunction

  function automatic int cover_target(bit [63:0] address, bit write);
    if (env_cover == null) return write ? TARGET_RESULT : TARGET_OPERAND;
    foreach (env_cover.ctx[c]) begin
      automatic slx_tb_ctx context_model = env_cover.ctx[c];
      if (!write && address >= context_model.sq_base && address < context_model.sq_base + 64 * context_model.sq_size())
        return TARGET_DESCRIPTOR;
      if (write && address >= context_model.cq_base && address < context_model.cq_base + 16 * context_model.cq_size())
        return TARGET_RECORD;
    end
    return write ? TARGET_RESULT : TARGET_OPERAND;
  endfunction

  function automatic int cover_beat_place(bit last, int unsigned beat);
    if (last) return beat == 0 ? BEAT_ONLY : BEAT_LAST;
    return beat == 0 ? BEAT_FIRST : BEAT_MIDDLE;
  endfunction

  function automatic bit cover_secret_open();
    if (env_cover == null || env_cover.key == null) return 1'b0;
    return env_cover.key.open_count() != 0;
  endfunction

  // PORT EVENTS
  bit [11:0] cover_aw_address;
  bit [31:0] cover_w_data;
  bit [3:0] cover_w_strb;
  bit cover_aw_taken;
  bit cover_w_taken;
  bit [11:0] cover_ar_address;
  bit cover_lock;
  bit [3:0] cover_halts;
  int unsigned cover_coal_count;
  int unsigned cover_coal_timeout;
  bit cover_first_seen;
  int unsigned cover_read_beat;
  bit [63:0] cover_read_bursts[$];  // burst addresses in issue order, every burst uses ID 0
  bit [63:0] cover_write_bursts[$];

  always @(posedge clk) begin
    if (!ctl.rst_n) begin
      cover_aw_taken <= 1'b0;
      cover_w_taken <= 1'b0;
      cover_lock <= 1'b0;
      cover_halts <= '0;
      cover_coal_count <= 1;
      cover_coal_timeout <= 0;
      cover_first_seen <= 1'b0;
      cover_read_beat <= 0;
      cover_read_bursts.delete();
      cover_write_bursts.delete();
    end else begin
      // register writes
      if (axil.awvalid && axil.awready) begin
        cover_aw_address <= axil.awaddr;
        cover_aw_taken   <= 1'b1;
      end
      if (axil.wvalid && axil.wready) begin
        cover_w_data  <= axil.wdata;
        cover_w_strb  <= axil.wstrb;
        cover_w_taken <= 1'b1;
      end
      if (axil.arvalid && axil.arready) cover_ar_address <= axil.araddr;
      if (!cover_first_seen && ((axil.awvalid && axil.awready) || (axil.arvalid && axil.arready))) begin
        cover_first_seen <= 1'b1;
        first_access_cover.sample(since_release, axil.awvalid && axil.awready);
      end
      if (axil.bvalid && axil.bready) begin
        automatic bit [11:0] address = {cover_aw_address[11:2], 2'b00};
        automatic bit okay = axil.bresp == 2'b00;
        cover_aw_taken <= 1'b0;
        cover_w_taken  <= 1'b0;
        register_cover.sample(cover_region(address), 1'b1, axil.bresp);
        if (cover_region(address) == REGION_DEBUG)
          debug_cover.sample(int'(address[3:2]), 1'b1, axil.bresp, ctl.debug_en);
        if (!okay) begin
          automatic int kind = REFUSED_CONFIG;
          if (cover_region(address) == REGION_UNMAPPED) kind = REFUSED_UNMAPPED;
          else if (cover_w_strb != 4'hF) kind = REFUSED_STROBE;
          else if (cover_region(address) == REGION_DEBUG && !cover_read_only(address)) kind = REFUSED_DEBUG;
          else if (cover_read_only(address)) kind = REFUSED_READ_ONLY;
          else if (cover_region(address) == REGION_CONTEXT && address[5:0] == REG_SQ_TAIL[5:0]) kind = REFUSED_DOORBELL;
          else if (cover_region(address) == REGION_CONTEXT && address[5:0] == REG_CQ_HEAD[5:0]) kind = REFUSED_CQ_HEAD;
          refused_cover.sample(kind, cover_lock);
        end else begin
          if (address == REG_CTRL && cover_w_data[0]) cover_lock <= 1'b1;
          if (address == REG_COAL_COUNT) cover_coal_count <= cover_w_data[7:0];
          if (address == REG_COAL_TIMEOUT) cover_coal_timeout <= cover_w_data[15:0];
          if (address == REG_DBG_CTRL) begin
            cover_halts[cover_w_data[5:4]] <= cover_w_data[0];
            halt_cover.sample(cover_w_data[0], cover_w_data[1], cover_secret_open(), 1'b1);
          end
          if (cover_region(
                  address
              ) == REGION_CONTEXT && address[5:0] == REG_CTX_CTRL[5:0] && cover_w_data[1] && env_cover != null) begin
            automatic slx_tb_ctx context_model = env_cover.ctx[(address-12'h100)>>6];
            automatic bit secret = 1'b0;
            foreach (context_model.pending[i]) if (context_model.pending[i].control[5]) secret = 1'b1;
            abort_cover.sample(context_model.pending.size(), secret);
          end
        end
      end

      // register reads
      if (axil.rvalid && axil.rready) begin
        automatic bit [11:0] address = {cover_ar_address[11:2], 2'b00};
        register_cover.sample(cover_region(address), 1'b0, axil.rresp);
        if (cover_region(address) == REGION_DEBUG)
          debug_cover.sample(int'(address[3:2]), 1'b0, axil.rresp, ctl.debug_en);
        if (axil.rresp != 2'b00)
          refused_cover.sample(cover_region(address) == REGION_UNMAPPED ? REFUSED_UNMAPPED : REFUSED_DEBUG, cover_lock);
        if (address == REG_IRQ_STATUS && axil.rresp == 2'b00 && axil.rdata[31:16] != 0)
          irq_cover.sample(3, cover_coal_count, cover_coal_timeout, 1'b1);
      end

      // memory errors, then the burst queues, so a response is matched with its own burst
      if (axi.rvalid && axi.rready && axi.rresp[1]) begin
        automatic int target = cover_target(cover_read_bursts.size() != 0 ? cover_read_bursts[0] : 64'h0, 1'b0);
        axi_error_cover.sample(target, axi.rresp);
        if (target == TARGET_OPERAND)
          operand_error_cover.sample(cover_beat_place(axi.rlast, cover_read_beat), axi.rresp);
      end
      if (axi.bvalid && axi.bready && axi.bresp[1])
        axi_error_cover.sample(cover_target(cover_write_bursts.size() != 0 ? cover_write_bursts[0] : 64'h0, 1'b1),
                               axi.bresp);
      if (axi.rvalid && axi.rready) cover_read_beat <= axi.rlast ? 0 : cover_read_beat + 1;
      if (axi.arvalid && axi.arready) cover_read_bursts.push_back(axi.araddr);
      if (axi.rvalid && axi.rready && axi.rlast && cover_read_bursts.size() != 0) void'(cover_read_bursts.pop_front());
      if (axi.awvalid && axi.awready) cover_write_bursts.push_back(axi.awaddr);
      if (axi.bvalid && axi.bready && cover_write_bursts.size() != 0) void'(cover_write_bursts.pop_front());
    end
  end

  // reset in traffic
  always @(negedge ctl.rst_n) begin
    if (env_cover != null && slx_tb_cycle > 20)
      reset_cover.sample(!env_cover.mem.idle() || env_cover.outstanding() != 0, cover_secret_open(), cover_halts != 0);
  end

  // CLASS EVENTS
  always @(negedge clk) begin
    while (slx_tb_cover_queue.size() != 0) begin
      automatic slx_tb_cover_t entry = slx_tb_cover_queue.pop_front();
      case (entry.kind)
        COVER_RECORD: begin
          automatic bit [31:0] control = entry.value[0];
          automatic bit [31:0] ring = entry.value[1];
          automatic int unsigned contexts = 0;
          if (env_cover != null) foreach (env_cover.ctx[c]) if (env_cover.ctx[c].active) contexts++;
          job_cover.sample(control[3:0], control[4], control[5], ring[7:0], contexts);
          if (control[5]) secret_record_cover.sample(ring[7:0]);
          ring_cover.sample(ring[8], ring[9], ring[10], ring[15:12], ring[19:16]);
          if (ring[7:0] inside {CoverDone, CoverNotInvertible} && !control[5])
            operand_cover.sample(entry.value[2][4:0], entry.value[3][15:0], entry.value[3][31:16]);
        end
        COVER_KEY_PACKET: key_cover.sample(entry.value[0], entry.value[1][7:0], entry.value[2], entry.value[3][0]);
        COVER_KEY_DROP: begin
          key_event_cover.sample(0, entry.value[0][0]);
          if (entry.value[2] > 1) key_event_cover.sample(2, 1'b1);
        end
        COVER_KEY_WITHDRAW: key_event_cover.sample(1, entry.value[0][0]);
        COVER_CQ_FILL: cq_fill_cover.sample(entry.value[0], entry.value[1]);
        COVER_IRQ: irq_cover.sample(entry.value[0], cover_coal_count, entry.value[2], entry.value[3][0]);
        default: ;
      endcase
    end
  end
