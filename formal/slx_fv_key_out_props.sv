// Result timeout properties of slx_key, written as concurrent SVA for simulation.
`include "slx_assert.svh"

module slx_fv_key_out_props (
    input logic clk_i,
    input logic rst_ni,

    input logic [31:0] key_timeout_i,

    input logic                                          res_valid_i,
    input logic                                          res_ready_i,
    input logic                                          res_key_valid_i,
    input logic                 [slx_pkg::KeyIdBits-1:0] res_id_i,
    input logic                 [                  63:0] res_data_i,
    input logic                                          res_last_i,
    input slx_pkg::slx_status_e                          res_status_i,
    input logic                                          res_drop_i,
    input logic                                          abandoned_i,

    input logic                          key_req_valid_i,
    input logic                          key_req_ready_i,
    input logic [slx_pkg::KeyIdBits-1:0] key_req_id_i,
    input logic                          key_out_valid_i,
    input logic                          key_out_ready_i,
    input logic [slx_pkg::KeyIdBits-1:0] key_out_id_i,
    input logic [                  63:0] key_out_data_i,
    input logic                          key_out_last_i,
    input logic [                   7:0] key_out_status_i
);

  import slx_pkg::*;

  // ACCEPTED REQUESTS
  // An ID is kept from the handshake of its request to the final word of its packet.
  logic [KeyIds-1:0] accepted_q;
  logic res_pop;
  logic kept;

  assign res_pop = res_valid_i && res_ready_i;
  assign kept = res_key_valid_i && accepted_q[res_id_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_q <= '0;
    end else begin
      if (key_req_valid_i && key_req_ready_i) accepted_q[key_req_id_i] <= 1'b1;
      if (res_pop && res_last_i && res_key_valid_i) accepted_q[res_id_i] <= 1'b0;
    end
  end

  // PACKET DEADLINE
  // The deadline counter starts from max(KEY_TIMEOUT, 1) at the first offer of a
  // packet (cycle f) and is zero from the deadline d on. The credit starts from
  // the same value and loses one in every cycle in which a word waits untaken.
  logic open_q;  // kept packet offered and its final word not yet taken
  logic past_q;  // the deadline lies in an earlier cycle
  logic discarded_final_q;
  logic [31:0] timeout;
  logic [31:0] left_q;
  logic [31:0] left;
  logic [31:0] credit_q;
  logic [31:0] credit;
  logic cut;

  assign timeout = (key_timeout_i == '0) ? 32'd1 : key_timeout_i;
  assign left = open_q ? left_q : timeout;
  assign credit = open_q ? credit_q : timeout;
  assign cut = (left == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
      past_q <= 1'b0;
      discarded_final_q <= 1'b0;
      left_q <= '0;
      credit_q <= '0;
    end else begin
      if (res_pop && res_last_i && kept) begin
        open_q <= 1'b0;
        past_q <= 1'b0;
      end else if (open_q || (res_valid_i && kept)) begin
        open_q <= 1'b1;
        past_q <= cut;
      end
      discarded_final_q <= res_valid_i && kept && cut && res_last_i;
      left_q <= cut ? '0 : left - 1'b1;
      credit_q <= credit + 32'(res_pop) + 32'(!res_valid_i) - 1'b1;
    end
  end

  // VALID BEFORE READY
  `SLX_ASSERT(OutHeldToDeadline,
              key_out_valid_i && !key_out_ready_i |=> key_out_valid_i || (open_q && cut && !past_q),
              clk_i, rst_ni)
  `SLX_ASSERT(OutLowAfterDeadline, open_q && cut |-> !key_out_valid_i, clk_i, rst_ni)

  // DISCARD AFTER THE DEADLINE
  `SLX_ASSERT(DropAfterDeadline, res_drop_i == (res_valid_i && kept && cut), clk_i, rst_ni)
  `SLX_ASSERT(DropTaken, res_valid_i && kept && cut |-> res_ready_i, clk_i, rst_ni)
  `SLX_ASSERT(AbandonedAfterFinal, abandoned_i == discarded_final_q, clk_i, rst_ni)

  // FINAL WORD WITHIN THE BOUND
  `SLX_ASSERT(PacketProgress, (open_q || kept) && res_valid_i && credit == '0 |-> res_pop, clk_i,
              rst_ni)

  // RESULT WORD PASSED THROUGH
  `SLX_ASSERT(OutValidPassed, key_out_valid_i == (res_valid_i && kept && !cut), clk_i, rst_ni)
  `SLX_ASSERT(ReadyPassed, res_valid_i && kept && !cut |-> res_ready_i == key_out_ready_i, clk_i,
              rst_ni)
  `SLX_ASSERT(UnsentTaken, res_valid_i && !kept |-> res_ready_i, clk_i, rst_ni)
  `SLX_ASSERT(OutDataPassed, key_out_data_i == (cut ? '0 : res_data_i), clk_i, rst_ni)
  `SLX_ASSERT(OutIdPassed, key_out_id_i == res_id_i, clk_i, rst_ni)
  `SLX_ASSERT(OutLastPassed, key_out_last_i == res_last_i, clk_i, rst_ni)
  `SLX_ASSERT(OutStatusPassed, key_out_status_i == 8'(res_status_i), clk_i, rst_ni)

endmodule
