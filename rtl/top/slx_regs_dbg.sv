// Debug window of the register file, with the halt and step bits of each core.
`include "slx_assert.svh"

module slx_regs_dbg
  import slx_core_pkg::*;
#(
    parameter int unsigned NUM_CORES = 2
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                 permitted_i,    // strap set, lock clear, sweep done
    input logic [NUM_CORES-1:0] core_secret_i,
    input logic [NUM_CORES-1:0] secret_offer_i,

    input logic        ctrl_write_i,    // accepted DBG_CTRL write
    input logic        ctrl_pending_i,  // DBG_CTRL write held for its late cycle
    input logic        select_write_i,  // accepted DBG_SELECT write
    input logic [31:0] data_i,

    output logic        named_permitted_o,  // core named by the write data
    output logic        sel_permitted_o,
    output logic        sel_halt_o,
    output logic        sel_step_o,
    output logic        sel_halted_o,
    output logic        sel_ready_o,
    output logic [ 3:0] sel_state_o,
    output logic [31:0] sel_data_o,
    output logic [ 1:0] core_o,
    output logic [ 3:0] register_o,
    output logic [ 7:0] word_o,

    output slx_dbg_req_t [NUM_CORES-1:0] dbg_req_o,
    input  slx_dbg_rsp_t [NUM_CORES-1:0] dbg_rsp_i,
    output logic         [NUM_CORES-1:0] core_halted_o
);

  // SELECTION
  logic [1:0] core_q;
  logic [3:0] register_q;
  logic [7:0] word_q;
  logic select_q;  // DBG_SELECT written in the previous cycle

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      core_q <= '0;
      register_q <= '0;
      word_q <= '0;
      select_q <= 1'b0;
    end else begin
      select_q <= select_write_i;
      if (ctrl_write_i) core_q <= data_i[5:4];
      if (select_write_i) begin
        register_q <= data_i[3:0];
        word_q <= data_i[15:8];
      end
    end
  end

  // SELECTED CORE
  // A core loses its halt bit and waiting step one cycle after its permission
  // drops, so a core that takes a secret job always runs it.
  logic [NUM_CORES-1:0] core_permitted;
  logic [NUM_CORES-1:0] halt_q;
  logic [NUM_CORES-1:0] step_q;
  slx_dbg_rsp_t sel_rsp;

  assign core_permitted = {NUM_CORES{permitted_i}} & ~core_secret_i;

  always_comb begin
    named_permitted_o = 1'b0;
    sel_permitted_o = 1'b0;
    sel_halt_o = 1'b0;
    sel_step_o = 1'b0;
    sel_rsp = '0;
    for (int unsigned k = 0; k < NUM_CORES; k++) begin
      if (data_i[5:4] == 2'(k)) named_permitted_o = core_permitted[k] && !secret_offer_i[k];
      if (core_q == 2'(k)) begin
        sel_permitted_o = core_permitted[k];
        sel_halt_o = halt_q[k];
        sel_step_o = step_q[k];
        sel_rsp = dbg_rsp_i[k];
      end
    end
  end

  assign sel_halted_o = sel_halt_o && !sel_step_o && sel_rsp.halted;
  assign sel_ready_o = sel_halted_o && sel_rsp.ready && !select_q;
  assign sel_state_o = sel_rsp.state;
  assign sel_data_o = sel_rsp.data;

  assign core_o = core_q;
  assign register_o = register_q;
  assign word_o = word_q;

  // HALT AND STEP
  for (genvar k = 0; k < NUM_CORES; k++) begin : gen_core
    logic write_here;

    assign write_here = ctrl_write_i && data_i[5:4] == 2'(k);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        halt_q[k] <= 1'b0;
        step_q[k] <= 1'b0;
      end else if (!core_permitted[k]) begin
        halt_q[k] <= 1'b0;
        step_q[k] <= 1'b0;
      end else if (write_here) begin
        halt_q[k] <= data_i[0];
        step_q[k] <= data_i[0] && ((step_q[k] && !dbg_rsp_i[k].step_taken) || data_i[1]);
      end else if (dbg_rsp_i[k].step_taken) begin
        step_q[k] <= 1'b0;
      end
    end

    assign dbg_req_o[k] = '{
            halt: halt_q[k],
            step: step_q[k],
            select: select_q,
            code: register_q,
            word: word_q
        };
  end

  // HALT SEEN BY THE RING
  logic [NUM_CORES-1:0] halt_early;

  always_comb begin
    halt_early = '0;
    for (int unsigned k = 0; k < NUM_CORES; k++) begin
      halt_early[k] = ctrl_pending_i && data_i[0] && data_i[5:4] == 2'(k);
    end
  end

  assign core_halted_o = halt_q | halt_early;

  // UNUSED
  logic unused_fields;
  assign unused_fields = ^{data_i[31:16], data_i[7:6], sel_rsp.step_taken};

  // ASSERTIONS
  for (genvar k = 0; k < NUM_CORES; k++) begin : gen_halt_checks
    `SLX_ASSERT(HaltKeepsSecretOut, halt_q[k] |-> !core_secret_i[k] && !secret_offer_i[k], clk_i,
                rst_ni)
  end

endmodule
