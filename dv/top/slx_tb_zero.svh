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
