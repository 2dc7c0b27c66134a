  // ZEROIZATION WATCH
  `include "slx_tb_zero_paths.svh"

  localparam int unsigned StageBankCount = NUM_CORES * ZeroStageBanks;
  localparam int unsigned ResultBankCount = NUM_CORES * ZeroResultBanks;

  logic [StageBankCount-1:0] stage_bank_zero;
  logic [StageBankCount-1:0][63:0] stage_bank_hash;
  logic [ResultBankCount-1:0] result_bank_zero;
  logic [ResultBankCount-1:0][63:0] result_bank_hash;
  logic [StageBankCount-1:0][63:0] stage_bank_snapshot;
  logic [ResultBankCount-1:0][63:0] result_bank_snapshot;

  // Each bank is folded only when its storage changes, so the watch costs
  // nothing in the tests that do not arm it.
  for (genvar core = 0; core < NUM_CORES; core++) begin : g_zero_core
    for (genvar i = 0; i < ZeroStageBanks; i++) begin : g_stage
      always_comb begin
        logic [63:0] hash;
        logic zero;
        hash = '0;
        zero = 1'b1;
        foreach (`SLX_TB_STAGE_BANK(core, i / 4, (i / 2) % 2, i % 2)[row]) begin
          hash = {hash[62:0], hash[63]} ^ 64'(`SLX_TB_STAGE_BANK(core, i / 4, (i / 2) % 2, i % 2)[row]);
          if (`SLX_TB_STAGE_BANK(core, i / 4, (i / 2) % 2, i % 2)[row] != '0) zero = 1'b0;
        end
        stage_bank_hash[core*ZeroStageBanks+i] = hash;
        stage_bank_zero[core*ZeroStageBanks+i] = zero;
      end
    end

    for (genvar i = 0; i < ZeroResultBanks; i++) begin : g_result
      always_comb begin
        logic [63:0] hash;
        logic zero;
        hash = '0;
        zero = 1'b1;
        foreach (`SLX_TB_RESULT_BANK(core, i / 2, i % 2)[row]) begin
          hash = {hash[62:0], hash[63]} ^ 64'(`SLX_TB_RESULT_BANK(core, i / 2, i % 2)[row]);
          if (`SLX_TB_RESULT_BANK(core, i / 2, i % 2)[row] != '0) zero = 1'b0;
        end
        result_bank_hash[core*ZeroResultBanks+i] = hash;
        result_bank_zero[core*ZeroResultBanks+i] = zero;
      end
    end
  end

  // Sampled before each rising edge, so a record AW is seen in its own cycle.
  always @(negedge clk) begin
    if (slx_tb_zero_arm) begin
      slx_tb_zero_arm = 1'b0;
      slx_tb_zero_done = 1'b0;
      slx_tb_zero_watching = 1'b1;
      stage_bank_snapshot = stage_bank_hash;
      result_bank_snapshot = result_bank_hash;
      slx_tb_zero_stage_touched = '0;
      slx_tb_zero_result_touched = '0;
    end else if (slx_tb_zero_watching) begin
      for (int unsigned i = 0; i < StageBankCount; i++)
      if (stage_bank_hash[i] != stage_bank_snapshot[i]) slx_tb_zero_stage_touched[i] = 1'b1;
      for (int unsigned i = 0; i < ResultBankCount; i++)
      if (result_bank_hash[i] != result_bank_snapshot[i]) slx_tb_zero_result_touched[i] = 1'b1;
    end
    // flags at the record AW, or at a sample request
    if (slx_tb_zero_sample || (slx_tb_zero_watching && axi.awvalid === 1'b1 && axi.awaddr >= slx_tb_zero_low &&
                               axi.awaddr < slx_tb_zero_high)) begin
      for (int unsigned i = 0; i < StageBankCount; i++) begin
        slx_tb_zero_stage_clear[i] = stage_bank_zero[i];
        slx_tb_zero_stage_moved[i] = stage_bank_hash[i] != stage_bank_snapshot[i];
      end
      for (int unsigned i = 0; i < ResultBankCount; i++) begin
        slx_tb_zero_result_clear[i] = result_bank_zero[i];
        slx_tb_zero_result_moved[i] = result_bank_hash[i] != result_bank_snapshot[i];
      end
      if (!slx_tb_zero_sample) slx_tb_zero_cycle = slx_tb_cycle;
      slx_tb_zero_sample = 1'b0;
      slx_tb_zero_watching = 1'b0;
      slx_tb_zero_done = 1'b1;
    end
  end

  // CORE CLEAR WATCH
  // Z_core ends in the cycle before a core offers the result of a secret job,
  // so every register below must read zero in the first cycle of that offer.
  // Each register is named once, by its path below slx_core.
`define SLX_TB_CLEARED(path) \
  begin \
    read++; \
    if (`SLX_TB_CORE(core).path != '0) begin \
      dirty++; \
      slx_tb_error($sformatf( \
          "core %0d: %s reads %0h at the end of its zeroization", core, `"path`", `SLX_TB_CORE(core).path)); \
    end \
  end
`define SLX_TB_CLEARED_LANE(lane) \
  `SLX_TB_CLEARED(u_cpa.lane.saved_q) \
  `SLX_TB_CLEARED(u_cpa.lane.pair_sum_q) \
  `SLX_TB_CLEARED(u_cpa.lane.pair_carry_q) \
  `SLX_TB_CLEARED(u_cpa.lane.cin0_q) \
  `SLX_TB_CLEARED(u_cpa.lane.low0_q) \
  `SLX_TB_CLEARED(u_cpa.lane.low1_q) \
  `SLX_TB_CLEARED(u_cpa.lane.high0_q) \
  `SLX_TB_CLEARED(u_cpa.lane.high1_q) \
  `SLX_TB_CLEARED(u_cpa.lane.cin1_q) \
  `SLX_TB_CLEARED(u_cpa.lane.carry_q) \
  `SLX_TB_CLEARED(u_cpa.lane.word_q)

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_clear_core
    bit offered;  // the offer of the previous cycle is still open

    always @(negedge clk) begin
      if (slx_tb_clear_watch && !offered && u_top.res_done_valid[core] === 1'b1 &&
          u_top.res_done[core].job.secret === 1'b1) begin
        automatic int unsigned read = 0;
        automatic int unsigned dirty = 0;

        // a, b, u, y, m and n
        `SLX_TB_CLEARED(u_red.ab_sum_q[0])
        `SLX_TB_CLEARED(u_red.ab_carry_q[0])
        `SLX_TB_CLEARED(u_red.ab_sum_q[1])
        `SLX_TB_CLEARED(u_red.ab_carry_q[1])
        `SLX_TB_CLEARED(u_red.gen_bezout[0].u_var.sum_q)
        `SLX_TB_CLEARED(u_red.gen_bezout[0].u_var.carry_q)
        `SLX_TB_CLEARED(u_red.gen_bezout[1].u_var.sum_q)
        `SLX_TB_CLEARED(u_red.gen_bezout[1].u_var.carry_q)
        `SLX_TB_CLEARED(u_red.gen_bezout[2].u_var.sum_q)
        `SLX_TB_CLEARED(u_red.gen_bezout[2].u_var.carry_q)
        `SLX_TB_CLEARED(u_red.gen_bezout[3].u_var.sum_q)
        `SLX_TB_CLEARED(u_red.gen_bezout[3].u_var.carry_q)
        `SLX_TB_CLEARED(u_red.zero_q)

        // constants
        `SLX_TB_CLEARED(u_red.a0_q)
        `SLX_TB_CLEARED(u_red.b0_q)
        `SLX_TB_CLEARED(u_red.a3_q)
        `SLX_TB_CLEARED(u_red.b3_q)
        `SLX_TB_CLEARED(u_ctl.kb0_q)
        `SLX_TB_CLEARED(u_ctl.neg_vb0_q)

        // delta, counters and zero flags
        `SLX_TB_CLEARED(u_ctl.delta_q)
        `SLX_TB_CLEARED(u_ctl.delta_parity_q)
        `SLX_TB_CLEARED(u_ctl.zero_seen_q)
        `SLX_TB_CLEARED(u_ctl.zero_before_q)
        `SLX_TB_CLEARED(u_ctl.zero_lagged_q)
        `SLX_TB_CLEARED(u_seq.count1_q)
        `SLX_TB_CLEARED(u_seq.count2_q)
        `SLX_TB_CLEARED(u_seq.iter1_q)
        `SLX_TB_CLEARED(u_seq.iter2_q)
        `SLX_TB_CLEARED(u_seq.zero1_q)
        `SLX_TB_CLEARED(u_seq.zero2_q)

        // CPA lanes, output registers and word buffer
        `SLX_TB_CLEARED_LANE(u_lane_a)
        `SLX_TB_CLEARED_LANE(u_lane_b)
        `SLX_TB_CLEARED(u_cpa.previous_a_q)
        `SLX_TB_CLEARED(u_cpa.previous_b_q)
        `SLX_TB_CLEARED(u_cpa.out_a_q)
        `SLX_TB_CLEARED(u_cpa.out_b_q)
        `SLX_TB_CLEARED(u_cpa.sign_a_q)
        `SLX_TB_CLEARED(u_cpa.sign_b_q)
        `SLX_TB_CLEARED(u_cpa.unit_one_q)
        `SLX_TB_CLEARED(u_cpa.unit_minus_q)
        `SLX_TB_CLEARED(u_cpa.load_top_a_q)
        `SLX_TB_CLEARED(u_cpa.load_top_b_q)
        `SLX_TB_CLEARED(u_cpa.modulus_top_q)
        foreach (`SLX_TB_CORE(core).u_cpa.u_buffer.storage_q[entry]) begin
          read++;
          if (`SLX_TB_CORE(core).u_cpa.u_buffer.storage_q[entry] != '0) begin
            dirty++;
            slx_tb_error($sformatf(
                         "core %0d: u_cpa.u_buffer.storage_q[%0d] reads %0h at the end of its zeroization",
                         core,
                         entry,
                         `SLX_TB_CORE(core).u_cpa.u_buffer.storage_q[entry]
                         ));
          end
        end

        // checker residues
        `SLX_TB_CLEARED(u_chk.res_sum_q)
        `SLX_TB_CLEARED(u_chk.res_carry_q)
        `SLX_TB_CLEARED(u_chk.port_sum_q)
        `SLX_TB_CLEARED(u_chk.port_carry_q)
        `SLX_TB_CLEARED(u_chk.written_q)
        `SLX_TB_CLEARED(u_chk.g_sum_q)
        `SLX_TB_CLEARED(u_chk.g_carry_q)
        `SLX_TB_CLEARED(u_chk.binary_q)
        `SLX_TB_CLEARED(u_chk.digits_u_q)
        `SLX_TB_CLEARED(u_chk.digits_m_q)
        `SLX_TB_CLEARED(u_chk.times_a0_q)
        `SLX_TB_CLEARED(u_chk.times_b0_q)
        `SLX_TB_CLEARED(u_chk.product_sum_q)
        `SLX_TB_CLEARED(u_chk.product_carry_q)
        `SLX_TB_CLEARED(u_chk.coef_sum_q)
        `SLX_TB_CLEARED(u_chk.coef_carry_q)
        `SLX_TB_CLEARED(u_chk.mod_sum_q)
        `SLX_TB_CLEARED(u_chk.mod_carry_q)
        `SLX_TB_CLEARED(u_chk.low0_q)
        `SLX_TB_CLEARED(u_chk.low1_q)
        `SLX_TB_CLEARED(u_chk.high0_q)
        `SLX_TB_CLEARED(u_chk.high1_q)
        `SLX_TB_CLEARED(u_chk.resolved_q)
        `SLX_TB_CLEARED(u_chk.exponent_q)
        `SLX_TB_CLEARED(u_chk.sign_q)

        slx_tb_clear_count[core]++;
        slx_tb_clear_dirty[core] += dirty;
        slx_tb_clear_registers = read;
      end
      offered = u_top.res_done_valid[core] === 1'b1 && u_top.res_done_ready[core] !== 1'b1;
    end
  end

`undef SLX_TB_CLEARED
`undef SLX_TB_CLEARED_LANE

  // STAGE SCAN WATCH
  // A secret slot is followed from its key grant. Its clearing starts in the
  // cycle after the core releases it, or after the abort of its context when
  // no core took it, and lasts ceil(W/128) + 1 cycles, so the slot is read in
  // the cycle after that. Only one secret slot per stage is followed at a time.
  // A stage that has not streamed since the grant keeps the stream values it
  // held before, which no word of this job produced. They must then read as
  // they did at the grant, and zero once any stream has run.
  localparam int unsigned SlotClearCycles = (W + 127) / 128 + 1;

`define SLX_TB_SCRUBBED(unit, path) \
  begin \
    read++; \
    if (`SLX_TB_STAGE(core).unit.path != '0) begin \
      dirty++; \
      slx_tb_error($sformatf( \
          "core %0d slot %0d: %s reads %0h %s", core, slot, `"unit.path`", `SLX_TB_STAGE(core).unit.path, where)); \
    end \
  end
`define SLX_TB_STREAM_KEPT(path, index) \
  begin \
    read++; \
    if (streamed ? `SLX_TB_STORE(core).path != '0 : 64'(`SLX_TB_STORE(core).path) != stream_before[index]) begin \
      dirty++; \
      slx_tb_error($sformatf( \
          "core %0d slot %0d: u_store.%s reads %0h%s %s", core, slot, `"path`", `SLX_TB_STORE(core).path, \
          streamed ? "" : $sformatf(", %0h at the grant and no stream since", stream_before[index]), where)); \
    end \
  end

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_scan_core
    bit held;  // a secret job holds slot
    bit taken;
    bit known;  // slot names the last secret slot of this stage
    bit slot;
    bit [3:0] ctx;
    bit [3:0] key_id;
    longint unsigned cleared;  // first cycle with the slot free, zero when none is due
    bit streamed;  // a stream ran on this stage since the grant
    bit [63:0] stream_before[7];  // stream registers at the grant

    function automatic void check(string where, bit idle);
      int unsigned read = 0;
      int unsigned dirty = 0;

      // scan results of the last beat or key word
      if (`SLX_TB_INTAKE(core).stat_valid_q !== 1'b1 || `SLX_TB_INTAKE(core).stat_slot_q == slot) begin
        `SLX_TB_SCRUBBED(u_intake, stat_nonzero_q)
        `SLX_TB_SCRUBBED(u_intake, stat_range_q)
        `SLX_TB_SCRUBBED(u_intake, stat_low_q)
        `SLX_TB_SCRUBBED(u_intake, stat_high_q)
      end

      // flags and statistics of the slot
      `SLX_TB_SCRUBBED(u_slots, nonzero_q[slot])
      `SLX_TB_SCRUBBED(u_slots, range_q[slot])
      `SLX_TB_SCRUBBED(u_slots, op_status_q[slot])
      `SLX_TB_SCRUBBED(u_slots, low_q[slot][0])
      `SLX_TB_SCRUBBED(u_slots, low_q[slot][1])
      `SLX_TB_SCRUBBED(u_slots, high_q[slot][0])
      `SLX_TB_SCRUBBED(u_slots, high_q[slot][1])
      `SLX_TB_SCRUBBED(u_slots, power_q[slot])
      `SLX_TB_SCRUBBED(u_slots, swap_q[slot])
      `SLX_TB_SCRUBBED(u_slots, bitlen_a_q[slot])
      `SLX_TB_SCRUBBED(u_slots, bitlen_b_q[slot])

      // word stream, once it has stopped
      if (`SLX_TB_STORE(core).stream_active_q !== 1'b1 && `SLX_TB_STORE(core).fetch_valid_q !== 1'b1) begin
        `SLX_TB_STREAM_KEPT(stream_offset_q, 0)
        `SLX_TB_STREAM_KEPT(stream_shift_q, 1)
        `SLX_TB_STREAM_KEPT(stream_swap_q, 2)
        `SLX_TB_STREAM_KEPT(fetch_shift_q, 3)
        `SLX_TB_STREAM_KEPT(fetch_swap_q, 4)
        `SLX_TB_STREAM_KEPT(stream_substitute_q, 5)
        `SLX_TB_STREAM_KEPT(fetch_substitute_q, 6)
      end else if (idle) begin
        slx_tb_error($sformatf("core %0d: a word stream runs on an idle stage %s", core, where));
      end

      slx_tb_scan_dirty[core] += dirty;
      slx_tb_scan_registers = read;
    endfunction

    always @(negedge clk) begin
      if (!slx_tb_scan_watch || ctl.rst_n !== 1'b1) begin
        held = 1'b0;
        known = 1'b0;
        cleared = 0;
        slx_tb_scan_sample[core] = 1'b0;
      end else begin
        if (cleared != 0 && slx_tb_cycle == cleared) begin
          check("at the end of its clearing", 0);
          slx_tb_scan_ends[core]++;
          cleared = 0;
        end
        if (slx_tb_scan_sample[core]) begin
          if (!known) slx_tb_error($sformatf("core %0d: no secret slot to read %s", core, slx_tb_scan_where));
          else if (held || cleared != 0)
            slx_tb_error($sformatf("core %0d: slot %0d not yet cleared %s", core, slot, slx_tb_scan_where));
          else check(slx_tb_scan_where, 1);
          slx_tb_scan_sample[core] = 1'b0;
        end

        if (`SLX_TB_STORE(core).stream_active_q === 1'b1 || `SLX_TB_STORE(core).fetch_valid_q === 1'b1)
          streamed = 1'b1;

        // grant, take, then release or abort
        if (`SLX_TB_STAGE(core).key_req_valid_o === 1'b1 && `SLX_TB_STAGE(core).key_grant_i === 1'b1) begin
          if (held || cleared != 0)
            slx_tb_error($sformatf("core %0d: a second secret slot is granted while slot %0d is followed", core, slot));
          held = 1'b1;
          taken = 1'b0;
          known = 1'b1;
          slot = `SLX_TB_STAGE(core).key_req_slot_o;
          ctx = 4'(`SLX_TB_STAGE(core).key_req_ctx_o);
          key_id = 4'(`SLX_TB_STAGE(core).key_grant_id_i);
          streamed = 1'b0;
          stream_before[0] = 64'(`SLX_TB_STORE(core).stream_offset_q);
          stream_before[1] = 64'(`SLX_TB_STORE(core).stream_shift_q);
          stream_before[2] = 64'(`SLX_TB_STORE(core).stream_swap_q);
          stream_before[3] = 64'(`SLX_TB_STORE(core).fetch_shift_q);
          stream_before[4] = 64'(`SLX_TB_STORE(core).fetch_swap_q);
          stream_before[5] = 64'(`SLX_TB_STORE(core).stream_substitute_q);
          stream_before[6] = 64'(`SLX_TB_STORE(core).fetch_substitute_q);
        end else if (held && !taken && `SLX_TB_STAGE(core).job_take_i === 1'b1 &&
                     `SLX_TB_STAGE(core).job_o.job.secret === 1'b1 &&
                     4'(`SLX_TB_STAGE(core).job_o.job.key_id) == key_id) begin
          taken = 1'b1;
        end else if (held && !taken && `SLX_TB_STAGE(core).abort_i[ctx] === 1'b1) begin
          held = 1'b0;
          cleared = slx_tb_cycle + SlotClearCycles + 1;
          slx_tb_scan_aborted[core] = 1'b1;
        end else if (held && taken && `SLX_TB_STAGE(core).release_i === 1'b1) begin
          held = 1'b0;
          cleared = slx_tb_cycle + SlotClearCycles + 1;
          slx_tb_scan_aborted[core] = 1'b0;
        end
      end
    end
  end

`undef SLX_TB_SCRUBBED
`undef SLX_TB_STREAM_KEPT
